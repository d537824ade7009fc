// ============================================================================
// lq_buf_chunk_formal.v : proof harness of chunk release on the bus
// ============================================================================

module lq_buf_chunk_formal (
    clk,
    rst_n,
    watch,
    wr_req,
    wr_chunk,
    wr_link,
    wr_data,
    pop_req,
    hold_valid,
    hold_chunk,
    open_valid,
    open_first,
    rd_cand_valid,
    rd_cand_chunk,
    rd_cand_start,
    rd_cand_last,
    rd_cand_copies,
    rd_cand_class,
    wk_job_first,
    wk_cand_valid,
    wk_cand_chunk,
    wk_cand_copies,
    wk_cand_count,
    wk_cand_last,
    wk_cand_unc_mask,
    wk_cand_unc_class
);

  `include "lq_defs.vh"

  parameter integer NP = 2;
  parameter integer CHUNKS = 64;
  parameter integer DATA_W = 1;
  parameter integer COPIES_W = 2;

  // The calendar of the bus ownership proof
  localparam integer SLOTS = 6;
  localparam integer SLOT_W = 3;
  localparam [SLOTS*LQ_CAL_W-1:0] TABLE = {5'h01, 5'h00, 5'h11, 5'h01, 5'h10, 5'h11};
  localparam [NP-1:0] FAST_MASK = 2'b10;

  localparam integer CHUNK_W = $clog2(CHUNKS);
  localparam integer CNT_W = $clog2(CHUNKS + 1);
  localparam integer DONE_W = COPIES_W;
  localparam integer QUEUE = 8;
  localparam integer QUEUE_W = 3;
  localparam integer WB_QUEUE = 16;
  localparam integer WB_QUEUE_W = 4;

  input wire clk;
  input wire rst_n;
  // chunk whose places are tracked, fixed for the whole trace
  input wire [CHUNK_W-1:0] watch;
  input wire [NP-1:0] wr_req;
  input wire [NP*CHUNK_W-1:0] wr_chunk;
  input wire [NP*CHUNK_W-1:0] wr_link;
  input wire [NP*DATA_W-1:0] wr_data;
  input wire [NP-1:0] pop_req;
  input wire [2*NP-1:0] hold_valid;
  input wire [2*NP*CHUNK_W-1:0] hold_chunk;
  input wire [2*NP-1:0] open_valid;
  input wire [2*NP*CHUNK_W-1:0] open_first;
  input wire [NP-1:0] rd_cand_valid;
  input wire [NP*CHUNK_W-1:0] rd_cand_chunk;
  input wire [NP-1:0] rd_cand_start;
  input wire [NP-1:0] rd_cand_last;
  input wire [NP*COPIES_W-1:0] rd_cand_copies;
  input wire [NP*LQ_CLASS_W-1:0] rd_cand_class;
  input wire [CHUNK_W-1:0] wk_job_first;
  input wire wk_cand_valid;
  input wire [CHUNK_W-1:0] wk_cand_chunk;
  input wire [COPIES_W-1:0] wk_cand_copies;
  input wire [COPIES_W-1:0] wk_cand_count;
  input wire wk_cand_last;
  input wire [NP-1:0] wk_cand_unc_mask;
  input wire [LQ_CLASS_W-1:0] wk_cand_unc_class;

  // ==========================================================================
  // Units
  // ==========================================================================
  wire [ LQ_PORT_W-1:0] cal_a_port;
  wire                  cal_a_write;
  wire [ LQ_PORT_W-1:0] cal_b_port;
  wire                  cal_b_write;
  wire [ LQ_PORT_W-1:0] cal_c_port;
  wire                  cal_c_write;
  wire                  cal_c_run;

  wire                  init_done;
  wire [        NP-1:0] wr_grant;
  wire [        NP-1:0] pop_grant;
  wire [        NP-1:0] pop_owner;
  wire [        NP-1:0] rd_grant;
  wire [        NP-1:0] rd_link;
  wire                  wk_job_complete;
  wire                  wk_grant;
  wire                  wk_link;
  wire [   CHUNK_W-1:0] link_rdata;
  wire                  pop_c;
  wire                  pop_valid;
  wire                  pop_ok;
  wire [   CHUNK_W-1:0] pop_chunk;
  wire                  rel_c;
  wire [   CHUNK_W-1:0] rel_chunk_c;
  wire [  COPIES_W-1:0] rel_copies_c;
  wire [  COPIES_W-1:0] rel_count_c;
  wire                  push_room;
  wire                  wb_room;
  wire                  walk_room;
  wire                  push_valid;
  wire [   CHUNK_W-1:0] push_chunk;
  wire [     CNT_W-1:0] free_count;
  wire                  unc_valid;
  wire [        NP-1:0] unc_mask;
  wire [LQ_CLASS_W-1:0] unc_class;
  wire                  rd_valid;
  wire [ LQ_PORT_W-1:0] rd_port;
  wire [    DATA_W-1:0] rd_data;
  wire                  rd_last;

  lq_buf_cal #(
      .SLOTS (SLOTS),
      .SLOT_W(SLOT_W),
      .TABLE (TABLE)
  ) u_cal (
      .clk        (clk),
      .rst_n      (rst_n),
      .run        (init_done),
      .cal_a_port (cal_a_port),
      .cal_a_write(cal_a_write),
      .cal_b_port (cal_b_port),
      .cal_b_write(cal_b_write),
      .cal_c_port (cal_c_port),
      .cal_c_write(cal_c_write),
      .cal_c_run  (cal_c_run)
  );

  lq_buf_slot #(
      .NP       (NP),
      .CHUNKS   (CHUNKS),
      .DATA_W   (DATA_W),
      .COPIES_W (COPIES_W),
      .PMASK_W  (NP),
      .FAST_MASK(FAST_MASK)
  ) u_slot (
      .clk              (clk),
      .rst_n            (rst_n),
      .run              (init_done),
      .cal_a_port       (cal_a_port),
      .cal_a_write      (cal_a_write),
      .cal_b_port       (cal_b_port),
      .cal_b_write      (cal_b_write),
      .wr_req           (wr_req),
      .wr_chunk         (wr_chunk),
      .wr_link          (wr_link),
      .wr_data          (wr_data),
      .wr_grant         (wr_grant),
      .pop_req          (pop_req),
      .pop_grant        (pop_grant),
      .pop_owner        (pop_owner),
      .hold_valid       (hold_valid),
      .hold_chunk       (hold_chunk),
      .open_valid       (open_valid),
      .open_first       (open_first),
      .rd_cand_valid    (rd_cand_valid),
      .rd_cand_chunk    (rd_cand_chunk),
      .rd_cand_start    (rd_cand_start),
      .rd_cand_last     (rd_cand_last),
      .rd_cand_copies   (rd_cand_copies),
      .rd_cand_class    (rd_cand_class),
      .rd_grant         (rd_grant),
      .rd_link          (rd_link),
      .wk_job_first     (wk_job_first),
      .wk_job_complete  (wk_job_complete),
      .wk_cand_valid    (wk_cand_valid),
      .wk_cand_chunk    (wk_cand_chunk),
      .wk_cand_copies   (wk_cand_copies),
      .wk_cand_count    (wk_cand_count),
      .wk_cand_last     (wk_cand_last),
      .wk_cand_unc_mask (wk_cand_unc_mask),
      .wk_cand_unc_class(wk_cand_unc_class),
      .wk_grant         (wk_grant),
      .wk_link          (wk_link),
      .link_rdata       (link_rdata),
      .push_room        (push_room),
      .wb_room          (wb_room),
      .walk_room        (walk_room),
      .pop_c            (pop_c),
      .rel_c            (rel_c),
      .rel_chunk_c      (rel_chunk_c),
      .rel_copies_c     (rel_copies_c),
      .rel_count_c      (rel_count_c),
      .unc_valid        (unc_valid),
      .unc_mask         (unc_mask),
      .unc_class        (unc_class),
      .rd_valid         (rd_valid),
      .rd_port          (rd_port),
      .rd_data          (rd_data),
      .rd_last          (rd_last)
  );

  lq_buf_free #(
      .CHUNKS  (CHUNKS),
      .COPIES_W(COPIES_W)
  ) u_free (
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
      .walk_room   (walk_room),
      .push_valid  (push_valid),
      .push_chunk  (push_chunk),
      .free_count  (free_count)
  );

  // Starts in reset, watches one chunk number throughout
  reg started_q;
  reg [CHUNK_W-1:0] watch_q;
  initial started_q = 1'b0;
  always @(posedge clk) begin
    started_q <= 1'b1;
    watch_q   <= watch;
  end
  always @(*) begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (watch == watch_q);
    end
  end

  // ==========================================================================
  // Reference model of chunk owners
  // ==========================================================================
  // taken_q marks chunks out of the free list, that is held by a write
  // engine or in a frame. A release reaches the free list in the access
  // stage and is applied on the next edge, as in the unit.
  reg [CHUNKS-1:0] taken_q;
  reg [DONE_W-1:0] released_q[0:CHUNKS-1];
  reg [COPIES_W-1:0] copies_q[0:CHUNKS-1];
  reg [CNT_W:0] held_count_q;

  reg rel_d_q;
  reg [CHUNK_W-1:0] rel_chunk_d_q;
  reg [COPIES_W-1:0] rel_copies_d_q;
  reg [COPIES_W-1:0] rel_count_d_q;
  reg last_e_q;
  reg [CHUNK_W-1:0] last_chunk_e_q;
  reg [NP-1:0] pop_grant_c_q;
  reg [NP-1:0] pop_grant_d_q;
  reg push_room_q;
  reg wb_room_q;

  wire [DONE_W-1:0] released_d = released_q[rel_chunk_d_q];
  wire [DONE_W:0] released_sum_d = released_d + rel_count_d_q;
  wire last_d = rel_d_q && (released_sum_d == rel_copies_d_q);
  wire popped = pop_valid && pop_ok;

  // release in the access stage, seen with the one ahead of it
  wire same_d = rel_d_q && (rel_chunk_d_q == rel_chunk_c);
  wire taken_c = taken_q[rel_chunk_c] && !(same_d && last_d);
  wire [DONE_W-1:0] released_c = same_d ? (last_d ? {DONE_W{1'b0}} : released_sum_d[DONE_W-1:0]) :
      released_q[rel_chunk_c];
  wire [COPIES_W-1:0] copies_c = same_d ? rel_copies_d_q : copies_q[rel_chunk_c];
  wire [DONE_W:0] released_sum_c = released_c + rel_count_c;

  integer chunk;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q        <= {CHUNKS{1'b0}};
      held_count_q   <= {(CNT_W + 1) {1'b0}};
      rel_d_q        <= 1'b0;
      last_e_q       <= 1'b0;
      last_chunk_e_q <= {CHUNK_W{1'b0}};
      pop_grant_c_q  <= {NP{1'b0}};
      pop_grant_d_q  <= {NP{1'b0}};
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
      pop_grant_c_q  <= pop_grant;
      pop_grant_d_q  <= pop_grant_c_q;
      push_room_q    <= push_room;
      wb_room_q      <= wb_room;
      held_count_q   <= held_count_q + popped - last_d;
      if (popped) begin
        taken_q[pop_chunk] <= 1'b1;
      end
      if (rel_d_q) begin
        copies_q[rel_chunk_d_q] <= rel_copies_d_q;
        if (last_d) begin
          taken_q[rel_chunk_d_q]    <= 1'b0;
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
  // Readers and the walker release only chunks of frames, with the frame's
  // copy count, and never more copies than it has. Releasing every copy at
  // once is the walker's move for a frame nobody read, so it comes only as a
  // chunk's first release.
  always @(*) begin
    if (rel_c) begin
      assume (taken_c);
      assume (rel_copies_c != {COPIES_W{1'b0}});
      assume (rel_count_c != {COPIES_W{1'b0}});
      assume (released_sum_c <= rel_copies_c);
      if (released_c != {DONE_W{1'b0}}) begin
        assume (rel_copies_c == copies_c);
      end
    end
  end

  // ==========================================================================
  // Unit state
  // ==========================================================================
  // Driven by the proof script from the flattened and memory-mapped units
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
  wire    [         CHUNK_W-1:0] sweep_count;
  wire    [          DONE_W-1:0] done_rdata;
  wire                           unit_rel_d;
  wire                           unit_multi_d;
  wire    [         CHUNK_W-1:0] unit_chunk_d;
  wire    [        COPIES_W-1:0] unit_copies_d;
  wire    [        COPIES_W-1:0] unit_count_d;
  wire    [              NP-1:0] slot_owner_c;

  // Places of the watched chunk, and the done count of every chunk as the
  // write-back queue shows it
  integer                        value;
  integer                        slot;
  reg     [                 7:0] places;
  reg     [             CNT_W:0] taken_total;
  reg     [          DONE_W-1:0] done_seen     [0:CHUNKS-1];
  reg                            done_queued   [0:CHUNKS-1];
  reg     [         CHUNK_W-1:0] fifo_offset;
  reg     [         QUEUE_W-1:0] queue_offset;
  reg     [      WB_QUEUE_W-1:0] wb_offset;

  always @(*) begin
    places = {7'd0, taken_q[watch]};
    if (popped && pop_chunk == watch) begin
      places = places + 8'd1;
    end
    if (bump_count <= watch) begin
      places = places + 8'd1;
    end
    for (slot = 0; slot < CHUNKS; slot = slot + 1) begin
      fifo_offset = slot[CHUNK_W-1:0] - fifo_rd_ptr;
      if (fifo_offset < fifo_count && fifo_words[slot*CHUNK_W+:CHUNK_W] == watch) begin
        places = places + 8'd1;
      end
    end
    for (slot = 0; slot < QUEUE; slot = slot + 1) begin
      queue_offset = slot[QUEUE_W-1:0] - push_head;
      if (queue_offset < push_count && push_words[slot*CHUNK_W+:CHUNK_W] == watch) begin
        places = places + 8'd1;
      end
    end

    // oldest first, so the newest write-back of a chunk wins
    taken_total = {(CNT_W + 1) {1'b0}};
    for (value = 0; value < CHUNKS; value = value + 1) begin
      taken_total = taken_total + taken_q[value];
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
      // The free list is used only after its sweep, and every release the
      // bus grants has room in the push and write-back queues
      if (pop_c || rel_c) begin
        assert (init_done);
      end
      if (rel_c) begin
        assert (push_count + rel_d_q < QUEUE);
        if (rel_copies_c > rel_count_c) begin
          assert (wb_count + (rel_d_q && unit_multi_d) < WB_QUEUE);
        end
      end

      // A popped number goes to the engine that was granted the pop
      if (pop_valid) begin
        assert (pop_owner == pop_grant_d_q);
        assert (pop_owner != {NP{1'b0}});
      end

      // The watched chunk is never handed out while taken
      if (popped && pop_chunk == watch) begin
        assert (!taken_q[watch]);
      end

      // Every chunk is freed once, on the release of its last copy
      assert (push_valid == last_e_q);
      if (push_valid) begin
        assert (push_chunk == last_chunk_e_q);
      end

      // Free plus taken equals the chunk count
      assert (free_count + held_count_q + popped == CHUNKS);

      // The watched chunk is in exactly one place once the sweep has ended
      if (init_done) begin
        assert (places == 8'd1);
      end
    end
  end

  // Helper invariants
  integer check;
  always @(*) begin
    check = 0;
    if (rst_n && started_q) begin
      assert (bump_count <= CHUNKS);
      assert (fifo_count <= CHUNKS);
      assert (fifo_wr_ptr == fifo_rd_ptr + fifo_count[CHUNK_W-1:0]);
      assert (push_count <= QUEUE);
      assert (push_tail == push_head + push_count[QUEUE_W-1:0]);
      assert (wb_count <= WB_QUEUE);
      assert (wb_tail == wb_head + wb_count[WB_QUEUE_W-1:0]);
      assert (CHUNKS - bump_count + fifo_count + push_count + held_count_q + popped == CHUNKS);
      assert (held_count_q <= CHUNKS);
      // A chunk popped twice would count twice in held_count_q only, so
      // the two counts can part only upwards
      assert (taken_total <= held_count_q);
      assert (push_count + rel_d_q <= QUEUE);
      assert (wb_count + (rel_d_q && unit_multi_d) <= WB_QUEUE);
      assert (pop_c == (pop_grant_c_q != 0));
      assert (pop_valid == (pop_grant_d_q != 0));
      assert (slot_owner_c == pop_grant_c_q);
      assert (pop_owner == pop_grant_d_q);
      assert ((pop_grant_c_q & (pop_grant_c_q - 1'b1)) == {NP{1'b0}});
      assert ((pop_grant_d_q & (pop_grant_d_q - 1'b1)) == {NP{1'b0}});
      if (rel_c) begin
        assert (push_room_q);
        if (rel_copies_c > rel_count_c) begin
          assert (wb_room_q);
        end
      end
      if (push_room_q) begin
        assert (push_count + rel_d_q < QUEUE);
      end
      if (wb_room_q) begin
        assert (wb_count + (rel_d_q && unit_multi_d) < WB_QUEUE);
      end
      assert (unit_rel_d == rel_d_q);
      if (rel_d_q) begin
        assert (taken_q[rel_chunk_d_q]);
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
        assert (taken_q == {CHUNKS{1'b0}});
        assert (held_count_q == {(CNT_W + 1) {1'b0}});
        assert (!pop_valid);
        assert (!rel_d_q);
        assert (bump_count == {CNT_W{1'b0}});
        assert (fifo_count == {CNT_W{1'b0}});
        assert (push_count == {(QUEUE_W + 1) {1'b0}});
        assert (wb_count == {(WB_QUEUE_W + 1) {1'b0}});
        assert (pop_grant_c_q == {NP{1'b0}});
        assert (pop_grant_d_q == {NP{1'b0}});
      end
      for (check = 0; check < CHUNKS; check = check + 1) begin
        if (init_done) begin
          assert (done_seen[check] == released_q[check]);
          if (released_q[check] != {DONE_W{1'b0}}) begin
            assert (taken_q[check]);
            assert (released_q[check] < copies_q[check]);
          end
        end else begin
          assert (released_q[check] == {DONE_W{1'b0}});
          if (check < sweep_count) begin
            assert (done_words[check*DONE_W+:DONE_W] == {DONE_W{1'b0}});
          end
        end
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always @(*) begin
    if (rst_n && started_q) begin
      cover (push_valid && rel_copies_d_q > 1);
      cover (popped && pop_owner == 2'b01);
      cover (popped && pop_owner == 2'b10);
      cover (push_valid && push_chunk == watch);
    end
  end

endmodule
