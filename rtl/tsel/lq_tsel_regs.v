// ============================================================================
// lq_tsel_regs.v : selection registers, calendar copy and chunk marks
// ============================================================================

module lq_tsel_regs #(
    parameter integer LQ_HAS_CBS = 1
) (
    input  wire              clk,
    input  wire              rst_n,
    // register access
    input  wire              rb_req,
    input  wire              rb_wr,
    input  wire [      11:0] rb_addr,
    input  wire [      31:0] rb_wdata,
    output reg               rb_ack,
    output reg               rb_err,
    output reg  [      31:0] rb_rdata,
    // per-port settings
    output wire [ 11*32-1:0] lead,
    output wire [  11*8-1:0] shaper_enable,
    output wire [ 88*32-1:0] shaper_avg,
    output wire [ 88*32-1:0] shaper_peak,
    output wire [ 88*32-1:0] shaper_burst,
    // calendar position
    input  wire              cal_run,
    output reg  [       5:0] cal_slot,
    // written-up-to marks
    input  wire [      21:0] mark_held_valid,
    input  wire [ 22*14-1:0] mark_held_chunk,
    input  wire [      21:0] mark_open_valid,
    input  wire [ 22*14-1:0] mark_open_first,
    output reg  [      21:0] held_valid,
    output reg  [ 22*14-1:0] held_chunk,
    output reg  [      21:0] open_valid,
    output reg  [ 22*14-1:0] open_first
);

  `include "lq_defs.vh"
  `include "lq_regs.vh"

  localparam integer NP = LQ_NPORT;
  localparam integer SH_COUNT = NP * 8;
  localparam [31:0] LEAD_RESET = 32'd2000;

  // ==========================================================================
  // Registers
  // ==========================================================================
  // Without the shaper its control and rate registers answer as unmapped
  reg [31:0] lead_q[0:NP-1];
  reg [7:0] sh_en_q[0:NP-1];
  reg [31:0] sh_avg_q[0:NP*8-1];
  reg [31:0] sh_peak_q[0:NP*8-1];
  reg [31:0] sh_burst_q[0:NP*8-1];

  wire [3:0] rb_port = rb_addr[11:8];
  wire [7:0] rb_off = rb_addr[7:0];
  wire port_ok = (rb_port < NP[3:0]);
  wire hit_lead = port_ok && (rb_off == LQ_TSEL_LEAD[7:0]);
  wire hit_ctrl = port_ok && (LQ_HAS_CBS != 0) && (rb_off == LQ_TSEL_CTRL[7:0]);
  wire [2:0] sh_class = rb_off[6:4] - 3'd1;
  wire [6:0] sh_index = {rb_port, sh_class};
  wire        hit_sh = port_ok && (LQ_HAS_CBS != 0) && (rb_off >= 8'h10) && (rb_off < 8'h90) &&
                       (rb_off[3:0] == 4'h0 || rb_off[3:0] == 4'h4 || rb_off[3:0] == 4'h8);
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < NP; k = k + 1) begin
        lead_q[k]  <= LEAD_RESET;
        sh_en_q[k] <= 8'd0;
      end
      for (k = 0; k < NP * 8; k = k + 1) begin
        sh_avg_q[k]   <= 32'd0;
        sh_peak_q[k]  <= 32'd0;
        sh_burst_q[k] <= 32'd0;
      end
      rb_ack   <= 1'b0;
      rb_err   <= 1'b0;
      rb_rdata <= 32'd0;
    end else begin
      rb_ack   <= rb_req;
      rb_err   <= rb_req && !(hit_lead || hit_ctrl || hit_sh);
      rb_rdata <= 32'd0;
      if (rb_req && rb_wr) begin
        if (hit_lead) lead_q[rb_port] <= rb_wdata;
        if (hit_ctrl) sh_en_q[rb_port] <= rb_wdata[7:0];
        if (hit_sh && rb_off[3:0] == LQ_TSEL_SH_TA[3:0]) sh_avg_q[sh_index] <= rb_wdata;
        if (hit_sh && rb_off[3:0] == LQ_TSEL_SH_TP[3:0]) sh_peak_q[sh_index] <= rb_wdata;
        if (hit_sh && rb_off[3:0] == LQ_TSEL_SH_M[3:0]) sh_burst_q[sh_index] <= rb_wdata;
      end
      // The port field can name ports 11 to 15. Every hit already requires
      // port_ok, and the range checks are repeated around the reads to keep
      // the indexes visibly inside the arrays.
      if (rb_req && !rb_wr) begin
        if (rb_port < NP[3:0]) begin
          if (hit_lead) rb_rdata <= lead_q[rb_port];
          if (hit_ctrl) rb_rdata <= {24'd0, sh_en_q[rb_port]};
        end
        if (sh_index < SH_COUNT[6:0]) begin
          if (hit_sh && rb_off[3:0] == LQ_TSEL_SH_TA[3:0]) rb_rdata <= sh_avg_q[sh_index];
          if (hit_sh && rb_off[3:0] == LQ_TSEL_SH_TP[3:0]) rb_rdata <= sh_peak_q[sh_index];
          if (hit_sh && rb_off[3:0] == LQ_TSEL_SH_M[3:0]) rb_rdata <= sh_burst_q[sh_index];
        end
      end
    end
  end

  genvar p;
  genvar c;
  generate
    for (p = 0; p < NP; p = p + 1) begin : g_port
      assign lead[p*32+:32]         = lead_q[p];
      assign shaper_enable[p*8+:8] = sh_en_q[p];
      for (c = 0; c < 8; c = c + 1) begin : g_class
        assign shaper_avg[(p*8+c)*32+:32]   = sh_avg_q[p*8+c];
        assign shaper_peak[(p*8+c)*32+:32]  = sh_peak_q[p*8+c];
        assign shaper_burst[(p*8+c)*32+:32] = sh_burst_q[p*8+c];
      end
    end
  endgenerate

  // ==========================================================================
  // Calendar position
  // ==========================================================================
  // A copy of the buffer's slot counter, which also starts at reset and steps
  // in every cycle of cal_run, so it runs three slots ahead of the bus
  localparam [LQ_CAL_SLOT_W-1:0] LAST_SLOT = LQ_CAL_SLOTS[LQ_CAL_SLOT_W-1:0] - 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_slot <= {LQ_CAL_SLOT_W{1'b0}};
    end else if (cal_run) begin
      cal_slot <= (cal_slot == LAST_SLOT) ? {LQ_CAL_SLOT_W{1'b0}} : cal_slot + 1'b1;
    end
  end

  // ==========================================================================
  // Written-up-to marks
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid <= {(2 * NP) {1'b0}};
      held_chunk <= {(2 * NP * LQ_CHUNK_W) {1'b0}};
      open_valid <= {(2 * NP) {1'b0}};
      open_first <= {(2 * NP * LQ_CHUNK_W) {1'b0}};
    end else begin
      held_valid <= mark_held_valid;
      held_chunk <= mark_held_chunk;
      open_valid <= mark_open_valid;
      open_first <= mark_open_first;
    end
  end

endmodule
