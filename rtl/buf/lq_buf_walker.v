// ============================================================================
// lq_buf_walker.v : discard walker with commit-drop queue
// ============================================================================

module lq_buf_walker (
    clk,
    rst_n,
    cd_valid,
    cd_first,
    cd_ccnt,
    cd_mask,
    cd_class,
    cd_charged,
    cd_copies,
    cd_count,
    cd_free,
    disc_valid,
    disc_ready,
    disc_rec,
    job_first,
    job_complete,
    cand_valid,
    cand_chunk,
    cand_copies,
    cand_count,
    cand_last,
    cand_unc_mask,
    cand_unc_class,
    grant,
    link_valid,
    link_chunk
);

  `include "lq_defs.vh"

  localparam integer NP = LQ_NPORT;
  localparam integer CDQ_DEPTH = 16;
  localparam integer CDQ_W = 4;

  input wire clk;
  input wire rst_n;

  input wire cd_valid;
  input wire [LQ_CHUNK_W-1:0] cd_first;
  input wire [LQ_CCNT_W-1:0] cd_ccnt;
  input wire [LQ_PMASK_W-1:0] cd_mask;
  input wire [LQ_CLASS_W-1:0] cd_class;
  input wire [LQ_CCNT_W-1:0] cd_charged;
  input wire [LQ_COPIES_W-1:0] cd_copies;
  input wire [LQ_COPIES_W-1:0] cd_count;
  output wire [CDQ_W:0] cd_free;

  input wire [NP-1:0] disc_valid;
  output wire [NP-1:0] disc_ready;
  input wire [NP*LQ_DISC_W-1:0] disc_rec;

  output wire [LQ_CHUNK_W-1:0] job_first;
  input wire job_complete;

  output wire cand_valid;
  output wire [LQ_CHUNK_W-1:0] cand_chunk;
  output wire [LQ_COPIES_W-1:0] cand_copies;
  output wire [LQ_COPIES_W-1:0] cand_count;
  output wire cand_last;
  output wire [LQ_PMASK_W-1:0] cand_unc_mask;
  output wire [LQ_CLASS_W-1:0] cand_unc_class;
  input wire grant;
  input wire link_valid;
  input wire [LQ_CHUNK_W-1:0] link_chunk;

  // ==========================================================================
  // Commit-drop queue
  // ==========================================================================
  reg [ LQ_CHUNK_W-1:0] cdq_first   [0:CDQ_DEPTH-1];
  reg [  LQ_CCNT_W-1:0] cdq_ccnt    [0:CDQ_DEPTH-1];
  reg [ LQ_PMASK_W-1:0] cdq_mask    [0:CDQ_DEPTH-1];
  reg [ LQ_CLASS_W-1:0] cdq_class   [0:CDQ_DEPTH-1];
  reg [  LQ_CCNT_W-1:0] cdq_charged [0:CDQ_DEPTH-1];
  reg [LQ_COPIES_W-1:0] cdq_copies  [0:CDQ_DEPTH-1];
  reg [LQ_COPIES_W-1:0] cdq_count   [0:CDQ_DEPTH-1];
  reg [      CDQ_W-1:0] cdq_head_q;
  reg [      CDQ_W-1:0] cdq_tail_q;
  reg [        CDQ_W:0] cdq_count_q;

  assign cd_free = CDQ_DEPTH[CDQ_W:0] - cdq_count_q;

  // ==========================================================================
  // Job being walked
  // ==========================================================================
  reg                       active_q;
  reg                       known_q;
  reg     [ LQ_CHUNK_W-1:0] first_q;
  reg     [ LQ_CHUNK_W-1:0] chunk_q;
  reg     [  LQ_CCNT_W-1:0] index_q;
  reg     [  LQ_CCNT_W-1:0] ccnt_q;
  reg     [LQ_COPIES_W-1:0] copies_q;
  reg     [LQ_COPIES_W-1:0] count_q;
  reg                       removed_q;
  reg     [ LQ_PMASK_W-1:0] unc_mask_q;
  reg     [ LQ_CLASS_W-1:0] unc_class_q;
  reg     [  LQ_CCNT_W-1:0] unc_limit_q;
  reg     [         NP-1:0] rr_q;
  reg                       settle_q;

  wire                      last_grant = grant && cand_last;
  wire                      idle = !active_q || last_grant;
  wire                      cdq_any = (cdq_count_q != {(CDQ_W + 1) {1'b0}});

  // residence copies round-robin, commit drops first
  wire    [       2*NP-1:0] disc_dbl = {disc_valid, disc_valid} & ~({{NP{1'b0}}, rr_q} - 1'b1);
  wire    [       2*NP-1:0] disc_hot = disc_dbl & ~(disc_dbl - 1'b1);
  wire    [         NP-1:0] disc_pick = disc_hot[NP-1:0] | disc_hot[2*NP-1:NP];
  wire                      take_cd = idle && cdq_any;
  wire                      take_disc = idle && !cdq_any && (disc_valid != {NP{1'b0}});

  // Copies of the same frame that other ports offer while a removed copy is
  // being taken are taken with it, and each chunk is then released once for
  // all of them. Copies that expire together cost one walk instead of one
  // walk each.
  reg     [         NP-1:0] merge;
  reg     [LQ_COPIES_W-1:0] merge_count;
  integer                   m;
  always @(*) begin
    merge       = {NP{1'b0}};
    merge_count = {LQ_COPIES_W{1'b0}};
    for (m = 0; m < NP; m = m + 1) begin
      if (active_q && removed_q && settle_q && disc_valid[m] &&
          (disc_rec[m*LQ_DISC_W+LQ_DISC_FIRST_LSB+:LQ_CHUNK_W] == first_q) &&
          (disc_rec[m*LQ_DISC_W+LQ_DISC_CLASS_LSB+:LQ_CLASS_W] == unc_class_q)) begin
        merge[m]    = 1'b1;
        merge_count = merge_count + 1'b1;
      end
    end
  end

  assign disc_ready = take_disc ? disc_pick : merge;

  reg [LQ_DISC_W-1:0] disc_sel;
  reg [LQ_PORT_W-1:0] disc_port;
  integer p;
  always @(*) begin
    disc_sel  = {LQ_DISC_W{1'b0}};
    disc_port = {LQ_PORT_W{1'b0}};
    for (p = 0; p < NP; p = p + 1) begin
      if (disc_pick[p]) begin
        disc_sel  = disc_sel | disc_rec[p*LQ_DISC_W+:LQ_DISC_W];
        disc_port = disc_port | p[LQ_PORT_W-1:0];
      end
    end
  end

  wire [ LQ_CCNT_W-1:0] disc_ccnt = disc_sel[LQ_DISC_CCNT_LSB+:LQ_CCNT_W];
  wire [LQ_PMASK_W-1:0] disc_onehot = {{(LQ_PMASK_W - 1) {1'b0}}, 1'b1} << disc_port;

  // The link answer is used in the cycle it arrives, so a chunk can be walked
  // every second cycle.
  assign job_first      = first_q;
  assign cand_valid     = active_q && (known_q || link_valid) && job_complete && !settle_q;
  assign cand_chunk     = known_q ? chunk_q : link_chunk;
  assign cand_copies    = copies_q;
  assign cand_count     = count_q;
  assign cand_last      = (index_q + 1'b1 == ccnt_q);
  // chunks above the queue charge were charged to the pool alone
  assign cand_unc_mask  = (index_q < unc_limit_q) ? unc_mask_q : {LQ_PMASK_W{1'b0}};
  assign cand_unc_class = unc_class_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cdq_head_q  <= {CDQ_W{1'b0}};
      cdq_tail_q  <= {CDQ_W{1'b0}};
      cdq_count_q <= {(CDQ_W + 1) {1'b0}};
      active_q    <= 1'b0;
      known_q     <= 1'b0;
      removed_q   <= 1'b0;
      index_q     <= {LQ_CCNT_W{1'b0}};
      ccnt_q      <= {LQ_CCNT_W{1'b0}};
      rr_q        <= {{(NP - 1) {1'b0}}, 1'b1};
      settle_q    <= 1'b0;
    end else begin
      // completion check of a new job, registered from the cycle after the take
      settle_q <= take_cd || take_disc;

      // queue
      if (cd_valid) begin
        cdq_first[cdq_tail_q]   <= cd_first;
        cdq_ccnt[cdq_tail_q]    <= cd_ccnt;
        cdq_mask[cdq_tail_q]    <= cd_mask;
        cdq_class[cdq_tail_q]   <= cd_class;
        cdq_charged[cdq_tail_q] <= cd_charged;
        cdq_copies[cdq_tail_q]  <= cd_copies;
        cdq_count[cdq_tail_q]   <= cd_count;
        cdq_tail_q              <= cdq_tail_q + 1'b1;
      end
      if (take_cd) begin
        cdq_head_q <= cdq_head_q + 1'b1;
      end
      cdq_count_q <= cdq_count_q + {{CDQ_W{1'b0}}, cd_valid} - {{CDQ_W{1'b0}}, take_cd};

      // job
      if (take_cd) begin
        active_q    <= (cdq_ccnt[cdq_head_q] != {LQ_CCNT_W{1'b0}});
        known_q     <= 1'b1;
        first_q     <= cdq_first[cdq_head_q];
        chunk_q     <= cdq_first[cdq_head_q];
        index_q     <= {LQ_CCNT_W{1'b0}};
        ccnt_q      <= cdq_ccnt[cdq_head_q];
        copies_q    <= cdq_copies[cdq_head_q];
        count_q     <= cdq_count[cdq_head_q];
        removed_q   <= 1'b0;
        unc_mask_q  <= cdq_mask[cdq_head_q];
        unc_class_q <= cdq_class[cdq_head_q];
        unc_limit_q <= cdq_charged[cdq_head_q];
      end else if (take_disc) begin
        active_q    <= (disc_ccnt != {LQ_CCNT_W{1'b0}});
        known_q     <= 1'b1;
        first_q     <= disc_sel[LQ_DISC_FIRST_LSB+:LQ_CHUNK_W];
        chunk_q     <= disc_sel[LQ_DISC_FIRST_LSB+:LQ_CHUNK_W];
        index_q     <= {LQ_CCNT_W{1'b0}};
        ccnt_q      <= disc_ccnt;
        copies_q    <= disc_sel[LQ_DISC_COPIES_LSB+:LQ_COPIES_W];
        count_q     <= {{(LQ_COPIES_W - 1) {1'b0}}, 1'b1};
        removed_q   <= 1'b1;
        unc_mask_q  <= disc_onehot;
        unc_class_q <= disc_sel[LQ_DISC_CLASS_LSB+:LQ_CLASS_W];
        unc_limit_q <= disc_ccnt;
        rr_q        <= {disc_pick[NP-2:0], disc_pick[NP-1]};
      end else if (merge != {NP{1'b0}}) begin
        count_q    <= count_q + merge_count;
        unc_mask_q <= unc_mask_q | merge;
      end else if (last_grant) begin
        active_q <= 1'b0;
      end else if (grant) begin
        index_q <= index_q + 1'b1;
        known_q <= 1'b0;
      end else if (link_valid && active_q) begin
        known_q <= 1'b1;
        chunk_q <= link_chunk;
      end
    end
  end

endmodule
