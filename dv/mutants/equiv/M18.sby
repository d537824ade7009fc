# ============================================================================
# M18.sby : transmit alive flag set at reset, equal to the design
# ============================================================================
# gate: rtl/mac/lq_mac_port.v
# The flag reaches the rest of the port only through tx_up, so the miter
# asserts that tx_up of both copies agrees. The other logic is the same in
# both copies and is driven by the same inputs.
[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_verilog -I @ROOT@/rtl/include @ROOT@/rtl/common/lq_sync_bit.v @ROOT@/rtl/common/lq_rst_sync.v @ROOT@/rtl/common/lq_cdc_guard.v @ROOT@/rtl/common/lq_sync_toggle.v @ROOT@/rtl/common/lq_async_fifo.v @ROOT@/rtl/common/lq_ram_macro_tile.v @ROOT@/rtl/common/lq_ram_1p.v
read_verilog -I @ROOT@/rtl/include @ROOT@/rtl/mac/lq_mac_crc8.v @ROOT@/rtl/mac/lq_mac_gmii_rx.v @ROOT@/rtl/mac/lq_mac_gmii_tx.v @ROOT@/rtl/mac/lq_mac_xgmii_rx.v @ROOT@/rtl/mac/lq_mac_xgmii_tx.v @ROOT@/rtl/mac/lq_mac_rx_core.v @ROOT@/rtl/mac/lq_mac_tx_core.v @ROOT@/rtl/mac/lq_mac_rmon.v @ROOT@/rtl/mac/lq_mac_port.v
read_verilog -I @ROOT@/rtl/include @GATE@/lq_mac_port.v
read_verilog -formal @ROOT@/formal/lq_formal_clocks.v
read_verilog -formal miter.v
hierarchy -top lq_mac_port_miter
prep -top lq_mac_port_miter

[file miter.v]
module lq_mac_port_pair #(
    parameter [1:0] KIND = 2'd0
) (
    input wire          clk,
    input wire          rst_n,
    input wire          core_ready,
    input wire          phy_rx_clk,
    input wire          phy_rx_rst_n,
    input wire [  63:0] phy_rxd,
    input wire [   7:0] phy_rxc,
    input wire          phy_tx_clk,
    input wire          phy_tx_rst_n,
    input wire          rx_enable,
    input wire          tx_enable,
    input wire [  10:0] maxlen,
    input wire          rx_ready,
    input wire          rx_stamp_in_valid,
    input wire [ 109:0] rx_stamp_in,
    input wire          tx_valid,
    input wire [  63:0] tx_data,
    input wire          tx_sof,
    input wire          tx_eof,
    input wire [   3:0] tx_nbytes,
    input wire          tx_hold,
    input wire          tx_launch,
    input wire          rmon_rd_req,
    input wire [   4:0] rmon_rd_index,
    output wire         design_tx_up,
    output wire         mutant_tx_up
);

  // Design and mutant on the same inputs
  lq_mac_port #(
      .KIND(KIND)
  ) design (
      .clk              (clk),
      .rst_n            (rst_n),
      .core_ready       (core_ready),
      .phy_rx_clk       (phy_rx_clk),
      .phy_rx_rst_n     (phy_rx_rst_n),
      .phy_rxd          (phy_rxd),
      .phy_rxc          (phy_rxc),
      .phy_tx_clk       (phy_tx_clk),
      .phy_tx_rst_n     (phy_tx_rst_n),
      .phy_txd          (),
      .phy_txc          (),
      .rx_enable        (rx_enable),
      .tx_enable        (tx_enable),
      .maxlen           (maxlen),
      .rx_valid         (),
      .rx_ready         (rx_ready),
      .rx_data          (),
      .rx_sof           (),
      .rx_eof           (),
      .rx_nbytes        (),
      .rx_status        (),
      .rx_stamp         (),
      .rx_sfd           (),
      .rx_sfd_lane      (),
      .rx_stamp_in_valid(rx_stamp_in_valid),
      .rx_stamp_in      (rx_stamp_in),
      .tx_valid         (tx_valid),
      .tx_ready         (),
      .tx_data          (tx_data),
      .tx_sof           (tx_sof),
      .tx_eof           (tx_eof),
      .tx_nbytes        (tx_nbytes),
      .tx_hold          (tx_hold),
      .tx_launch        (tx_launch),
      .tx_sfd           (),
      .tx_sfd_lane      (),
      .rx_up            (),
      .tx_up            (design_tx_up),
      .rmon_rd_req      (rmon_rd_req),
      .rmon_rd_index    (rmon_rd_index),
      .rmon_rd_ack      (),
      .rmon_rd_data     (),
      .rmon_done        (),
      .overflow         ()
  );

  lq_mac_port_mutant #(
      .KIND(KIND)
  ) mutant (
      .clk              (clk),
      .rst_n            (rst_n),
      .core_ready       (core_ready),
      .phy_rx_clk       (phy_rx_clk),
      .phy_rx_rst_n     (phy_rx_rst_n),
      .phy_rxd          (phy_rxd),
      .phy_rxc          (phy_rxc),
      .phy_tx_clk       (phy_tx_clk),
      .phy_tx_rst_n     (phy_tx_rst_n),
      .phy_txd          (),
      .phy_txc          (),
      .rx_enable        (rx_enable),
      .tx_enable        (tx_enable),
      .maxlen           (maxlen),
      .rx_valid         (),
      .rx_ready         (rx_ready),
      .rx_data          (),
      .rx_sof           (),
      .rx_eof           (),
      .rx_nbytes        (),
      .rx_status        (),
      .rx_stamp         (),
      .rx_sfd           (),
      .rx_sfd_lane      (),
      .rx_stamp_in_valid(rx_stamp_in_valid),
      .rx_stamp_in      (rx_stamp_in),
      .tx_valid         (tx_valid),
      .tx_ready         (),
      .tx_data          (tx_data),
      .tx_sof           (tx_sof),
      .tx_eof           (tx_eof),
      .tx_nbytes        (tx_nbytes),
      .tx_hold          (tx_hold),
      .tx_launch        (tx_launch),
      .tx_sfd           (),
      .tx_sfd_lane      (),
      .rx_up            (),
      .tx_up            (mutant_tx_up),
      .rmon_rd_req      (rmon_rd_req),
      .rmon_rd_index    (rmon_rd_index),
      .rmon_rd_ack      (),
      .rmon_rd_data     (),
      .rmon_done        (),
      .overflow         ()
  );

endmodule

module lq_mac_port_miter (
    input wire          clk,
    input wire          rst_n,
    input wire          core_ready,
    input wire          phy_rx_clk,
    input wire          phy_rx_rst_n,
    input wire [  63:0] phy_rxd,
    input wire [   7:0] phy_rxc,
    input wire          phy_tx_clk,
    input wire          phy_tx_rst_n,
    input wire          rx_enable,
    input wire          tx_enable,
    input wire [  10:0] maxlen,
    input wire          rx_ready,
    input wire          rx_stamp_in_valid,
    input wire [ 109:0] rx_stamp_in,
    input wire          tx_valid,
    input wire [  63:0] tx_data,
    input wire          tx_sof,
    input wire          tx_eof,
    input wire [   3:0] tx_nbytes,
    input wire          tx_hold,
    input wire          tx_launch,
    input wire          rmon_rd_req,
    input wire [   4:0] rmon_rd_index
);

  wire design_tx_up_gmii;
  wire mutant_tx_up_gmii;
  wire design_tx_up_xgmii;
  wire mutant_tx_up_xgmii;

  // One pair of each port kind
  lq_mac_port_pair #(
      .KIND(2'd0)
  ) gmii (
      .clk               (clk),
      .rst_n             (rst_n),
      .core_ready        (core_ready),
      .phy_rx_clk        (phy_rx_clk),
      .phy_rx_rst_n      (phy_rx_rst_n),
      .phy_rxd           (phy_rxd),
      .phy_rxc           (phy_rxc),
      .phy_tx_clk        (phy_tx_clk),
      .phy_tx_rst_n      (phy_tx_rst_n),
      .rx_enable         (rx_enable),
      .tx_enable         (tx_enable),
      .maxlen            (maxlen),
      .rx_ready          (rx_ready),
      .rx_stamp_in_valid (rx_stamp_in_valid),
      .rx_stamp_in       (rx_stamp_in),
      .tx_valid          (tx_valid),
      .tx_data           (tx_data),
      .tx_sof            (tx_sof),
      .tx_eof            (tx_eof),
      .tx_nbytes         (tx_nbytes),
      .tx_hold           (tx_hold),
      .tx_launch         (tx_launch),
      .rmon_rd_req       (rmon_rd_req),
      .rmon_rd_index     (rmon_rd_index),
      .design_tx_up      (design_tx_up_gmii),
      .mutant_tx_up      (mutant_tx_up_gmii)
  );

  lq_mac_port_pair #(
      .KIND(2'd1)
  ) xgmii (
      .clk               (clk),
      .rst_n             (rst_n),
      .core_ready        (core_ready),
      .phy_rx_clk        (phy_rx_clk),
      .phy_rx_rst_n      (phy_rx_rst_n),
      .phy_rxd           (phy_rxd),
      .phy_rxc           (phy_rxc),
      .phy_tx_clk        (phy_tx_clk),
      .phy_tx_rst_n      (phy_tx_rst_n),
      .rx_enable         (rx_enable),
      .tx_enable         (tx_enable),
      .maxlen            (maxlen),
      .rx_ready          (rx_ready),
      .rx_stamp_in_valid (rx_stamp_in_valid),
      .rx_stamp_in       (rx_stamp_in),
      .tx_valid          (tx_valid),
      .tx_data           (tx_data),
      .tx_sof            (tx_sof),
      .tx_eof            (tx_eof),
      .tx_nbytes         (tx_nbytes),
      .tx_hold           (tx_hold),
      .tx_launch         (tx_launch),
      .rmon_rd_req       (rmon_rd_req),
      .rmon_rd_index     (rmon_rd_index),
      .design_tx_up      (design_tx_up_xgmii),
      .mutant_tx_up      (mutant_tx_up_xgmii)
  );

  // Core and tx clocks within the ratio rule
  lq_formal_clocks #(
      .RATIO(3)
  ) clocks (
      .a_clk (clk),
      .b_clk (phy_tx_clk),
      .a_rise(),
      .b_rise()
  );

  // Both domains start in reset
  reg started_q;
  initial started_q = 1'b0;
  always @($global_clock) started_q <= 1'b1;

  always @(*) begin
    if (!started_q) begin
      assume (!rst_n);
      assume (!phy_tx_rst_n);
    end
    assert (design_tx_up_gmii == mutant_tx_up_gmii);
    assert (design_tx_up_xgmii == mutant_tx_up_xgmii);
  end

endmodule
