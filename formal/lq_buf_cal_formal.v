// ============================================================================
// lq_buf_cal_formal.v : proof harness of calendar bus ownership
// ============================================================================

module lq_buf_cal_formal (
    clk,
    rst_n,
    run,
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
    wk_cand_unc_class,
    push_room,
    wb_room,
    walk_room
);

  `include "lq_defs.vh"

  parameter integer NP = 2;
  parameter integer CHUNKS = 64;
  parameter integer DATA_W = 4;
  parameter integer COPIES_W = 2;

  // Six slots: port 1 writes in slots 0 and 3 and reads in 2 and 5, port 0
  // writes in slot 1 and reads in slot 4. Port 1 is the fast port.
  localparam integer SLOTS = 6;
  localparam integer SLOT_W = 3;
  localparam [SLOTS*LQ_CAL_W-1:0] TABLE = {5'h01, 5'h00, 5'h11, 5'h01, 5'h10, 5'h11};
  localparam [NP-1:0] FAST_MASK = 2'b10;

  localparam integer CHUNK_W = $clog2(CHUNKS);

  input wire clk;
  input wire rst_n;
  input wire run;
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
  input wire push_room;
  input wire wb_room;
  input wire walk_room;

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
  wire                  rel_c;
  wire [   CHUNK_W-1:0] rel_chunk_c;
  wire [  COPIES_W-1:0] rel_copies_c;
  wire [  COPIES_W-1:0] rel_count_c;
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
      .run        (run),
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
      .run              (run),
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

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The buffer's run flag is its init_done, which rises once after the free
  // list sweep and stays high until the next reset. The sweep takes far more
  // than the three cycles that fill the calendar pipeline.
  reg started_q;
  initial started_q = 1'b0;
  always @(posedge clk) started_q <= 1'b1;

  reg [1:0] settle_q;
  reg       run_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= 2'd0;
      run_q    <= 1'b0;
    end else begin
      if (settle_q != 2'd3) begin
        settle_q <= settle_q + 2'd1;
      end
      run_q <= run;
    end
  end

  always @(*) begin
    if (!started_q) begin
      assume (!rst_n);
    end
    if (settle_q != 2'd3) begin
      assume (!run);
    end
    if (run_q) begin
      assume (run);
    end
  end

  // ==========================================================================
  // Reference calendar
  // ==========================================================================
  // slot_q follows the sequencer's own slot counter, and the access stage
  // sees the entry of the slot three cycles back
  reg [SLOT_W-1:0] slot_q;
  reg [SLOT_W-1:0] slot_a_q;
  reg [SLOT_W-1:0] slot_b_q;
  reg [SLOT_W-1:0] slot_c_q;
  reg [       2:0] filled_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q   <= {SLOT_W{1'b0}};
      slot_a_q <= {SLOT_W{1'b0}};
      slot_b_q <= {SLOT_W{1'b0}};
      slot_c_q <= {SLOT_W{1'b0}};
      filled_q <= 3'd0;
    end else begin
      if (run) begin
        slot_q <= (slot_q == SLOTS - 1) ? {SLOT_W{1'b0}} : slot_q + 1'b1;
      end
      slot_a_q <= slot_q;
      slot_b_q <= slot_a_q;
      slot_c_q <= slot_b_q;
      filled_q <= {filled_q[1:0], 1'b1};
    end
  end

  wire [   LQ_CAL_W-1:0] entry_a = TABLE[slot_a_q*LQ_CAL_W+:LQ_CAL_W];
  wire [   LQ_CAL_W-1:0] entry_b = TABLE[slot_b_q*LQ_CAL_W+:LQ_CAL_W];
  wire [   LQ_CAL_W-1:0] entry_c = TABLE[slot_c_q*LQ_CAL_W+:LQ_CAL_W];

  // ==========================================================================
  // Grant stage, registered for the access stage
  // ==========================================================================
  reg                    run_b_q;
  reg  [         NP-1:0] wr_req_q;
  reg  [         NP-1:0] wr_grant_q;
  reg  [         NP-1:0] rd_grant_q;
  reg                    wk_grant_q;
  reg  [ NP*CHUNK_W-1:0] wr_chunk_q;
  reg  [ NP*CHUNK_W-1:0] wr_link_q;
  reg  [  NP*DATA_W-1:0] wr_data_q;
  reg  [ NP*CHUNK_W-1:0] rd_chunk_q;
  reg  [    CHUNK_W-1:0] wk_chunk_q;
  reg  [         NP-1:0] pop_grant_q;
  reg  [NP*COPIES_W-1:0] rd_copies_q;
  reg  [   COPIES_W-1:0] wk_copies_q;
  reg  [   COPIES_W-1:0] wk_count_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_b_q     <= 1'b0;
      wr_req_q    <= {NP{1'b0}};
      wr_grant_q  <= {NP{1'b0}};
      rd_grant_q  <= {NP{1'b0}};
      wk_grant_q  <= 1'b0;
      pop_grant_q <= {NP{1'b0}};
    end else begin
      run_b_q     <= run;
      wr_req_q    <= wr_req;
      wr_grant_q  <= wr_grant;
      rd_grant_q  <= rd_grant;
      wk_grant_q  <= wk_grant;
      pop_grant_q <= pop_grant;
    end
  end

  always @(posedge clk) begin
    wr_chunk_q  <= wr_chunk;
    wr_link_q   <= wr_link;
    wr_data_q   <= wr_data;
    rd_chunk_q  <= rd_cand_chunk;
    wk_chunk_q  <= wk_cand_chunk;
    rd_copies_q <= rd_cand_copies;
    wk_copies_q <= wk_cand_copies;
    wk_count_q  <= wk_cand_count;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  wire    [     NP-1:0] owner_b = {{(NP - 1) {1'b0}}, 1'b1} << cal_b_port;
  wire    [     NP-1:0] owner_c = {{(NP - 1) {1'b0}}, 1'b1} << cal_c_port;
  wire    [     NP-1:0] any_grant = wr_grant | rd_grant;

  // RAM commands of the access stage, driven by the proof script
  wire                  pkt_en;
  wire                  pkt_we;
  wire                  link_en;
  wire                  link_we;
  wire    [CHUNK_W-1:0] ram_addr;
  wire    [ DATA_W-1:0] ram_wdata;
  wire    [CHUNK_W-1:0] link_wdata;
  wire    [ SLOT_W-1:0] ahead_slot;

  integer               port;
  always @(*) begin
    port = 0;
    if (rst_n && started_q) begin
      // Calendar: every slot names one port and one direction, in table order
      if (filled_q[1]) begin
        assert ({cal_b_write, cal_b_port} == entry_b);
      end
      if (filled_q[2]) begin
        assert ({cal_c_write, cal_c_port} == entry_c);
      end
      assert (cal_b_port < NP);

      // Never two: at most one engine holds the grant stage of a slot
      assert ((any_grant & (any_grant - 1'b1)) == {NP{1'b0}});
      assert (!(wr_grant != 0 && rd_grant != 0));
      assert (!(wk_grant && any_grant != 0));
      assert ((pop_grant & ~owner_b) == {NP{1'b0}});
      if (pop_grant != 0) begin
        assert (cal_b_write);
      end

      // Only the owner, and only in its direction
      assert ((wr_grant & ~owner_b) == {NP{1'b0}});
      assert ((rd_grant & ~owner_b) == {NP{1'b0}});
      if (wr_grant != 0) begin
        assert (cal_b_write);
      end
      if (rd_grant != 0) begin
        assert (!cal_b_write);
      end

      // An owner that asks for its write slot always gets it
      if (run && cal_b_write && (wr_req & owner_b) != 0) begin
        assert (wr_grant == owner_b);
      end

      // Access stage: the RAMs carry exactly the granted engine's command
      assert (pkt_en == (wr_grant_q != 0 || rd_grant_q != 0));
      assert (link_en == (pkt_en || wk_grant_q));
      assert (pkt_we == (wr_grant_q != 0));
      assert (link_we == pkt_we);
      assert (pop_c == (pop_grant_q != 0));
      if (pkt_en && pkt_we) begin
        assert (cal_c_write);
        assert (wr_grant_q == owner_c);
        assert (!wk_grant_q);
      end
      if (pkt_en && !pkt_we) begin
        assert (!cal_c_write);
        assert (rd_grant_q == owner_c);
        assert (!wk_grant_q);
      end
      if (link_en && !pkt_en) begin
        assert (wk_grant_q);
        assert (!(run_b_q && cal_c_write && (wr_req_q & owner_c) != 0));
      end
      for (port = 0; port < NP; port = port + 1) begin
        if (wr_grant_q[port]) begin
          assert (ram_addr == wr_chunk_q[port*CHUNK_W+:CHUNK_W]);
          assert (ram_wdata == wr_data_q[port*DATA_W+:DATA_W]);
          assert (link_wdata == wr_link_q[port*CHUNK_W+:CHUNK_W]);
        end
        if (rd_grant_q[port]) begin
          assert (ram_addr == rd_chunk_q[port*CHUNK_W+:CHUNK_W]);
        end
      end
      if (wk_grant_q) begin
        assert (ram_addr == wk_chunk_q);
      end

      // Releases to the free list carry the granted reader's or walker's
      // chunk and counts, one copy for a reader
      assert (rel_c == (rd_grant_q != 0 || wk_grant_q));
      assert (rel_chunk_c == ram_addr);
      for (port = 0; port < NP; port = port + 1) begin
        if (rd_grant_q[port]) begin
          assert (rel_copies_c == rd_copies_q[port*COPIES_W+:COPIES_W]);
          assert (rel_count_c == {{(COPIES_W - 1) {1'b0}}, 1'b1});
        end
      end
      if (wk_grant_q) begin
        assert (rel_copies_c == wk_copies_q);
        assert (rel_count_c == wk_count_q);
      end
    end
  end

  // Helper invariants
  always @(*) begin
    if (rst_n && started_q) begin
      assert (ahead_slot == slot_q);
      assert (slot_q < SLOTS);
      assert (filled_q == 3'b000 || filled_q == 3'b001 || filled_q == 3'b011 || filled_q == 3'b111);
      assert ((settle_q == 2'd3) == filled_q[2]);
      assert (settle_q == {1'b0, filled_q[0]} + {1'b0, filled_q[1]} + {1'b0, filled_q[2]});
      if (filled_q[0]) begin
        assert ({cal_a_write, cal_a_port} == entry_a);
      end
      if (run_q) begin
        assert (filled_q[2]);
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always @(*) begin
    if (rst_n && started_q) begin
      cover (pkt_en && pkt_we && cal_c_port == 4'd0);
      cover (pkt_en && pkt_we && cal_c_port == 4'd1);
      cover (pkt_en && !pkt_we && cal_c_port == 4'd1);
      cover (link_en && !pkt_en && cal_c_write);
      cover (link_en && !pkt_en && !cal_c_write);
    end
  end

endmodule
