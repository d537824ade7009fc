// ============================================================================
// lq_gate_reply.v : gate register decode, answer and interrupts
// ============================================================================

module lq_gate_reply (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             rb_req,
    input  wire [      4:0] rb_port,
    output wire [     10:0] port_req,
    input  wire [     10:0] port_ack,
    input  wire [     10:0] port_err,
    input  wire [11*32-1:0] port_rdata,
    input  wire [     10:0] port_switch,
    input  wire [     10:0] port_error,
    output reg              rb_ack,
    output reg              rb_err,
    output reg  [     31:0] rb_rdata,
    output reg  [     15:0] irq_evt
);

  `include "lq_defs.vh"

  localparam integer NP = LQ_NPORT;

  // ==========================================================================
  // Port decode
  // ==========================================================================
  wire rb_hole = (rb_port >= NP[4:0]);

  genvar p;
  generate
    for (p = 0; p < NP; p = p + 1) begin : g_port
      assign port_req[p] = rb_req && (rb_port == p[4:0]);
    end
  endgenerate

  // ==========================================================================
  // Register answer and interrupt causes
  // ==========================================================================
  reg            hole_q;
  reg     [31:0] port_rdata_or;
  integer        k;

  always @(*) begin
    port_rdata_or = 32'd0;
    for (k = 0; k < NP; k = k + 1) begin
      port_rdata_or = port_rdata_or | port_rdata[k*32+:32];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hole_q   <= 1'b0;
      rb_ack   <= 1'b0;
      rb_err   <= 1'b0;
      rb_rdata <= 32'd0;
      irq_evt  <= 16'd0;
    end else begin
      hole_q                       <= rb_req && rb_hole;
      rb_ack                       <= (|port_ack) || hole_q;
      rb_err                       <= (|(port_ack & port_err)) || hole_q;
      rb_rdata                     <= port_rdata_or;
      irq_evt                      <= 16'd0;
      irq_evt[LQ_IRQB_GATE_SWITCH] <= |port_switch;
      irq_evt[LQ_IRQB_GATE_ERROR]  <= |port_error;
    end
  end

endmodule
