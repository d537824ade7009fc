// ============================================================================
// lq_buf_free_formal.v : proof harness of the chunk free list
// ============================================================================

module lq_buf_free_formal (
    clk,
    rst_n,
    pop_c,
    rel_c,
    rel_chunk_c,
    rel_copies_c,
    rel_count_c
);

  parameter integer CHUNKS = 8;
  parameter integer COPIES_W = 2;

  localparam integer CHUNK_W = $clog2(CHUNKS);
  localparam integer CNT_W = $clog2(CHUNKS + 1);
  localparam integer DONE_W = COPIES_W;

  input wire clk;
  input wire rst_n;
  input wire pop_c;
  input wire rel_c;
  input wire [CHUNK_W-1:0] rel_chunk_c;
  input wire [COPIES_W-1:0] rel_copies_c;
  input wire [COPIES_W-1:0] rel_count_c;

  localparam integer QUEUE = 8;
  localparam integer QUEUE_W = 3;
  localparam integer WB_QUEUE = 16;
  localparam integer WB_QUEUE_W = 4;

  wire               init_done;
  wire               pop_valid;
  wire               pop_ok;
  wire [CHUNK_W-1:0] pop_chunk;
  wire               push_room;
  wire               wb_room;
  wire               push_valid;
  wire [CHUNK_W-1:0] push_chunk;
  wire [  CNT_W-1:0] free_count;

  lq_buf_free #(
      .CHUNKS  (CHUNKS),
      .COPIES_W(COPIES_W)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_done   (init_done),
      .pop_c       (pop_c),
      .pop_valid   (pop_valid),
      .pop_ok      (pop_ok),
      .pop_chunk   (pop_chunk),
      .rel_c       (rel_c),
      .rel_chunk_c (rel_chunk_c),
      .rel_copies_c(rel_copies_c),
      .rel_count_c (rel_count_c),
      .push_room   (push_room),
      .wb_room     (wb_room),
      .push_valid  (push_valid),
      .push_chunk  (push_chunk),
      .free_count  (free_count)
  );

  // Starts in reset
  reg started_q;
  initial started_q = 1'b0;
  always @(posedge clk) started_q <= 1'b1;
  always @(*) begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // ==========================================================================
  // Reference copy counts
  // ==========================================================================
  // held_q marks chunks handed out and not yet released by every copy. The
  // release in the answer stage is applied on its own edge, as in the unit.
  reg [CHUNKS-1:0] held_q;
  reg [DONE_W-1:0] released_q[0:CHUNKS-1];
  reg [COPIES_W-1:0] copies_q[0:CHUNKS-1];

  reg rel_d_q;
  reg [CHUNK_W-1:0] rel_chunk_d_q;
  reg [COPIES_W-1:0] rel_copies_d_q;
  reg [COPIES_W-1:0] rel_count_d_q;
  reg last_e_q;
  reg [CHUNK_W-1:0] last_chunk_e_q;
  reg push_room_q;
  reg wb_room_q;

  wire [DONE_W-1:0] released_d = released_q[rel_chunk_d_q];
  wire [DONE_W:0] released_sum_d = released_d + rel_count_d_q;
  wire last_d = rel_d_q && (released_sum_d == rel_copies_d_q);
  wire popped = pop_valid && pop_ok;

  // Release in the access stage, seen with the one ahead of it
  wire same_d = rel_d_q && (rel_chunk_d_q == rel_chunk_c);
  wire held_c = held_q[rel_chunk_c] && !(same_d && last_d);
  wire [   DONE_W-1:0] released_c = same_d ? (last_d ? {DONE_W{1'b0}} : released_sum_d[DONE_W-1:0]) :
      released_q[rel_chunk_c];
  wire [COPIES_W-1:0] copies_c = same_d ? rel_copies_d_q : copies_q[rel_chunk_c];
  wire [DONE_W:0] released_sum_c = released_c + rel_count_c;

  integer chunk;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q         <= {CHUNKS{1'b0}};
      rel_d_q        <= 1'b0;
      last_e_q       <= 1'b0;
      last_chunk_e_q <= {CHUNK_W{1'b0}};
      push_room_q    <= 1'b0;
      wb_room_q      <= 1'b0;
      for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin
        released_q[chunk] <= {DONE_W{1'b0}};
        copies_q[chunk]   <= {COPIES_W{1'b0}};
      end
    end else begin
      rel_d_q        <= rel_c;
      rel_chunk_d_q  <= rel_chunk_c;
      rel_copies_d_q <= rel_copies_c;
      rel_count_d_q  <= rel_count_c;
      last_e_q       <= last_d;
      last_chunk_e_q <= rel_chunk_d_q;
      push_room_q    <= push_room;
      wb_room_q      <= wb_room;
      if (popped) begin
        held_q[pop_chunk] <= 1'b1;
      end
      if (rel_d_q) begin
        copies_q[rel_chunk_d_q] <= rel_copies_d_q;
        if (last_d) begin
          held_q[rel_chunk_d_q]     <= 1'b0;
          released_q[rel_chunk_d_q] <= {DONE_W{1'b0}};
        end else begin
          released_q[rel_chunk_d_q] <= released_sum_d[DONE_W-1:0];
        end
      end
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  // A release names a held chunk, keeps the chunk's copy count and never
  // passes it. Releasing every copy at once is allowed only before any copy
  // was released alone. The grant sees the room flags one cycle earlier.
  always @(*) begin
    if (pop_c) begin
      assume (init_done);
    end
    if (rel_c) begin
      assume (init_done);
      assume (held_c);
      assume (rel_copies_c != {COPIES_W{1'b0}});
      assume (rel_count_c != {COPIES_W{1'b0}});
      assume (released_sum_c <= rel_copies_c);
      if (released_c != {DONE_W{1'b0}}) begin
        assume (rel_copies_c == copies_c);
      end
      assume (push_room_q);
      if (rel_copies_c > rel_count_c) begin
        assume (wb_room_q);
      end
    end
  end

  // ==========================================================================
  // Unit state
  // ==========================================================================
  // Driven by the proof script from the flattened and memory-mapped unit
  wire    [           CNT_W-1:0] bump_count;
  wire    [         CHUNK_W-1:0] fifo_rd_ptr;
  wire    [         CHUNK_W-1:0] fifo_wr_ptr;
  wire    [           CNT_W-1:0] fifo_count;
  wire    [  CHUNKS*CHUNK_W-1:0] fifo_words;
  wire    [   QUEUE*CHUNK_W-1:0] push_words;
  wire    [         QUEUE_W-1:0] push_head;
  wire    [         QUEUE_W-1:0] push_tail;
  wire    [           QUEUE_W:0] push_count;
  wire    [   CHUNKS*DONE_W-1:0] done_words;
  wire    [WB_QUEUE*CHUNK_W-1:0] wb_chunks;
  wire    [ WB_QUEUE*DONE_W-1:0] wb_values;
  wire    [      WB_QUEUE_W-1:0] wb_head;
  wire    [      WB_QUEUE_W-1:0] wb_tail;
  wire    [        WB_QUEUE_W:0] wb_count;
  wire    [           CNT_W-1:0] sweep_count;
  wire    [          DONE_W-1:0] done_rdata;
  wire                           unit_rel_d;
  wire                           unit_multi_d;
  wire    [         CHUNK_W-1:0] unit_chunk_d;
  wire    [        COPIES_W-1:0] unit_copies_d;
  wire    [        COPIES_W-1:0] unit_count_d;

  // Places of each chunk and its effective done count
  integer                        value;
  integer                        slot;
  reg     [                 5:0] places        [0:CHUNKS-1];
  reg     [          DONE_W-1:0] done_seen     [0:CHUNKS-1];
  reg                            done_queued   [0:CHUNKS-1];
  reg     [             CNT_W:0] held_count;
  reg     [         CHUNK_W-1:0] fifo_offset;
  reg     [         QUEUE_W-1:0] queue_offset;
  reg     [      WB_QUEUE_W-1:0] wb_offset;

  always @(*) begin
    held_count = {(CNT_W + 1) {1'b0}};
    for (value = 0; value < CHUNKS; value = value + 1) begin
      places[value] = {5'd0, held_q[value]};
      if (popped && pop_chunk == value) begin
        places[value] = places[value] + 6'd1;
      end
      if (bump_count <= value) begin
        places[value] = places[value] + 6'd1;
      end
      for (slot = 0; slot < CHUNKS; slot = slot + 1) begin
        fifo_offset = slot[CHUNK_W-1:0] - fifo_rd_ptr;
        if (fifo_offset < fifo_count && fifo_words[slot*CHUNK_W+:CHUNK_W] == value) begin
          places[value] = places[value] + 6'd1;
        end
      end
      for (slot = 0; slot < QUEUE; slot = slot + 1) begin
        queue_offset = slot[QUEUE_W-1:0] - push_head;
        if (queue_offset < push_count && push_words[slot*CHUNK_W+:CHUNK_W] == value) begin
          places[value] = places[value] + 6'd1;
        end
      end
      held_count = held_count + held_q[value] + (popped && pop_chunk == value);

      // Oldest first, so the newest write-back of the chunk wins
      done_seen[value] = done_words[value*DONE_W+:DONE_W];
      done_queued[value] = 1'b0;
      for (slot = 0; slot < WB_QUEUE; slot = slot + 1) begin
        wb_offset = wb_head + slot[WB_QUEUE_W-1:0];
        if (slot < wb_count && wb_chunks[wb_offset*CHUNK_W+:CHUNK_W] == value) begin
          done_seen[value]   = wb_values[wb_offset*DONE_W+:DONE_W];
          done_queued[value] = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(*) begin
    if (rst_n && started_q) begin
      // No chunk handed out twice
      if (popped) begin
        assert (!held_q[pop_chunk]);
      end

      // Freed once, on the release of its last copy
      assert (push_valid == last_e_q);
      if (push_valid) begin
        assert (push_chunk == last_chunk_e_q);
      end

      // Nothing lost
      assert (free_count + held_count == CHUNKS);

      // No chunk handed out before the sweep cleared its done count
      if (popped) begin
        assert (pop_chunk < sweep_count);
        assert (done_seen[pop_chunk] == {DONE_W{1'b0}});
      end
    end
  end

  // Helper invariants
  integer check;
  always @(*) begin
    check = 0;
    if (rst_n && started_q) begin
      assert (bump_count <= CHUNKS);
      assert (sweep_count <= CHUNKS);
      assert (bump_count <= sweep_count);
      assert (fifo_count <= CHUNKS);
      assert (fifo_wr_ptr == fifo_rd_ptr + fifo_count[CHUNK_W-1:0]);
      assert (push_count <= QUEUE);
      assert (push_tail == push_head + push_count[QUEUE_W-1:0]);
      assert (wb_count <= WB_QUEUE);
      assert (wb_tail == wb_head + wb_count[WB_QUEUE_W-1:0]);
      assert (CHUNKS - bump_count + fifo_count + push_count + held_count == CHUNKS);
      assert (push_count + rel_d_q <= QUEUE);
      assert (wb_count + (rel_d_q && unit_multi_d) <= WB_QUEUE);
      if (push_room_q) begin
        assert (push_count + rel_d_q < QUEUE);
      end
      if (wb_room_q) begin
        assert (wb_count + (rel_d_q && unit_multi_d) < WB_QUEUE);
      end
      assert (unit_rel_d == rel_d_q);
      if (rel_d_q) begin
        assert (held_q[rel_chunk_d_q]);
        assert (rel_copies_d_q != {COPIES_W{1'b0}});
        assert (rel_count_d_q != {COPIES_W{1'b0}});
        assert (released_sum_d <= rel_copies_d_q);
        if (released_d != {DONE_W{1'b0}}) begin
          assert (rel_copies_d_q == copies_q[rel_chunk_d_q]);
        end
        assert (unit_chunk_d == rel_chunk_d_q);
        assert (unit_copies_d == rel_copies_d_q);
        assert (unit_count_d == rel_count_d_q);
        assert (unit_multi_d == (rel_copies_d_q > rel_count_d_q));
        if (unit_multi_d && !done_queued[rel_chunk_d_q]) begin
          assert (done_rdata == done_words[rel_chunk_d_q*DONE_W+:DONE_W]);
        end
      end
      if (!init_done) begin
        assert (held_q == {CHUNKS{1'b0}});
        assert (!pop_valid);
        assert (!rel_d_q);
        assert (bump_count == {CNT_W{1'b0}});
        assert (fifo_count == {CNT_W{1'b0}});
        assert (push_count == {(QUEUE_W + 1) {1'b0}});
        assert (wb_count == {(WB_QUEUE_W + 1) {1'b0}});
      end
      for (check = 0; check < CHUNKS; check = check + 1) begin
        assert (places[check] == 6'd1);
        if (released_q[check] != {DONE_W{1'b0}}) begin
          assert (held_q[check]);
          assert (released_q[check] < copies_q[check]);
        end

        // Above the sweep a chunk is still with the counter
        if (check < sweep_count) begin
          assert (done_seen[check] == released_q[check]);
        end else begin
          assert (!held_q[check]);
          assert (released_q[check] == {DONE_W{1'b0}});
          assert (!done_queued[check]);
        end
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always @(*) begin
    cover (init_done && held_count == CHUNKS);
    cover (popped && fifo_count != 0);
    cover (push_valid && rel_copies_d_q > 1);
    cover (push_count == QUEUE - 1);
    cover (wb_count == WB_QUEUE - 1);
    cover (pop_valid && !pop_ok && sweep_count < CHUNKS);
    cover (popped && fifo_count != 0 && bump_count < CHUNKS);
  end

endmodule
