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
    output wire             rb_ack,
    output wire             rb_err,
    output wire [     31:0] rb_rdata,
    output wire [     15:0] irq_evt
);

  `include "lq_defs.vh"

  localparam integer NP = LQ_NPORT;

  wire [   NP-1:0] port_req;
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
          .rb_req    (port_req[p]),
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
  // Register decode, answer and interrupts
  // ==========================================================================
  lq_gate_reply u_reply (
      .clk        (clk),
      .rst_n      (rst_n),
      .rb_req     (rb_req),
      .rb_port    (rb_addr[11:7]),
      .port_req   (port_req),
      .port_ack   (port_ack),
      .port_err   (port_err),
      .port_rdata (port_rdata),
      .port_switch(port_switch),
      .port_error (port_error),
      .rb_ack     (rb_ack),
      .rb_err     (rb_err),
      .rb_rdata   (rb_rdata),
      .irq_evt    (irq_evt)
  );

endmodule
