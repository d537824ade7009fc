// ============================================================================
// lq_tsel_queue.v : window lead and fit check of one queue head
// ============================================================================

module lq_tsel_queue #(
    parameter [ 1:0] KIND = 2'd0,
    parameter [31:0] EPT  = 32'd328
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [63:0] time_sched,
    input  wire        head_valid,
    input  wire [10:0] head_elen,
    input  wire [10:0] head_desc,
    input  wire        win_valid,
    input  wire [63:0] win_open,
    input  wire [63:0] win_close,
    input  wire [31:0] lead,
    input  wire [31:0] base_rel,
    input  wire        shaper_ok,
    output reg         elig,
    output reg  [10:0] desc,
    output reg         hold,
    output reg  [31:0] open_rel,
    output reg  [31:0] fit_rel,
    output reg  [15:0] occ
);

  `include "lq_defs.vh"

  // ==========================================================================
  // Per-kind constants
  // ==========================================================================
  // Occupancy is bytes x ns-per-byte in 16 fractional bits, rounded up:
  // 8.0008 and 0.80008 ns are 8 and 0.8 ns at +100 ppm, XGMII adds 3 bytes
  // of DIC, and the host stream moves 8 bytes per 3.003 ns core cycle plus
  // one idle cycle per frame.
  localparam [19:0] NS_PER_BYTE = (KIND == LQ_KIND_1G) ? 20'd524341 :
                                  (KIND == LQ_KIND_10G) ? 20'd52435 : 20'd24601;
  localparam [11:0] OVERHEAD = (KIND == LQ_KIND_1G) ? 12'd24 :
                               (KIND == LQ_KIND_10G) ? 12'd27 : 12'd8;
  localparam [31:0] REL_MAX = 32'h7FFF_FFFF;

  // ==========================================================================
  // Stage 1: distances from now, wire bytes
  // ==========================================================================
  wire [10:0] elen_min = (head_elen < 11'd60) ? 11'd60 : head_elen;
  wire [11:0] elen_host = ({1'b0, elen_min} + 12'd7) & 12'hFF8;
  wire [11:0] wire_bytes = ((KIND == LQ_KIND_HOST) ? elen_host : {1'b0, elen_min}) + OVERHEAD;

  reg         s1_hv;
  reg  [10:0] s1_desc;
  reg         s1_wv;
  reg  [63:0] s1_dopen;
  reg  [63:0] s1_dclose;
  reg  [11:0] s1_bytes;

  // ==========================================================================
  // Stage 2: clamp to 32 bits, occupancy product
  // ==========================================================================
  reg         s2_hv;
  reg  [10:0] s2_desc;
  reg         s2_wv;
  reg         s2_lead_ok;
  reg         s2_close_ok;
  reg  [31:0] s2_open;
  reg  [31:0] s2_close;
  reg  [31:0] s2_prod;

  wire        dopen_neg = s1_dopen[63];
  wire        dopen_big = !s1_dopen[63] && (s1_dopen[62:31] != 32'd0);
  wire        dclose_pos = !s1_dclose[63] && (s1_dclose != 64'd0);
  wire        dclose_big = !s1_dclose[63] && (s1_dclose[62:31] != 32'd0);
  wire        lead_ok = dopen_neg || (s1_dopen[62:32] == 31'd0 && s1_dopen[31:0] <= lead);

  // ==========================================================================
  // Stage 3: start, occupancy, hold
  // ==========================================================================
  reg  [10:0] s3_desc;
  reg         s3_ok;
  reg  [31:0] s3_open;
  reg  [31:0] s3_close;
  reg  [31:0] s3_fit;
  reg  [15:0] s3_occ;
  reg         s3_hold;

  wire [15:0] prod_up = s2_prod[31:16] + {15'd0, (s2_prod[15:0] != 16'd0)};

  // Stage 4 fit
  wire [32:0] fit_end = {1'b0, s3_fit} + {17'd0, s3_occ};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_hv       <= 1'b0;
      s1_desc     <= 11'd0;
      s1_wv       <= 1'b0;
      s1_dopen    <= 64'd0;
      s1_dclose   <= 64'd0;
      s1_bytes    <= 12'd0;
      s2_hv       <= 1'b0;
      s2_desc     <= 11'd0;
      s2_wv       <= 1'b0;
      s2_lead_ok  <= 1'b0;
      s2_close_ok <= 1'b0;
      s2_open     <= 32'd0;
      s2_close    <= 32'd0;
      s2_prod     <= 32'd0;
      s3_desc     <= 11'd0;
      s3_ok       <= 1'b0;
      s3_open     <= 32'd0;
      s3_close    <= 32'd0;
      s3_fit      <= 32'd0;
      s3_occ      <= 16'd0;
      s3_hold     <= 1'b0;
      elig        <= 1'b0;
      desc        <= 11'd0;
      hold        <= 1'b0;
      open_rel    <= 32'd0;
      fit_rel     <= 32'd0;
      occ         <= 16'd0;
    end else begin
      // stage 1
      s1_hv       <= head_valid;
      s1_desc     <= head_desc;
      s1_wv       <= win_valid;
      s1_dopen    <= win_open - time_sched;
      s1_dclose   <= win_close - time_sched;
      s1_bytes    <= wire_bytes;

      // stage 2: a far close saturates low, which can only refuse a frame
      s2_hv       <= s1_hv;
      s2_desc     <= s1_desc;
      s2_wv       <= s1_wv;
      s2_lead_ok  <= lead_ok;
      s2_close_ok <= dclose_pos;
      s2_open     <= dopen_neg ? 32'd0 : (dopen_big ? REL_MAX : s1_dopen[31:0]);
      s2_close    <= dclose_pos ? (dclose_big ? REL_MAX : s1_dclose[31:0]) : 32'd0;
      s2_prod     <= {20'd0, s1_bytes} * {12'd0, NS_PER_BYTE};

      // stage 3
      s3_desc     <= s2_desc;
      s3_ok       <= s2_hv && s2_wv && s2_lead_ok && s2_close_ok;
      s3_open     <= s2_open;
      s3_close    <= s2_close;
      s3_fit      <= (s2_open > base_rel) ? s2_open : base_rel;
      s3_occ      <= prod_up;
      s3_hold     <= (s2_open > EPT);

      // stage 4
      elig        <= s3_ok && shaper_ok && (fit_end <= {1'b0, s3_close});
      desc        <= s3_desc;
      hold        <= s3_hold;
      open_rel    <= s3_open;
      fit_rel     <= s3_fit;
      occ         <= s3_occ;
    end
  end

endmodule
