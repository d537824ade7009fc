// ============================================================================
// tb_gls_reset.sv : control outputs of the netlist after reset
// ============================================================================
`timescale 1ns / 1ps

module tb_gls_reset;

  localparam integer RESET_CYCLES  = 40;
  localparam integer SETTLE_CYCLES = 200;

  // --------------------------------------------------------------------------
  // Clocks and resets
  // --------------------------------------------------------------------------
  reg       clk = 1'b0;
  reg       rst_n = 1'b0;
  reg [7:0] gmii_rx_clk = 8'd0;
  reg [7:0] gmii_tx_clk = 8'd0;
  reg [1:0] xgmii_rx_clk = 2'd0;
  reg [1:0] xgmii_tx_clk = 2'd0;
  reg       port_rst_n = 1'b0;

  always #1.5015 clk = ~clk;
  always #3.2 xgmii_rx_clk[0] = ~xgmii_rx_clk[0];
  always #3.2003 xgmii_rx_clk[1] = ~xgmii_rx_clk[1];
  always #3.1997 xgmii_tx_clk[0] = ~xgmii_tx_clk[0];
  always #3.2006 xgmii_tx_clk[1] = ~xgmii_tx_clk[1];

  genvar g;
  generate
    for (g = 0; g < 8; g = g + 1) begin : g_clk
      initial begin
        #(0.37 * g);
        forever #(4.0 + 0.0001 * g) gmii_rx_clk[g] = ~gmii_rx_clk[g];
      end
      initial begin
        #(0.51 * g + 1.1);
        forever #(4.0 - 0.0001 * g) gmii_tx_clk[g] = ~gmii_tx_clk[g];
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Switch netlist
  // --------------------------------------------------------------------------
  wire [63:0]  gmii_txd;
  wire [7:0]   gmii_tx_en;
  wire [7:0]   gmii_tx_er;
  wire [127:0] xgmii_txd;
  wire [15:0]  xgmii_txc;
  wire         s_axis_tready;
  wire [63:0]  m_axis_tdata;
  wire [7:0]   m_axis_tkeep;
  wire         m_axis_tvalid;
  wire         m_axis_tlast;
  wire [63:0]  m_axis_tuser;
  wire         awready;
  wire         wready;
  wire [1:0]   bresp;
  wire         bvalid;
  wire         arready;
  wire [31:0]  rdata;
  wire [1:0]   rresp;
  wire         rvalid;
  wire         pps_out;
  wire         irq;

  lq_top dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .gmii_rx_clk   (gmii_rx_clk),
      .gmii_rx_rst_n ({8{port_rst_n}}),
      .gmii_rxd      (64'd0),
      .gmii_rx_dv    (8'd0),
      .gmii_rx_er    (8'd0),
      .gmii_tx_clk   (gmii_tx_clk),
      .gmii_tx_rst_n ({8{port_rst_n}}),
      .gmii_txd      (gmii_txd),
      .gmii_tx_en    (gmii_tx_en),
      .gmii_tx_er    (gmii_tx_er),
      .xgmii_rx_clk  (xgmii_rx_clk),
      .xgmii_rx_rst_n({2{port_rst_n}}),
      .xgmii_rxd     ({16{8'h07}}),
      .xgmii_rxc     (16'hFFFF),
      .xgmii_tx_clk  (xgmii_tx_clk),
      .xgmii_tx_rst_n({2{port_rst_n}}),
      .xgmii_txd     (xgmii_txd),
      .xgmii_txc     (xgmii_txc),
      .s_axis_tdata  (64'd0),
      .s_axis_tkeep  (8'd0),
      .s_axis_tvalid (1'b0),
      .s_axis_tready (s_axis_tready),
      .s_axis_tlast  (1'b0),
      .s_axis_tuser  (16'd0),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tkeep  (m_axis_tkeep),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (1'b1),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tuser  (m_axis_tuser),
      .s_axil_awaddr (16'd0),
      .s_axil_awprot (3'd0),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(awready),
      .s_axil_wdata  (32'd0),
      .s_axil_wstrb  (4'h0),
      .s_axil_wvalid (1'b0),
      .s_axil_wready (wready),
      .s_axil_bresp  (bresp),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (1'b1),
      .s_axil_araddr (16'd0),
      .s_axil_arprot (3'd0),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(arready),
      .s_axil_rdata  (rdata),
      .s_axil_rresp  (rresp),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (1'b1),
      .pps_out       (pps_out),
      .evt_in        (4'd0),
      .irq           (irq)
  );

  // --------------------------------------------------------------------------
  // Reset and checks
  // --------------------------------------------------------------------------
  // Every control output is checked on each core edge of the settle window,
  // because a register that no reset reaches can turn known late.
  wire [40:0] control = {gmii_tx_en, gmii_tx_er, xgmii_txc, s_axis_tready, m_axis_tvalid,
                         awready, wready, bvalid, arready, rvalid, pps_out, irq};
  integer errors = 0;

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    port_rst_n = 1'b1;
    rst_n = 1'b1;
    repeat (SETTLE_CYCLES / 4) @(posedge clk);
    repeat (SETTLE_CYCLES) begin
      @(negedge clk);
      if ($isunknown(control)) begin
        if (errors < 10) $display("ERROR %0t: unknown control output %b", $time, control);
        errors = errors + 1;
      end
    end
    if ($isunknown(gmii_txd) || $isunknown(xgmii_txd))
      $display("NOTE transmit data unknown after reset (no frame is sent)");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d cycles with unknown control outputs", errors);
    $finish;
  end

endmodule
