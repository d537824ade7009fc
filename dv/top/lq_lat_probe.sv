// ============================================================================
// lq_lat_probe.sv : stage timestamps of the frame path, for latency work
// ============================================================================
// Bound into lq_top. Prints one line per stage event when +lat_probe is given.

module lq_lat_probe (
    input logic        clk,
    input logic [10:0] rx_valid,
    input logic [10:0] rx_ready,
    input logic [10:0] rx_eof,
    input logic        buf_enq_valid,
    input logic [87:0] oq_head_valid,
    input logic [10:0] tsel_deq_valid,
    input logic [10:0] oq_deq_ack,
    input logic [10:0] tsel_sel_valid,
    input logic [10:0] egr_sel_ready,
    input logic [10:0] egr_rreq_valid,
    input logic [10:0] buf_rreq_ready,
    input logic        buf_rd_valid,
    input logic [ 3:0] buf_rd_port,
    input logic [10:0] egr_tx_valid,
    input logic [10:0] tx_ready,
    input logic [10:0] egr_tx_sof,
    input logic [ 9:0] mac_tx_sfd
);

  bit          enabled;
  longint      cycle;
  logic [87:0] head_before;
  logic [ 9:0] sfd_before;

  initial enabled = $test$plusargs("lat_probe");

  function automatic void note(string what, int port);
    if (enabled) $display("probe %0t %0d %s %0d", $realtime, cycle, what, port);
  endfunction

  always @(posedge clk) begin
    cycle++;
    for (int p = 0; p < 11; p++) begin
      if (rx_valid[p] && rx_ready[p] && rx_eof[p]) note("rx_last_word", p);
      if (tsel_deq_valid[p]) note("deq_valid", p);
      if (oq_deq_ack[p]) note("deq_ack", p);
      if (tsel_sel_valid[p] && egr_sel_ready[p]) note("sel_take", p);
      if (egr_rreq_valid[p] && buf_rreq_ready[p]) note("rreq_take", p);
      if (egr_tx_valid[p] && tx_ready[p] && egr_tx_sof[p]) note("tx_first_word", p);
    end
    if (buf_enq_valid) note("enqueue", 0);
    for (int q = 0; q < 88; q++) if (oq_head_valid[q] && !head_before[q]) note("head_valid", q);
    if (buf_rd_valid) note("chunk_read", int'(buf_rd_port));
    for (int p = 0; p < 10; p++) if (mac_tx_sfd[p] != sfd_before[p]) note("tx_sfd_event", p);
    head_before <= oq_head_valid;
    sfd_before  <= mac_tx_sfd;
  end

endmodule

bind lq_top lq_lat_probe u_lat_probe (
    .clk           (clk),
    .rx_valid      (rx_valid),
    .rx_ready      (rx_ready),
    .rx_eof        (rx_eof),
    .buf_enq_valid (buf_enq_valid),
    .oq_head_valid (oq_head_valid),
    .tsel_deq_valid(tsel_deq_valid),
    .oq_deq_ack    (oq_deq_ack),
    .tsel_sel_valid(tsel_sel_valid),
    .egr_sel_ready (egr_sel_ready),
    .egr_rreq_valid(egr_rreq_valid),
    .buf_rreq_ready(buf_rreq_ready),
    .buf_rd_valid  (buf_rd_valid),
    .buf_rd_port   (buf_rd_port),
    .egr_tx_valid  (egr_tx_valid),
    .tx_ready      (tx_ready),
    .egr_tx_sof    (egr_tx_sof),
    .mac_tx_sfd    (mac_tx_sfd)
);
