// ============================================================================
// lq_gate.v : gate control lists of all ports
// ============================================================================

module lq_gate (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [     63:0] time_sched,
    input  wire             time_step,
    output wire [     87:0] win_valid,
    output wire [88*64-1:0] win_open,
    output wire [88*64-1:0] win_close,
    output wire [     87:0] win_next_valid,
    output wire [88*64-1:0] win_next_open,
    output wire [88*64-1:0] win_next_close,
    output wire [     87:0] gate_state,
    input  wire             rb_req,
    input  wire             rb_wr,
    input  wire [     11:0] rb_addr,
    input  wire [     31:0] rb_wdata,
    output reg              rb_ack,
    output reg              rb_err,
    output reg  [     31:0] rb_rdata,
    output reg  [     15:0] irq_evt
);

  `include "lq_defs.vh"

  localparam integer NP = LQ_NPORT;

  wire [      4:0] rb_port = rb_addr[11:7];
  wire             rb_hole = (rb_port >= NP[4:0]);

  wire [   NP-1:0] port_ack;
  wire [   NP-1:0] port_err;
  wire [NP*32-1:0] port_rdata;
  wire [   NP-1:0] port_switch;
  wire [   NP-1:0] port_error;

  wire [   NP-1:0] rem_req;
  wire [NP*64-1:0] rem_time;
  wire [NP*64-1:0] rem_base;
  wire [NP*32-1:0] rem_cycle;
  wire [   NP-1:0] rem_gnt;
  wire [   NP-1:0] rem_done;
  wire [     63:0] rem_result;

  // ==========================================================================
  // Ports
  // ==========================================================================
  genvar p;
  generate
    for (p = 0; p < NP; p = p + 1) begin : g_port
      lq_gate_port u_port (
          .clk       (clk),
          .rst_n     (rst_n),
          .time_sched(time_sched),
          .time_step (time_step),
          .rb_req    (rb_req && (rb_port == p[4:0])),
          .rb_wr     (rb_wr),
          .rb_addr   (rb_addr[6:0]),
          .rb_wdata  (rb_wdata),
          .rb_ack    (port_ack[p]),
          .rb_err    (port_err[p]),
          .rb_rdata  (port_rdata[p*32+:32]),
          .rem_req   (rem_req[p]),
          .rem_time  (rem_time[p*64+:64]),
          .rem_base  (rem_base[p*64+:64]),
          .rem_cycle (rem_cycle[p*32+:32]),
          .rem_gnt   (rem_gnt[p]),
          .rem_done  (rem_done[p]),
          .rem_result(rem_result),
          .win_valid (win_valid[p*8+:8]),
          .win_open  (win_open[p*512+:512]),
          .win_close (win_close[p*512+:512]),
          .next_valid(win_next_valid[p*8+:8]),
          .next_open (win_next_open[p*512+:512]),
          .next_close(win_next_close[p*512+:512]),
          .gate_state(gate_state[p*8+:8]),
          .evt_switch(port_switch[p]),
          .evt_error (port_error[p])
      );
    end
  endgenerate

  // ==========================================================================
  // Shared cycle-start engine
  // ==========================================================================
  lq_gate_rem #(
      .NREQ(NP)
  ) u_rem (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (rem_req),
      .req_time (rem_time),
      .req_base (rem_base),
      .req_cycle(rem_cycle),
      .gnt      (rem_gnt),
      .done     (rem_done),
      .result   (rem_result)
  );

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
