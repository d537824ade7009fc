// ============================================================================
// lq_mac_port.v : one Ethernet port with crossings and counters
// ============================================================================

module lq_mac_port #(
    parameter [1:0] KIND = 2'd0
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         core_ready,
    // PHY pins, GMII in the low byte with dv or en on bit 0 and er on bit 1
    input  wire         phy_rx_clk,
    input  wire         phy_rx_rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // A GMII port reads only the low byte and two control bits
    input  wire [ 63:0] phy_rxd,
    input  wire [  7:0] phy_rxc,
    // verilator lint_on UNUSEDSIGNAL
    input  wire         phy_tx_clk,
    input  wire         phy_tx_rst_n,
    output wire [ 63:0] phy_txd,
    output wire [  7:0] phy_txc,
    // settings
    input  wire         rx_enable,
    input  wire         tx_enable,
    input  wire [ 10:0] maxlen,
    // receive stream
    output wire         rx_valid,
    input  wire         rx_ready,
    output wire [ 63:0] rx_data,
    output wire         rx_sof,
    output wire         rx_eof,
    output wire [  3:0] rx_nbytes,
    output wire [  2:0] rx_status,
    output wire [109:0] rx_stamp,
    output wire         rx_sfd,
    output wire [  2:0] rx_sfd_lane,
    input  wire         rx_stamp_in_valid,
    input  wire [109:0] rx_stamp_in,
    // transmit stream
    input  wire         tx_valid,
    output wire         tx_ready,
    input  wire [ 63:0] tx_data,
    input  wire         tx_sof,
    input  wire         tx_eof,
    input  wire [  3:0] tx_nbytes,
    input  wire         tx_hold,
    input  wire         tx_launch,
    output wire         tx_sfd,
    output wire [  2:0] tx_sfd_lane,
    // status, counters, causes
    output wire         rx_up,
    output wire         tx_up,
    input  wire         rmon_rd_req,
    input  wire [  4:0] rmon_rd_index,
    output wire         rmon_rd_ack,
    output wire [ 31:0] rmon_rd_data,
    output wire         rmon_done,
    output wire         overflow
);

  `include "lq_defs.vh"

  localparam integer RX_FIFO_W = 79;
  localparam integer TX_FIFO_W = 71;
  localparam integer RX_FIFO_DEPTH = 16;
  localparam integer TX_FIFO_DEPTH = 16;

  // ==========================================================================
  // Domain resets
  // ==========================================================================
  wire rx_rst_n;
  wire tx_rst_n;

  lq_rst_sync u_rx_rst_sync (
      .clk      (phy_rx_clk),
      .rst_in_n (phy_rx_rst_n),
      .rst_out_n(rx_rst_n)
  );

  lq_rst_sync u_tx_rst_sync (
      .clk      (phy_tx_clk),
      .rst_in_n (phy_tx_rst_n),
      .rst_out_n(tx_rst_n)
  );

  // Domain up flags, sampled by the core instead of the resets themselves
  reg rx_alive_q;
  reg tx_alive_q;

  always @(posedge phy_rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      rx_alive_q <= 1'b0;
    end else begin
      rx_alive_q <= 1'b1;
    end
  end

  always @(posedge phy_tx_clk or negedge tx_rst_n) begin
    if (!tx_rst_n) begin
      tx_alive_q <= 1'b0;
    end else begin
      tx_alive_q <= 1'b1;
    end
  end

  wire rx_domain_up;
  wire tx_domain_up;

  lq_sync_bit #(
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_rx_up_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (rx_alive_q),
      .q    (rx_domain_up)
  );

  lq_sync_bit #(
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_tx_up_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (tx_alive_q),
      .q    (tx_domain_up)
  );

  // ==========================================================================
  // Receive
  // ==========================================================================
  // MAXLEN crosses bit by bit and is only changed while rx is disabled, when
  // the core side throws every frame away.
  wire [10:0] maxlen_rx;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < 11; bit_index = bit_index + 1) begin : g_maxlen_sync
      lq_sync_bit #(
          .STAGES     (2),
          .RESET_VALUE(LQ_MAXLEN_DEF[bit_index])
      ) u_sync (
          .clk  (phy_rx_clk),
          .rst_n(rx_rst_n),
          .d    (maxlen[bit_index]),
          .q    (maxlen_rx[bit_index])
      );
    end
  endgenerate

  wire                 rx_link_ready;
  wire                 rx_sfd_ready;
  reg                  rx_fifo_open_q;
  wire                 rx_fifo_keep;
  wire                 rx_sfd_pulse;
  wire                 rx_preamble_pulse;
  wire                 rx_fifo_wr_en;
  wire [RX_FIFO_W-1:0] rx_fifo_wr_data;
  wire                 rx_fifo_wr_full;
  wire                 rx_fifo_rd_valid;
  wire                 rx_fifo_rd_ready;
  wire [RX_FIFO_W-1:0] rx_fifo_rd_data;
  wire                 rx_preamble_core;

  wire [          2:0] rx_lane;

  generate
    if (KIND == LQ_KIND_1G) begin : g_gmii_rx
      lq_mac_gmii_rx #(
          .FIFO_W(RX_FIFO_W)
      ) u_rx (
          .clk           (phy_rx_clk),
          .rst_n         (rx_rst_n),
          .gmii_rxd      (phy_rxd[7:0]),
          .gmii_rx_dv    (phy_rxc[0]),
          .gmii_rx_er    (phy_rxc[1]),
          .maxlen        (maxlen_rx),
          .link_ready    (rx_link_ready),
          .sfd_pulse     (rx_sfd_pulse),
          .preamble_error(rx_preamble_pulse),
          .fifo_wr_en    (rx_fifo_wr_en),
          .fifo_wr_data  (rx_fifo_wr_data),
          .fifo_wr_full  (rx_fifo_wr_full)
      );
      assign rx_lane = 3'd0;
    end else begin : g_xgmii_rx
      lq_mac_xgmii_rx #(
          .FIFO_W(RX_FIFO_W)
      ) u_rx (
          .clk           (phy_rx_clk),
          .rst_n         (rx_rst_n),
          .xgmii_rxd     (phy_rxd),
          .xgmii_rxc     (phy_rxc),
          .maxlen        (maxlen_rx),
          .link_ready    (rx_link_ready),
          .sfd_pulse     (rx_sfd_pulse),
          .sfd_lane      (rx_lane),
          .preamble_error(rx_preamble_pulse),
          .fifo_wr_en    (rx_fifo_wr_en),
          .fifo_wr_data  (rx_fifo_wr_data),
          .fifo_wr_full  (rx_fifo_wr_full)
      );
    end
  endgenerate

  lq_async_fifo #(
      .DEPTH(RX_FIFO_DEPTH),
      .WIDTH(RX_FIFO_W),
      .KEEP (1)
  ) u_rx_fifo (
      .wr_clk  (phy_rx_clk),
      .wr_rst_n(rx_rst_n),
      .wr_en   (rx_fifo_wr_en),
      .wr_data (rx_fifo_wr_data),
      .wr_full (rx_fifo_wr_full),
      .rd_clk  (clk),
      .rd_rst_n(rst_n),
      .rd_valid(rx_fifo_rd_valid),
      .rd_ready(rx_fifo_rd_ready),
      .rd_keep (rx_fifo_keep),
      .rd_data (rx_fifo_rd_data)
  );

  // Receive link ready
  // After a receive reset the FIFO's write side stays held until the core
  // has taken the words written before it, which can outlast the hold of the
  // SFD crossing. Frames start only once both crossings are open.
  always @(posedge phy_rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      rx_fifo_open_q <= 1'b0;
    end else if (!rx_sfd_ready) begin
      rx_fifo_open_q <= 1'b0;
    end else if (!rx_fifo_wr_full) begin
      rx_fifo_open_q <= 1'b1;
    end
  end

  assign rx_link_ready = rx_sfd_ready && rx_fifo_open_q;

  lq_sync_toggle u_rx_sfd_sync (
      .src_clk  (phy_rx_clk),
      .src_rst_n(rx_rst_n),
      .src_pulse(rx_sfd_pulse),
      .src_ready(rx_sfd_ready),
      .dst_clk  (clk),
      .dst_rst_n(rst_n),
      .dst_pulse(rx_sfd)
  );

  // Frame start count
  // A second toggle of every frame start reaches the core across a receive
  // reset, so that a frame whose SFD crossing is cleared before the core sees
  // it is still counted and ended with ABORT. Its rx flop is cleared only
  // while both domains are in reset, and the core ignores it for a few cycles
  // after its own reset because the two sides may then differ.
  localparam integer ARM_W = 3;

  wire             rx_core_rst_n;
  wire             rx_start_rst_n;
  reg              rx_start_toggle_q;
  wire             rx_start_sync;
  reg              rx_start_last_q;
  reg  [ARM_W-1:0] rx_start_arm_q;
  wire             rx_start_pulse;

  lq_rst_sync u_rx_core_rst_sync (
      .clk      (phy_rx_clk),
      .rst_in_n (rst_n),
      .rst_out_n(rx_core_rst_n)
  );

  assign rx_start_rst_n = rx_rst_n | rx_core_rst_n;

  always @(posedge phy_rx_clk or negedge rx_start_rst_n) begin
    if (!rx_start_rst_n) begin
      rx_start_toggle_q <= 1'b0;
    end else if (rx_sfd_pulse) begin
      rx_start_toggle_q <= ~rx_start_toggle_q;
    end
  end

  lq_sync_bit #(
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_rx_start_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (rx_start_toggle_q),
      .q    (rx_start_sync)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_start_last_q <= 1'b0;
      rx_start_arm_q  <= {ARM_W{1'b0}};
    end else begin
      rx_start_last_q <= rx_start_sync;
      if (rx_start_arm_q != {ARM_W{1'b1}}) begin
        rx_start_arm_q <= rx_start_arm_q + 1'b1;
      end
    end
  end

  assign rx_start_pulse = (rx_start_arm_q == {ARM_W{1'b1}}) && (rx_start_sync ^ rx_start_last_q);

  // verilator lint_off PINCONNECTEMPTY
  // The SFD crossing's ready already tells the rx side that the core is up
  lq_sync_toggle u_rx_preamble_sync (
      .src_clk  (phy_rx_clk),
      .src_rst_n(rx_rst_n),
      .src_pulse(rx_preamble_pulse),
      .src_ready(),
      .dst_clk  (clk),
      .dst_rst_n(rst_n),
      .dst_pulse(rx_preamble_core)
  );
  // verilator lint_on PINCONNECTEMPTY

  wire                 rx_event_valid;
  wire                 rx_event_ready;
  wire [LQ_RXST_W-1:0] rx_event_status;
  wire [         11:0] rx_event_len;
  wire                 rx_event_broadcast;
  wire                 rx_event_multicast;
  wire [          3:0] rx_event_lost;
  wire                 rx_event_nostamp;

  lq_mac_rx_core #(
      .FIFO_W(RX_FIFO_W)
  ) u_rx_core (
      .clk            (clk),
      .rst_n          (rst_n),
      .core_ready     (core_ready),
      .rx_enable      (rx_enable),
      .rx_up          (rx_domain_up),
      .start_pulse    (rx_start_pulse),
      .fifo_rd_valid  (rx_fifo_rd_valid),
      .fifo_rd_data   (rx_fifo_rd_data),
      .fifo_rd_ready  (rx_fifo_rd_ready),
      .fifo_keep      (rx_fifo_keep),
      .stamp_in_valid (rx_stamp_in_valid),
      .stamp_in       (rx_stamp_in),
      .rx_valid       (rx_valid),
      .rx_ready       (rx_ready),
      .rx_data        (rx_data),
      .rx_sof         (rx_sof),
      .rx_eof         (rx_eof),
      .rx_nbytes      (rx_nbytes),
      .rx_status      (rx_status),
      .rx_stamp       (rx_stamp),
      .event_valid    (rx_event_valid),
      .event_ready    (rx_event_ready),
      .event_status   (rx_event_status),
      .event_len      (rx_event_len),
      .event_broadcast(rx_event_broadcast),
      .event_multicast(rx_event_multicast),
      .event_lost     (rx_event_lost),
      .event_nostamp  (rx_event_nostamp),
      .overflow       (overflow)
  );

  assign rx_up       = rx_domain_up;
  assign rx_sfd_lane = rx_lane;

  // ==========================================================================
  // Transmit
  // ==========================================================================
  wire                 tx_link_ready;
  wire                 tx_launch_ready;
  wire                 tx_launch_pulse;
  wire                 tx_sfd_pulse;
  wire                 tx_done_pulse;
  wire                 tx_done;
  wire                 tx_fifo_wr_en;
  wire [TX_FIFO_W-1:0] tx_fifo_wr_data;
  wire                 tx_fifo_wr_full;
  wire                 tx_fifo_rd_valid;
  wire                 tx_fifo_rd_ready;
  wire [TX_FIFO_W-1:0] tx_fifo_rd_data;

  assign tx_up = tx_domain_up && tx_launch_ready;

  lq_sync_toggle u_tx_launch_sync (
      .src_clk  (clk),
      .src_rst_n(rst_n),
      .src_pulse(tx_launch),
      .src_ready(tx_launch_ready),
      .dst_clk  (phy_tx_clk),
      .dst_rst_n(tx_rst_n),
      .dst_pulse(tx_launch_pulse)
  );

  lq_sync_toggle u_tx_sfd_sync (
      .src_clk  (phy_tx_clk),
      .src_rst_n(tx_rst_n),
      .src_pulse(tx_sfd_pulse),
      .src_ready(tx_link_ready),
      .dst_clk  (clk),
      .dst_rst_n(rst_n),
      .dst_pulse(tx_sfd)
  );

  // verilator lint_off PINCONNECTEMPTY
  // The SFD crossing's ready already tells the tx side that the core is up
  lq_sync_toggle u_tx_done_sync (
      .src_clk  (phy_tx_clk),
      .src_rst_n(tx_rst_n),
      .src_pulse(tx_done_pulse),
      .src_ready(),
      .dst_clk  (clk),
      .dst_rst_n(rst_n),
      .dst_pulse(tx_done)
  );
  // verilator lint_on PINCONNECTEMPTY

  wire        tx_event_valid;
  wire        tx_event_ready;
  wire [11:0] tx_event_len;
  wire        tx_event_broadcast;
  wire        tx_event_multicast;
  wire        tx_event_abort;

  lq_mac_tx_core #(
      .FIFO_W(TX_FIFO_W)
  ) u_tx_core (
      .clk            (clk),
      .rst_n          (rst_n),
      .core_ready     (core_ready),
      .tx_enable      (tx_enable),
      .tx_up          (tx_up),
      .tx_valid       (tx_valid),
      .tx_ready       (tx_ready),
      .tx_data        (tx_data),
      .tx_sof         (tx_sof),
      .tx_eof         (tx_eof),
      .tx_nbytes      (tx_nbytes),
      .tx_hold        (tx_hold),
      .fifo_wr_en     (tx_fifo_wr_en),
      .fifo_wr_data   (tx_fifo_wr_data),
      .fifo_wr_full   (tx_fifo_wr_full),
      .frame_done     (tx_done),
      .event_valid    (tx_event_valid),
      .event_ready    (tx_event_ready),
      .event_len      (tx_event_len),
      .event_broadcast(tx_event_broadcast),
      .event_multicast(tx_event_multicast),
      .event_abort    (tx_event_abort)
  );

  lq_async_fifo #(
      .DEPTH(TX_FIFO_DEPTH),
      .WIDTH(TX_FIFO_W)
  ) u_tx_fifo (
      .wr_clk  (clk),
      .wr_rst_n(rst_n),
      .wr_en   (tx_fifo_wr_en),
      .wr_data (tx_fifo_wr_data),
      .wr_full (tx_fifo_wr_full),
      .rd_clk  (phy_tx_clk),
      .rd_rst_n(tx_rst_n),
      .rd_valid(tx_fifo_rd_valid),
      .rd_ready(tx_fifo_rd_ready),
      .rd_keep (1'b0),
      .rd_data (tx_fifo_rd_data)
  );

  // The SFD lane of a transmitted frame is carried with the SFD toggle as a
  // quasi-static value, because it is written three tx clocks before the
  // toggle flips and only read when the toggle arrives.
  wire [2:0] tx_lane;

  // verilator lint_off PINCONNECTEMPTY
  // Underrun is observed by the bound checker only
  generate
    if (KIND == LQ_KIND_1G) begin : g_gmii_tx
      lq_mac_gmii_tx #(
          .FIFO_W(TX_FIFO_W)
      ) u_tx (
          .clk          (phy_tx_clk),
          .rst_n        (tx_rst_n),
          .link_ready   (tx_link_ready),
          .fifo_rd_valid(tx_fifo_rd_valid),
          .fifo_rd_data (tx_fifo_rd_data),
          .fifo_rd_ready(tx_fifo_rd_ready),
          .launch       (tx_launch_pulse),
          .gmii_txd     (phy_txd[7:0]),
          .gmii_tx_en   (phy_txc[0]),
          .gmii_tx_er   (phy_txc[1]),
          .sfd_pulse    (tx_sfd_pulse),
          .done_pulse   (tx_done_pulse),
          .underrun     ()
      );
      assign phy_txd[63:8] = 56'd0;
      assign phy_txc[7:2]  = 6'd0;
      assign tx_lane       = 3'd0;
    end else begin : g_xgmii_tx
      lq_mac_xgmii_tx #(
          .FIFO_W(TX_FIFO_W)
      ) u_tx (
          .clk          (phy_tx_clk),
          .rst_n        (tx_rst_n),
          .link_ready   (tx_link_ready),
          .fifo_rd_valid(tx_fifo_rd_valid),
          .fifo_rd_data (tx_fifo_rd_data),
          .fifo_rd_ready(tx_fifo_rd_ready),
          .launch       (tx_launch_pulse),
          .xgmii_txd    (phy_txd),
          .xgmii_txc    (phy_txc),
          .sfd_pulse    (tx_sfd_pulse),
          .sfd_lane     (tx_lane),
          .done_pulse   (tx_done_pulse),
          .underrun     ()
      );
    end
  endgenerate
  // verilator lint_on PINCONNECTEMPTY

  assign tx_sfd_lane = tx_lane;

  // ==========================================================================
  // Counters
  // ==========================================================================
  lq_mac_rmon u_rmon (
      .clk               (clk),
      .rst_n             (rst_n),
      .rx_event_valid    (rx_event_valid),
      .rx_event_ready    (rx_event_ready),
      .rx_event_status   (rx_event_status),
      .rx_event_len      (rx_event_len),
      .rx_event_broadcast(rx_event_broadcast),
      .rx_event_multicast(rx_event_multicast),
      .rx_event_lost     (rx_event_lost),
      .rx_event_nostamp  (rx_event_nostamp),
      .rx_preamble_error (rx_preamble_core),
      .tx_event_valid    (tx_event_valid),
      .tx_event_ready    (tx_event_ready),
      .tx_event_len      (tx_event_len),
      .tx_event_broadcast(tx_event_broadcast),
      .tx_event_multicast(tx_event_multicast),
      .tx_event_abort    (tx_event_abort),
      .rd_req            (rmon_rd_req),
      .rd_index          (rmon_rd_index),
      .rd_ack            (rmon_rd_ack),
      .rd_data           (rmon_rd_data),
      .init_done         (rmon_done)
  );

endmodule
