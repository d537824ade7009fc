// ============================================================================
// lq_egr_chk.sv : egress port handshake and credit checks
// ============================================================================

module lq_egr_port_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         tx_up,
    input logic         sel_valid,
    input logic         sel_ready,
    input logic         rreq_valid,
    input logic         rreq_ready,
    input logic [38:0]  rreq_rec,
    input logic         rd_valid,
    input logic         rd_credit,
    input logic         tx_valid,
    input logic         tx_ready,
    input logic [63:0]  tx_data,
    input logic         tx_sof,
    input logic         tx_eof,
    input logic [3:0]   tx_nbytes,
    input logic         launch_lost_s0
);

  // chunk places held by the port: received and not yet returned
  int held;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held <= 0;
    else held <= held + int'(rd_valid) - int'(rd_credit);
  end

  // frame framing on the transmit stream
  // A frame cut off while tx_up is low never shows its end word, and the
  // MAC forgets it at once, so the tracker restarts there too.
  logic in_frame;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_frame <= 1'b0;
    else if (!tx_up) in_frame <= 1'b0;
    else if (tx_valid && tx_ready) in_frame <= ~tx_eof;
  end

  a_credit_bound: assert property (@(posedge clk) disable iff (!rst_n)
    held >= 0 && held <= 2);

  a_rreq_stable: assert property (@(posedge clk) disable iff (!rst_n)
    rreq_valid && !rreq_ready |=> rreq_valid && $stable(rreq_rec));

  a_tx_stable: assert property (@(posedge clk) disable iff (!rst_n || !tx_up)
    tx_valid && !tx_ready |=> (tx_valid && $stable(tx_data) && $stable(tx_sof) && $stable(tx_eof)) || !tx_up);

  a_tx_sof_first: assert property (@(posedge clk) disable iff (!rst_n)
    tx_valid && tx_ready |-> tx_sof == !in_frame);

  a_tx_nbytes: assert property (@(posedge clk) disable iff (!rst_n)
    tx_valid |-> tx_nbytes != 4'd0 && tx_nbytes <= 4'd8 && (tx_eof || tx_nbytes == 4'd8));

  // never more than two held frames wait for their launch
  a_launch_room: assert property (@(posedge clk) disable iff (!rst_n) !launch_lost_s0);

  a_sel_known: assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({sel_ready, rreq_valid, tx_valid, rd_credit}));

endmodule

bind lq_egr_port lq_egr_port_chk u_chk (.*);
