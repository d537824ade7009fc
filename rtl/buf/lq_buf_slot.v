// ============================================================================
// lq_buf_slot.v : slot pipeline with the packet and link RAMs
// ============================================================================

module lq_buf_slot (
    clk,
    rst_n,
    run,
    cal_a_port,
    cal_a_write,
    cal_b_port,
    cal_b_write,
    wr_req,
    wr_chunk,
    wr_link,
    wr_data,
    wr_grant,
    pop_req,
    pop_grant,
    pop_owner,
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
    rd_grant,
    rd_link,
    wk_job_first,
    wk_job_complete,
    wk_cand_valid,
    wk_cand_chunk,
    wk_cand_copies,
    wk_cand_count,
    wk_cand_last,
    wk_cand_unc_mask,
    wk_cand_unc_class,
    wk_grant,
    wk_link,
    link_rdata,
    push_room,
    wb_room,
    walk_room,
    pop_c,
    rel_c,
    rel_chunk_c,
    rel_copies_c,
    rel_count_c,
    unc_valid,
    unc_mask,
    unc_class,
    rd_valid,
    rd_port,
    rd_data,
    rd_last
);

  `include "lq_defs.vh"

  // Sizes of the proofs can be set here. FAST_MASK marks the ports that start
  // a frame only once it is completely written.
  parameter integer NP = LQ_NPORT;
  parameter integer CHUNKS = LQ_NCHUNK;
  parameter integer DATA_W = LQ_CHUNK_DW;
  parameter integer COPIES_W = LQ_COPIES_W;
  parameter integer PMASK_W = LQ_PMASK_W;
  parameter [NP-1:0] FAST_MASK = (1 << LQ_PORT_10G0) | (1 << LQ_PORT_10G1);

  localparam integer CHUNK_W = $clog2(CHUNKS);

  input wire clk;
  input wire rst_n;
  input wire run;

  // calendar
  input wire [LQ_PORT_W-1:0] cal_a_port;
  input wire cal_a_write;
  input wire [LQ_PORT_W-1:0] cal_b_port;
  input wire cal_b_write;

  // write engines
  input wire [NP-1:0] wr_req;
  input wire [NP*CHUNK_W-1:0] wr_chunk;
  input wire [NP*CHUNK_W-1:0] wr_link;
  input wire [NP*DATA_W-1:0] wr_data;
  output wire [NP-1:0] wr_grant;
  input wire [NP-1:0] pop_req;
  output wire [NP-1:0] pop_grant;
  output wire [NP-1:0] pop_owner;
  input wire [2*NP-1:0] hold_valid;
  input wire [2*NP*CHUNK_W-1:0] hold_chunk;
  input wire [2*NP-1:0] open_valid;
  input wire [2*NP*CHUNK_W-1:0] open_first;

  // read engines
  input wire [NP-1:0] rd_cand_valid;
  input wire [NP*CHUNK_W-1:0] rd_cand_chunk;
  input wire [NP-1:0] rd_cand_start;
  input wire [NP-1:0] rd_cand_last;
  input wire [NP*COPIES_W-1:0] rd_cand_copies;
  input wire [NP*LQ_CLASS_W-1:0] rd_cand_class;
  output wire [NP-1:0] rd_grant;
  output wire [NP-1:0] rd_link;

  // discard walker
  input wire [CHUNK_W-1:0] wk_job_first;
  output wire wk_job_complete;
  input wire wk_cand_valid;
  input wire [CHUNK_W-1:0] wk_cand_chunk;
  input wire [COPIES_W-1:0] wk_cand_copies;
  input wire [COPIES_W-1:0] wk_cand_count;
  input wire wk_cand_last;
  input wire [PMASK_W-1:0] wk_cand_unc_mask;
  input wire [LQ_CLASS_W-1:0] wk_cand_unc_class;
  output wire wk_grant;
  output wire wk_link;
  output wire [CHUNK_W-1:0] link_rdata;

  // free list
  input wire push_room;
  input wire wb_room;
  input wire walk_room;
  output wire pop_c;
  output wire rel_c;
  output wire [CHUNK_W-1:0] rel_chunk_c;
  output wire [COPIES_W-1:0] rel_copies_c;
  output wire [COPIES_W-1:0] rel_count_c;

  // uncharge
  output wire unc_valid;
  output wire [PMASK_W-1:0] unc_mask;
  output wire [LQ_CLASS_W-1:0] unc_class;

  // read return bus
  output reg rd_valid;
  output reg [LQ_PORT_W-1:0] rd_port;
  output wire [DATA_W-1:0] rd_data;
  output reg rd_last;

  // ==========================================================================
  // Check stage: written-up-to marks, two cycles before the slot
  // ==========================================================================
  // Every unwritten chunk of a frame is one of its engine's two held
  // numbers, and a frame with an unwritten chunk has its first chunk among
  // the engines' open marks. Both sets only shrink for chunks in frames, so a
  // check made early can only leave a slot unused.
  // slot owners are picked by AND-OR over the ports, so no index passes port 10
  reg                   a_valid;
  reg                   a_start;
  reg                   a_fast;
  reg     [CHUNK_W-1:0] a_chunk;
  integer               n;
  always @(*) begin
    a_valid = 1'b0;
    a_start = 1'b0;
    a_fast  = 1'b0;
    a_chunk = {CHUNK_W{1'b0}};
    for (n = 0; n < NP; n = n + 1) begin
      if (cal_a_port == n[LQ_PORT_W-1:0]) begin
        a_valid = rd_cand_valid[n];
        a_start = rd_cand_start[n];
        a_fast  = FAST_MASK[n];
        a_chunk = rd_cand_chunk[n*CHUNK_W+:CHUNK_W];
      end
    end
  end

  reg a_held_hit;
  reg a_open_hit;
  reg wk_open_hit;
  integer m;
  always @(*) begin
    a_held_hit  = 1'b0;
    a_open_hit  = 1'b0;
    wk_open_hit = 1'b0;
    for (m = 0; m < 2 * NP; m = m + 1) begin
      if (hold_valid[m] && (hold_chunk[m*CHUNK_W+:CHUNK_W] == a_chunk)) begin
        a_held_hit = 1'b1;
      end
      if (open_valid[m] && (open_first[m*CHUNK_W+:CHUNK_W] == a_chunk)) begin
        a_open_hit = 1'b1;
      end
      if (open_valid[m] && (open_first[m*CHUNK_W+:CHUNK_W] == wk_job_first)) begin
        wk_open_hit = 1'b1;
      end
    end
  end

  reg b_rd_ok_q;
  reg wk_job_complete_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_rd_ok_q         <= 1'b0;
      wk_job_complete_q <= 1'b0;
    end else begin
      b_rd_ok_q <= !cal_a_write && a_valid && !a_held_hit && !(a_fast && a_start && a_open_hit);
      wk_job_complete_q <= !wk_open_hit;
    end
  end

  // ==========================================================================
  // Grant stage, one cycle before the slot
  // ==========================================================================
  wire [        NP-1:0] b_port_hot = {{(NP - 1) {1'b0}}, 1'b1} << cal_b_port;

  reg                   b_wr_req;
  reg                   b_pop_req;
  reg  [   CHUNK_W-1:0] b_wr_chunk;
  reg  [   CHUNK_W-1:0] b_wr_link;
  reg  [    DATA_W-1:0] b_wr_data;
  reg                   b_rd_valid;
  reg                   b_rd_last;
  reg  [   CHUNK_W-1:0] b_rd_chunk;
  reg  [  COPIES_W-1:0] b_rd_copies;
  reg  [LQ_CLASS_W-1:0] b_rd_class;
  always @(*) begin
    b_wr_req    = 1'b0;
    b_pop_req   = 1'b0;
    b_wr_chunk  = {CHUNK_W{1'b0}};
    b_wr_link   = {CHUNK_W{1'b0}};
    b_wr_data   = {DATA_W{1'b0}};
    b_rd_valid  = 1'b0;
    b_rd_last   = 1'b0;
    b_rd_chunk  = {CHUNK_W{1'b0}};
    b_rd_copies = {COPIES_W{1'b0}};
    b_rd_class  = {LQ_CLASS_W{1'b0}};
    for (n = 0; n < NP; n = n + 1) begin
      if (b_port_hot[n]) begin
        b_wr_req    = wr_req[n];
        b_pop_req   = pop_req[n];
        b_wr_chunk  = wr_chunk[n*CHUNK_W+:CHUNK_W];
        b_wr_link   = wr_link[n*CHUNK_W+:CHUNK_W];
        b_wr_data   = wr_data[n*DATA_W+:DATA_W];
        b_rd_valid  = rd_cand_valid[n];
        b_rd_last   = rd_cand_last[n];
        b_rd_chunk  = rd_cand_chunk[n*CHUNK_W+:CHUNK_W];
        b_rd_copies = rd_cand_copies[n*COPIES_W+:COPIES_W];
        b_rd_class  = rd_cand_class[n*LQ_CLASS_W+:LQ_CLASS_W];
      end
    end
  end

  wire b_write = run && cal_b_write && b_wr_req;
  wire b_rd_multi = (b_rd_copies > {{(COPIES_W - 1) {1'b0}}, 1'b1});
  wire b_read = run && !cal_b_write && b_rd_ok_q && b_rd_valid &&
      push_room && (wb_room || !b_rd_multi);
  wire b_wk_multi = (wk_cand_copies > wk_cand_count);
  wire b_walk = run && !b_write && !b_read && wk_cand_valid && push_room &&
      (walk_room || !b_wk_multi);
  assign wr_grant  = b_write ? b_port_hot : {NP{1'b0}};
  assign pop_grant = (run && cal_b_write && b_pop_req) ? b_port_hot : {NP{1'b0}};
  assign rd_grant  = b_read ? b_port_hot : {NP{1'b0}};
  assign wk_grant  = b_walk;

  // access-stage commands
  reg                  c_pkt_en_q;
  reg                  c_pkt_we_q;
  reg [   CHUNK_W-1:0] c_pkt_addr_q;
  reg [    DATA_W-1:0] c_pkt_wdata_q;
  reg                  c_link_en_q;
  reg                  c_link_we_q;
  reg [   CHUNK_W-1:0] c_link_wdata_q;
  reg                  c_pop_q;
  reg                  c_rel_q;
  reg [  COPIES_W-1:0] c_rel_copies_q;
  reg [  COPIES_W-1:0] c_rel_count_q;
  reg                  c_read_q;
  reg                  c_last_q;
  reg [ LQ_PORT_W-1:0] c_port_q;
  reg [        NP-1:0] pop_owner_c_q;
  reg [        NP-1:0] pop_owner_d_q;
  reg [        NP-1:0] rd_link_c_q;
  reg [        NP-1:0] rd_link_d_q;
  reg                  wk_link_c_q;
  reg                  wk_link_d_q;
  reg                  unc_valid_q;
  reg [   PMASK_W-1:0] unc_mask_q;
  reg [LQ_CLASS_W-1:0] unc_class_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_pkt_en_q     <= 1'b0;
      c_pkt_we_q     <= 1'b0;
      c_link_en_q    <= 1'b0;
      c_link_we_q    <= 1'b0;
      c_pop_q        <= 1'b0;
      c_rel_q        <= 1'b0;
      c_read_q       <= 1'b0;
      c_last_q       <= 1'b0;
      c_port_q       <= {LQ_PORT_W{1'b0}};
      pop_owner_c_q  <= {NP{1'b0}};
      pop_owner_d_q  <= {NP{1'b0}};
      rd_link_c_q    <= {NP{1'b0}};
      rd_link_d_q    <= {NP{1'b0}};
      wk_link_c_q    <= 1'b0;
      wk_link_d_q    <= 1'b0;
      unc_valid_q    <= 1'b0;
      unc_mask_q     <= {PMASK_W{1'b0}};
      unc_class_q    <= {LQ_CLASS_W{1'b0}};
      c_rel_copies_q <= {COPIES_W{1'b0}};
      c_rel_count_q  <= {COPIES_W{1'b0}};
    end else begin
      c_pkt_en_q    <= b_write || b_read;
      c_pkt_we_q    <= b_write;
      c_link_en_q   <= b_write || b_read || b_walk;
      c_link_we_q   <= b_write;
      c_pop_q       <= pop_grant != {NP{1'b0}};
      pop_owner_c_q <= pop_grant;
      pop_owner_d_q <= pop_owner_c_q;
      c_rel_q       <= b_read || b_walk;
      c_read_q      <= b_read;
      c_last_q      <= b_read && b_rd_last;
      c_port_q      <= cal_b_port;
      rd_link_c_q   <= (b_read && !b_rd_last) ? b_port_hot : {NP{1'b0}};
      rd_link_d_q   <= rd_link_c_q;
      wk_link_c_q   <= b_walk && !wk_cand_last;
      wk_link_d_q   <= wk_link_c_q;
      if (b_read) begin
        c_rel_copies_q <= b_rd_copies;
        c_rel_count_q  <= {{(COPIES_W - 1) {1'b0}}, 1'b1};
      end else begin
        c_rel_copies_q <= wk_cand_copies;
        c_rel_count_q  <= wk_cand_count;
      end
      unc_valid_q <= b_read || b_walk;
      unc_mask_q  <= b_read ? b_port_hot : wk_cand_unc_mask;
      unc_class_q <= b_read ? b_rd_class : wk_cand_unc_class;
    end
  end

  always @(posedge clk) begin
    c_pkt_addr_q   <= b_write ? b_wr_chunk : (b_read ? b_rd_chunk : wk_cand_chunk);
    c_pkt_wdata_q  <= b_wr_data;
    c_link_wdata_q <= b_wr_link;
  end

  // ==========================================================================
  // Access stage: packet and link RAMs
  // ==========================================================================
  lq_ram_1p #(
      .DEPTH    (CHUNKS),
      .WIDTH    (DATA_W),
      .MUX_GROUP(8)
  ) u_packet_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (c_pkt_en_q),
      .we   (c_pkt_we_q),
      .addr (c_pkt_addr_q),
      .wdata(c_pkt_wdata_q),
      .rdata(rd_data)
  );

  lq_ram_1p #(
      .DEPTH(CHUNKS),
      .WIDTH(CHUNK_W)
  ) u_link_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (c_link_en_q),
      .we   (c_link_we_q),
      .addr (c_pkt_addr_q),
      .wdata(c_link_wdata_q),
      .rdata(link_rdata)
  );

  // ==========================================================================
  // Read return bus
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid <= 1'b0;
      rd_port  <= {LQ_PORT_W{1'b0}};
      rd_last  <= 1'b0;
    end else begin
      rd_valid <= c_read_q;
      rd_port  <= c_port_q;
      rd_last  <= c_last_q;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign pop_owner       = pop_owner_d_q;
  assign rd_link         = rd_link_d_q;
  assign wk_job_complete = wk_job_complete_q;
  assign wk_link         = wk_link_d_q;
  assign pop_c           = c_pop_q;
  assign rel_c           = c_rel_q;
  assign rel_chunk_c     = c_pkt_addr_q;
  assign rel_copies_c    = c_rel_copies_q;
  assign rel_count_c     = c_rel_count_q;
  assign unc_valid       = unc_valid_q;
  assign unc_mask        = unc_mask_q;
  assign unc_class       = unc_class_q;

endmodule
