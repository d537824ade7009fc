// ============================================================================
// tb_gmii_loop.sv : behavioral GMII loopback between two clocks
// ============================================================================
`timescale 1ns / 1fs

// Cut-through with a fixed fill of FILL bytes. A frame starts once FILL of
// its bytes have arrived and min_gap idles have passed, which keeps a
// +-100 ppm clock pair from underrunning. Every SFD sampled on rx and every
// SFD launched on tx is logged with its clock edge.
module tb_gmii_loop #(
    parameter int FILL = 16
) (
    input  logic       rx_clk,
    input  logic [7:0] rx_data,
    input  logic       rx_valid,
    input  logic       rx_error,
    input  logic       tx_clk,
    output logic [7:0] tx_data,
    output logic       tx_valid,
    output logic       tx_error
);
  class held_frame;
    bit [8:0] bytes    [$];
    bit       complete;
  endclass

  int        min_gap = 12;
  realtime   rx_sfd            [$];
  int        rx_gap            [$];
  realtime   tx_launch         [$];
  int        underruns;

  held_frame arriving          [$];
  held_frame receiving;
  held_frame sending;
  int        rx_idle = 1 << 20;
  bit        rx_seen_sfd;
  int        tx_index;
  int        tx_idle = 1 << 20;
  bit        tx_seen_sfd;

  // receive
  always @(posedge rx_clk) begin
    if (rx_valid === 1'b1) begin
      if (receiving == null) begin
        receiving = new;
        arriving.push_back(receiving);
        rx_gap.push_back(rx_idle);
        rx_seen_sfd = 0;
      end
      if (!rx_seen_sfd && rx_data == 8'hD5) begin
        rx_seen_sfd = 1;
        rx_sfd.push_back($realtime);
      end
      receiving.bytes.push_back({rx_error, rx_data});
    end else begin
      if (receiving != null) begin
        receiving.complete = 1;
        receiving = null;
        rx_idle = 0;
        if (!rx_seen_sfd) rx_sfd.push_back(-1);
      end
      if (rx_idle < (1 << 20)) rx_idle++;
    end
  end

  // transmit
  always @(posedge tx_clk) begin
    if (sending == null && arriving.size() > 0 && tx_idle >= min_gap
        && (arriving[0].complete || arriving[0].bytes.size() >= FILL)) begin
      sending     = arriving.pop_front();
      tx_index    = 0;
      tx_seen_sfd = 0;
    end
    if (sending != null) begin
      if (tx_index >= sending.bytes.size()) begin
        underruns++;
        $error("tb_gmii_loop: underrun");
      end
      tx_valid <= 1'b1;
      tx_error <= sending.bytes[tx_index][8];
      tx_data  <= sending.bytes[tx_index][7:0];
      if (!tx_seen_sfd && sending.bytes[tx_index][7:0] == 8'hD5) begin
        tx_seen_sfd = 1;
        tx_launch.push_back($realtime);
      end
      tx_index++;
      if (sending.complete && tx_index == sending.bytes.size()) begin
        if (!tx_seen_sfd) tx_launch.push_back(-1);
        sending = null;
        tx_idle = 0;
      end
    end else begin
      tx_valid <= 1'b0;
      tx_error <= 1'b0;
      tx_data  <= 8'h00;
      if (tx_idle < (1 << 20)) tx_idle++;
    end
  end
endmodule
