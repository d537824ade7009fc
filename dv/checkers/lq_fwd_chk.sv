// ============================================================================
// lq_fwd_chk.sv : bound assertions for the forwarding stage
// ============================================================================

module lq_fwd_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         in_valid,
    input logic [335:0] in_rec,
    input logic         learn_valid,
    input logic         out_valid,
    input logic [335:0] out_rec,
    input logic         rb_req,
    input logic         rb_ack,
    input logic [ 15:0] irq_evt,
    input logic         init_done,
    input logic [  1:0] phase,
    input logic [  4:0] learn_fill,
    input logic [ 31:0] entries,
    input logic         ram_en,
    input logic         ram_we,
    input logic         mact_init_done,
    input logic [  1:0] age_owed
);

  `include "lq_defs.vh"

  wire [ 3:0] out_port = out_rec[LQ_PREC_PORT_LSB+:LQ_PREC_PORT_W];
  wire [10:0] out_mask = out_rec[LQ_PREC_DMASK_LSB+:LQ_PREC_DMASK_W];
  wire [ 4:0] out_drop = out_rec[LQ_PREC_DROP_LSB+:LQ_PREC_DROP_W];

  // header handshake
  a_in_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> !in_valid [* 3]);
  a_in_ready :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> init_done);
  a_out_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |=> !out_valid [* 3]);
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##[6:9] out_valid);

  int in_count;
  int out_count;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_count  <= 0;
      out_count <= 0;
    end else begin
      in_count  <= in_count + int'(in_valid);
      out_count <= out_count + int'(out_valid);
    end
  end
  a_one_out_per_in :
  assert property (@(posedge clk) disable iff (!rst_n)
                                      out_count <= in_count && in_count - out_count <= 3);

  // record rules
  a_drop_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
                                  out_valid && out_drop != LQ_DROP_NONE |-> out_mask == 11'd0);
  a_pass_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n)
                                     out_valid && out_drop == LQ_DROP_NONE |-> out_mask != 11'd0);
  a_source_pruned :
  assert property (@(posedge clk) disable iff (!rst_n)
                                     out_valid && out_port < 4'd11 |-> !out_mask[out_port]);
  a_direct_no_learn :
  assert property (@(posedge clk) disable iff (!rst_n)
                                       out_valid && out_rec[LQ_PREC_DIRECT_BIT] |-> !out_rec[LQ_PREC_LEARN_BIT]);
  a_parse_fields_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                                         out_valid |-> out_rec[LQ_PREC_DIRECT_BIT:0] ==
                                                       $past(
      in_rec[LQ_PREC_DIRECT_BIT:0], 7
  ) || out_rec[LQ_PREC_DIRECT_BIT:0] == $past(
      in_rec[LQ_PREC_DIRECT_BIT:0], 8
  ) || out_rec[LQ_PREC_DIRECT_BIT:0] == $past(
      in_rec[LQ_PREC_DIRECT_BIT:0], 9
  ) || out_rec[LQ_PREC_DIRECT_BIT:0] == $past(
      in_rec[LQ_PREC_DIRECT_BIT:0], 6
  ));

  // register bus
  a_rb_ack :
  assert property (@(posedge clk) disable iff (!rst_n) rb_req |=> rb_ack);
  a_rb_no_stray_ack :
  assert property (@(posedge clk) disable iff (!rst_n) rb_ack |-> $past(rb_req));

  // learn queue and table
  a_learn_fill :
  assert property (@(posedge clk) disable iff (!rst_n) learn_fill <= 5'd16);
  a_entries :
  assert property (@(posedge clk) disable iff (!rst_n) entries <= 32'd8192);
  // Header lookups own phases 0 and 1; every table write lands in phase 3.
  a_write_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
                                   ram_en && ram_we && mact_init_done |-> phase == 2'd3);
  a_irq_only_learn_fail :
  assert property (@(posedge clk) disable iff (!rst_n)
                                           (irq_evt & ~(16'd1 << LQ_IRQB_LEARN_FAIL)) == 16'd0);
  // One visit can be owed from before a flush and one more as it ends.
  a_age_owed :
  assert property (@(posedge clk) disable iff (!rst_n) age_owed <= 2'd2);
  a_init_stays :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done);

endmodule

bind lq_fwd lq_fwd_chk u_lq_fwd_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (in_valid),
    .in_rec        (in_rec),
    .learn_valid   (learn_valid),
    .out_valid     (out_valid),
    .out_rec       (out_rec),
    .rb_req        (rb_req),
    .rb_ack        (rb_ack),
    .irq_evt       (irq_evt),
    .init_done     (init_done),
    .phase         (phase_q),
    .learn_fill    (u_mact.learn_fill_q),
    .entries       (u_mact.count_entries),
    .ram_en        (u_mact.ram_en),
    .ram_we        (u_mact.ram_we),
    .mact_init_done(u_mact.init_done),
    .age_owed      (u_mact.age_owed_q)
);
