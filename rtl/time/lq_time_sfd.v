// ============================================================================
// lq_time_sfd.v : compensated SFD stamp, two cycles
// ============================================================================

module lq_time_sfd #(
    parameter integer USE_LANE = 0
) (
    input wire clk,
    input wire rst_n,

    input wire        sfd,
    input wire [ 2:0] lane,
    input wire [35:0] move,

    input wire [47:0] time_sec,
    input wire [29:0] time_ns,
    input wire [ 3:0] time_frac_hi,
    input wire [31:0] time_mono,

    output wire         stamp_valid,
    output wire [109:0] stamp
);

  `include "lq_defs.vh"

  localparam [35:0] NS_PER_SEC_36 = 36'd1000000000;

  // 0.8 ns per lane in sixteenths of a nanosecond, rounded
  function [6:0] lane_sixteenths;
    input [2:0] lane_index;
    begin
      case (lane_index)
        3'd0:    lane_sixteenths = 7'd0;
        3'd1:    lane_sixteenths = 7'd13;
        3'd2:    lane_sixteenths = 7'd26;
        3'd3:    lane_sixteenths = 7'd38;
        3'd4:    lane_sixteenths = 7'd51;
        3'd5:    lane_sixteenths = 7'd64;
        3'd6:    lane_sixteenths = 7'd77;
        default: lane_sixteenths = 7'd90;
      endcase
    end
  endfunction

  // ==========================================================================
  // Stage 1: move in sixteenths, rounded to nearest
  // ==========================================================================
  // The seconds either side are formed here, so that stage 2 only selects.
  // The move holds the addend less the compensation plus half a nanosecond,
  // so the sum is the rounded time of the sampling edge.
  wire [ 6:0] lane_part = (USE_LANE != 0) ? lane_sixteenths(lane) : 7'd0;
  wire [35:0] ns_fine = {2'b00, time_ns, time_frac_hi};
  wire [35:0] mono_fine = {time_mono, time_frac_hi};
  // The low four bits are dropped by the rounding
  /* verilator lint_off UNUSEDSIGNAL */
  wire [35:0] ns_moved = ns_fine + move + {29'd0, lane_part};
  wire [35:0] mono_moved = mono_fine + move + {29'd0, lane_part};
  /* verilator lint_on UNUSEDSIGNAL */

  reg         s1_valid_q;
  reg  [47:0] s1_sec_q;
  reg  [47:0] s1_sec_down_q;
  reg  [47:0] s1_sec_up_q;
  reg  [31:0] s1_ns_q;
  reg  [31:0] s1_mono_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_sec_q   <= 48'd0;
      s1_sec_down_q <= 48'd0;
      s1_sec_up_q <= 48'd0;
      s1_ns_q    <= 32'd0;
      s1_mono_q  <= 32'd0;
    end else begin
      s1_valid_q <= sfd;
      if (sfd) begin
        s1_sec_q <= time_sec;
        s1_sec_down_q <= time_sec - 48'd1;
        s1_sec_up_q <= time_sec + 48'd1;
        s1_ns_q <= ns_moved[35:4];
        s1_mono_q <= mono_moved[35:4];
      end
    end
  end

  // ==========================================================================
  // Stage 2: borrow or carry across the second
  // ==========================================================================
  // Only the in-range candidate is kept, so its top bits are unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ 31:0] ns_up = s1_ns_q + NS_PER_SEC_36[31:0];
  wire [ 31:0] ns_down = s1_ns_q - NS_PER_SEC_36[31:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire         ns_borrow = s1_ns_q[31];
  // compared with the constant, to keep the carry off the subtract
  wire         ns_carry = ~ns_borrow & (s1_ns_q >= NS_PER_SEC_36[31:0]);

  reg          s2_valid_q;
  reg  [109:0] s2_stamp_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_stamp_q <= {LQ_STAMP_W{1'b0}};
    end else begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_stamp_q[LQ_STAMP_MONO_LSB+:LQ_MONO_W] <= s1_mono_q;
        if (ns_borrow) begin
          s2_stamp_q[LQ_STAMP_NS_LSB+:LQ_NS_W]   <= ns_up[29:0];
          s2_stamp_q[LQ_STAMP_SEC_LSB+:LQ_SEC_W] <= s1_sec_down_q;
        end else if (ns_carry) begin
          s2_stamp_q[LQ_STAMP_NS_LSB+:LQ_NS_W]   <= ns_down[29:0];
          s2_stamp_q[LQ_STAMP_SEC_LSB+:LQ_SEC_W] <= s1_sec_up_q;
        end else begin
          s2_stamp_q[LQ_STAMP_NS_LSB+:LQ_NS_W]   <= s1_ns_q[29:0];
          s2_stamp_q[LQ_STAMP_SEC_LSB+:LQ_SEC_W] <= s1_sec_q;
        end
      end
    end
  end

  assign stamp_valid = s2_valid_q;
  assign stamp       = s2_stamp_q;

endmodule
