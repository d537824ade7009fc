// ============================================================================
// lq_oq_chk.sv : queue, removal and descriptor assertions per port
// ============================================================================

module lq_oq_chk #(
    parameter int DEPTH = 1024
) (
    input logic            clk,
    input logic            rst_n,
    input logic            enq_valid,
    input logic [     2:0] enq_class,
    input logic            alloc_ok,
    input logic [    10:0] alloc_desc,
    input logic [    11:0] free_count,
    input logic [     7:0] lock,
    input logic            deq_valid,
    input logic [     2:0] deq_class,
    input logic            deq_ack,
    input logic            deq_nak,
    input logic            deq_hit,
    input logic [     7:0] deq_take,
    input logic [     7:0] res_take,
    input logic [     7:0] res_req,
    input logic [     7:0] head_valid_q,
    input logic [     7:0] next_valid_q,
    input logic [8*11-1:0] head_desc_q,
    input logic [8*11-1:0] next_desc_q,
    input logic [8*11-1:0] expired_desc_q,
    input logic [8*12-1:0] count_q,
    input logic            free_valid,
    input logic [    10:0] free_desc_q,
    input logic            pend_valid_q,
    input logic            disc_valid,
    input logic            disc_ready,
    input logic [    27:0] disc_rec,
    input logic            out_valid_q,
    input logic [    10:0] out_desc_q,
    input logic            pop_valid_q,
    input logic [    11:0] stack_count_q
);

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  a_answer_next :
  assert property (@(posedge clk) disable iff (!rst_n) deq_valid |=> (deq_ack ^ deq_nak));
  a_answer_asked :
  assert property (@(posedge clk) disable iff (!rst_n) (deq_ack || deq_nak) |-> $past(deq_valid));
  a_disc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      disc_valid && !disc_ready |=> disc_valid && $stable(
      disc_rec
  ));
  a_enq_room :
  assert property (@(posedge clk) disable iff (!rst_n) enq_valid |-> alloc_ok);

  // ==========================================================================
  // Head removal
  // ==========================================================================
  a_one_removal :
  assert property (@(posedge clk) disable iff (!rst_n) (deq_take & res_take) == 8'd0);
  a_res_one_per_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(res_take));
  a_res_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) (res_take & lock) == 8'd0);
  a_res_not_with_deq :
  assert property (@(posedge clk) disable iff (!rst_n) deq_valid |-> !res_take[deq_class]);
  a_res_head :
  assert property (@(posedge clk) disable iff (!rst_n) (res_take & ~head_valid_q) == 8'd0);
  a_res_same_desc :
  assert property (@(posedge clk) disable iff (!rst_n) (res_take & ~res_req) == 8'd0);
  a_free_pending :
  assert property (@(posedge clk) disable iff (!rst_n) !(pend_valid_q && deq_hit && disc_valid && disc_ready));

  for (genvar c = 0; c < 8; c++) begin : g_class
    a_locked_head_stays :
    assert property (@(posedge clk) disable iff (!rst_n)
        lock[c] && head_valid_q[c] && !deq_take[c] |=> head_valid_q[c] && head_desc_q[c*11+:11] == $past(
        head_desc_q[c*11+:11]
    ));
    a_res_registered_desc :
    assert property (@(posedge clk) disable iff (!rst_n)
        res_take[c] |-> expired_desc_q[c*11+:11] == head_desc_q[c*11+:11]);
    a_next_behind_head :
    assert property (@(posedge clk) disable iff (!rst_n) next_valid_q[c] |-> head_valid_q[c]);
  end

  // ==========================================================================
  // Descriptor life cycle
  // ==========================================================================
  // Shadow state per descriptor and the order of every queue, advanced from
  // the port's own events.
  typedef enum logic [1:0] {
    D_FREE,
    D_QUEUED,
    D_DISC,
    D_RETURN
  } dstate_e;

  dstate_e        dstate       [DEPTH];
  logic    [10:0] order        [    8] [$];
  int             n_free;
  int             n_queued;
  int             n_disc;
  int             n_return;
  int             order_errors;

  int             queued_total;
  int             free_seen;
  int             queued_seen;
  int             disc_seen;
  int             return_seen;

  always_comb begin
    queued_total = 0;
    for (int c = 0; c < 8; c++) queued_total += int'(count_q[c*12+:12]);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int d = 0; d < DEPTH; d++) dstate[d] = D_FREE;
      for (int c = 0; c < 8; c++) order[c].delete();
      n_free   = DEPTH;
      n_queued = 0;
      n_disc   = 0;
      n_return = 0;
      free_seen   <= DEPTH;
      queued_seen <= 0;
      disc_seen   <= 0;
      return_seen <= 0;
    end else begin
      for (int c = 0; c < 8; c++) begin
        if (deq_take[c] || res_take[c]) begin
          logic [10:0] d;
          d = head_desc_q[c*11+:11];
          if (order[c].size() == 0 || order[c][0] != d) begin
            order_errors++;
            $error("lq_oq_chk: queue %0d released %0d out of enqueue order", c, d);
          end else begin
            void'(order[c].pop_front());
          end
          if (dstate[d] != D_QUEUED) $error("lq_oq_chk: removed descriptor %0d not queued", d);
          dstate[d] = deq_take[c] ? D_RETURN : D_DISC;
          n_queued--;
          if (deq_take[c]) n_return++;
          else n_disc++;
        end
      end
      if (disc_valid && disc_ready) begin
        if (dstate[out_desc_q] != D_DISC)
          $error("lq_oq_chk: discard of %0d not on the list", out_desc_q);
        dstate[out_desc_q] = D_RETURN;
        n_disc--;
        n_return++;
      end
      if (free_valid) begin
        if (dstate[free_desc_q] != D_RETURN)
          $error("lq_oq_chk: free of %0d not released", free_desc_q);
        dstate[free_desc_q] = D_FREE;
        n_return--;
        n_free++;
      end
      if (enq_valid) begin
        if (dstate[alloc_desc] != D_FREE) $error("lq_oq_chk: allocated %0d not free", alloc_desc);
        dstate[alloc_desc] = D_QUEUED;
        order[enq_class].push_back(alloc_desc);
        n_free--;
        n_queued++;
      end
      // mirrored through flops, so that they are sampled like the RTL counts
      free_seen   <= n_free;
      queued_seen <= n_queued;
      disc_seen   <= n_disc;
      return_seen <= n_return;
    end
  end

  // Counts as the RTL keeps them, one cycle after the events above
  a_total :
  assert property (@(posedge clk) disable iff (!rst_n) free_seen + queued_seen + disc_seen + return_seen == DEPTH);
  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(free_count) == free_seen);
  a_queued_count :
  assert property (@(posedge clk) disable iff (!rst_n) queued_total == queued_seen);
  a_disc_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(out_valid_q) + int'(pop_valid_q) + int'(stack_count_q) == disc_seen);
  a_return_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(free_valid) + int'(pend_valid_q) == return_seen);

  for (genvar c = 0; c < 8; c++) begin : g_order
    a_head_is_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        head_valid_q[c] |-> order[c].size() > 0 && order[c][0] == head_desc_q[c*11+:11]);
    a_next_is_second :
    assert property (@(posedge clk) disable iff (!rst_n)
        next_valid_q[c] |-> order[c].size() > 1 && order[c][1] == next_desc_q[c*11+:11]);
    a_class_count :
    assert property (@(posedge clk) disable iff (!rst_n) int'(count_q[c*12+:12]) == order[c].size());
  end

endmodule

bind lq_oq_port lq_oq_chk #(
    .DEPTH(DEPTH)
) u_lq_oq_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .enq_valid     (enq_valid),
    .enq_class     (enq_class),
    .alloc_ok      (alloc_ok),
    .alloc_desc    (alloc_desc),
    .free_count    (free_count),
    .lock          (lock),
    .deq_valid     (deq_valid),
    .deq_class     (deq_class),
    .deq_ack       (deq_ack),
    .deq_nak       (deq_nak),
    .deq_hit       (deq_hit),
    .deq_take      (deq_take),
    .res_take      (res_take),
    .res_req       (res_req),
    .head_valid_q  (head_valid_q),
    .next_valid_q  (next_valid_q),
    .head_desc_q   (head_desc_q),
    .next_desc_q   (next_desc_q),
    .expired_desc_q(expired_desc_q),
    .count_q       (count_q),
    .free_valid    (free_valid),
    .free_desc_q   (free_desc_q),
    .pend_valid_q  (pend_valid_q),
    .disc_valid    (disc_valid),
    .disc_ready    (disc_ready),
    .disc_rec      (disc_rec),
    .out_valid_q   (out_valid_q),
    .out_desc_q    (out_desc_q),
    .pop_valid_q   (pop_valid_q),
    .stack_count_q (stack_count_q)
);

// ============================================================================
// Register window
// ============================================================================
// rb_err is part of an answer and is never high without rb_ack.
module lq_oq_rb_chk (
    input logic clk,
    input logic rst_n,
    input logic rb_req,
    input logic rb_ack,
    input logic rb_err
);

  a_err_with_ack :
  assert property (@(posedge clk) disable iff (!rst_n) rb_err |-> rb_ack)
  else $error("oq: assertion a_err_with_ack failed, rb_err without rb_ack");

  a_ack_after_req :
  assert property (@(posedge clk) disable iff (!rst_n) rb_ack |-> $past(rb_req, 2))
  else $error("oq: assertion a_ack_after_req failed, rb_ack without a request two cycles before");

endmodule

bind lq_oq lq_oq_rb_chk u_lq_oq_rb_chk (.*);

// ============================================================================
// Egress length
// ============================================================================
// The maximum length register holds 11 bits, so a stored frame has at most
// 2,043 bytes and an inserted tag never wraps the 11-bit egress length.
module lq_oq_len_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        enq_valid,
    input logic [ 1:0] enq_edit,
    input logic [10:0] enq_len,
    input logic [10:0] enq_egress_len
);

  a_insert_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      enq_valid && enq_edit == 2'd1 |-> enq_egress_len > enq_len)
  else $error("oq: assertion a_insert_fits failed, egress length %0d wrapped", enq_egress_len);

endmodule

bind lq_oq_port lq_oq_len_chk u_lq_oq_len_chk (.*);

// ============================================================================
// Descriptor free list
// ============================================================================
module lq_oq_free_chk #(
    parameter int DEPTH = 1024
) (
    input logic        clk,
    input logic        rst_n,
    input logic        put_valid,
    input logic [10:0] put_desc,
    input logic        take,
    input logic        take_ok,
    input logic [10:0] take_desc,
    input logic [11:0] free_count
);

  // Descriptors the queues hold
  logic [DEPTH-1:0] held;
  int               held_count;
  logic             taken;

  assign taken = take && take_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held       <= '0;
      held_count <= 0;
    end else begin
      if (put_valid && put_desc < DEPTH) held[put_desc] <= 1'b0;
      if (taken && take_desc < DEPTH) held[take_desc] <= 1'b1;
      held_count <= held_count + int'(taken) - int'(put_valid);
    end
  end

  a_take_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) taken |-> take_desc < DEPTH)
  else $error("oq: assertion a_take_in_range failed, descriptor %0d", take_desc);

  a_take_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) taken |-> !held[take_desc])
  else $error("oq: assertion a_take_not_held failed, descriptor %0d handed out twice", take_desc);

  a_put_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      put_valid |-> put_desc < DEPTH && held[put_desc])
  else $error("oq: assertion a_put_held failed, descriptor %0d returned but not held", put_desc);

  a_free_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) int'(free_count) + held_count == DEPTH)
  else
    $error("oq: assertion a_free_conserved failed, %0d free and %0d held", free_count, held_count);

  // A spilled descriptor takes two cycles to come back from the RAM
  a_take_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      !take_ok && free_count != 12'd0 |-> ##[1:2] take_ok)
  else $error("oq: assertion a_take_ready failed, free descriptors but no take for two cycles");

endmodule

bind lq_oq_free lq_oq_free_chk #(
    .DEPTH(DEPTH)
) u_lq_oq_free_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .put_valid (put_valid),
    .put_desc  (put_desc),
    .take      (take),
    .take_ok   (take_ok),
    .take_desc (take_desc),
    .free_count(free_count)
);
