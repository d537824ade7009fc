// ============================================================================
// tb_lq_top.sv : top-level testbench of the switch
// ============================================================================
`timescale 1ns / 1fs

module tb_lq_top;
  import lq_tb_pkg::*;
  import lq_top_pkg::*;

`ifdef LQ_TB_REDUCED
  localparam int HAS_PSFP = 0;
  localparam int HAS_CBS = 0;
`else
  localparam int HAS_PSFP = 1;
  localparam int HAS_CBS = 1;
`endif

  localparam int GMII_PORTS = 8;
  localparam int XGMII_PORTS = 2;
  localparam real CORE_PERIOD_NS = 1000.0 / 333.0;

  // ==========================================================================
  // Clocks
  // ==========================================================================
  logic                      clk;
  logic [    GMII_PORTS-1:0] gmii_rx_clk;
  logic [    GMII_PORTS-1:0] gmii_tx_clk;
  logic [   XGMII_PORTS-1:0] xgmii_rx_clk;
  logic [   XGMII_PORTS-1:0] xgmii_tx_clk;

  lq_clock_gen #(
      .PERIOD_NS(CORE_PERIOD_NS),
      .SEED     (7001)
  ) u_core_clock (
      .clk(clk)
  );

  // +lq_core_ppm=N holds the core clock at N ppm
  initial begin
    real ppm;
    if ($value$plusargs("lq_core_ppm=%f", ppm)) begin
      #1ns;
      u_core_clock.set_offset(ppm);
    end
  end

  // +lq_tx_ppm=N holds every transmit clock at N ppm
  for (genvar g = 0; g < GMII_PORTS; g++) begin : g_gmii_clock
    lq_clock_gen #(
        .PERIOD_NS(8.0),
        .SEED     (7100 + g)
    ) u_rx_clock (
        .clk(gmii_rx_clk[g])
    );
    lq_clock_gen #(
        .PERIOD_NS(8.0),
        .SEED     (7200 + g)
    ) u_tx_clock (
        .clk(gmii_tx_clk[g])
    );
    initial begin
      real ppm;
      if ($value$plusargs("lq_tx_ppm=%f", ppm)) begin
        #1ns;
        u_tx_clock.set_offset(ppm);
      end
    end
  end

  for (genvar g = 0; g < XGMII_PORTS; g++) begin : g_xgmii_clock
    lq_clock_gen #(
        .PERIOD_NS(6.4),
        .SEED     (7300 + g)
    ) u_rx_clock (
        .clk(xgmii_rx_clk[g])
    );
    lq_clock_gen #(
        .PERIOD_NS(6.4),
        .SEED     (7400 + g)
    ) u_tx_clock (
        .clk(xgmii_tx_clk[g])
    );
    initial begin
      real ppm;
      if ($value$plusargs("lq_tx_ppm=%f", ppm)) begin
        #1ns;
        u_tx_clock.set_offset(ppm);
      end
    end
  end

  // ==========================================================================
  // Resets
  // ==========================================================================
  lq_top_ctl_if ctl (
      .clk         (clk),
      .gmii_rx_clk (gmii_rx_clk),
      .gmii_tx_clk (gmii_tx_clk),
      .xgmii_rx_clk(xgmii_rx_clk),
      .xgmii_tx_clk(xgmii_tx_clk)
  );

  // Offset plan of the port clocks for the timestamp tests: clock i (receive
  // of port i, transmit of port i at 10 + i) is held at +100 ppm, at -100 ppm
  // or swept between the two, by (i + plan) mod 3.
  for (genvar g = 0; g < GMII_PORTS + XGMII_PORTS; g++) begin : g_clock_plan
    localparam real PLAN_SWEEP_PPM = 10.0;
    always @(ctl.clock_plan) begin
      if (ctl.clock_plan >= 0) begin
        if (g < GMII_PORTS) begin
          case ((g + ctl.clock_plan) % 3)
            0: g_gmii_clock[g%GMII_PORTS].u_rx_clock.set_offset(100.0, 0);
            1: g_gmii_clock[g%GMII_PORTS].u_rx_clock.set_offset(-100.0, 0);
            default: begin
              g_gmii_clock[g%GMII_PORTS].u_rx_clock.step_ppm = PLAN_SWEEP_PPM;
              g_gmii_clock[g%GMII_PORTS].u_rx_clock.set_offset(g_gmii_clock[g%GMII_PORTS].u_rx_clock.offset_ppm, 2);
            end
          endcase
          case ((10 + g + ctl.clock_plan) % 3)
            0: g_gmii_clock[g%GMII_PORTS].u_tx_clock.set_offset(100.0, 0);
            1: g_gmii_clock[g%GMII_PORTS].u_tx_clock.set_offset(-100.0, 0);
            default: begin
              g_gmii_clock[g%GMII_PORTS].u_tx_clock.step_ppm = PLAN_SWEEP_PPM;
              g_gmii_clock[g%GMII_PORTS].u_tx_clock.set_offset(g_gmii_clock[g%GMII_PORTS].u_tx_clock.offset_ppm, 2);
            end
          endcase
        end else begin
          case ((g + ctl.clock_plan) % 3)
            0: g_xgmii_clock[g%XGMII_PORTS].u_rx_clock.set_offset(100.0, 0);
            1: g_xgmii_clock[g%XGMII_PORTS].u_rx_clock.set_offset(-100.0, 0);
            default: begin
              g_xgmii_clock[g%XGMII_PORTS].u_rx_clock.step_ppm = PLAN_SWEEP_PPM;
              g_xgmii_clock[g%XGMII_PORTS].u_rx_clock.set_offset(g_xgmii_clock[g%XGMII_PORTS].u_rx_clock.offset_ppm, 2);
            end
          endcase
          case ((10 + g + ctl.clock_plan) % 3)
            0: g_xgmii_clock[g%XGMII_PORTS].u_tx_clock.set_offset(100.0, 0);
            1: g_xgmii_clock[g%XGMII_PORTS].u_tx_clock.set_offset(-100.0, 0);
            default: begin
              g_xgmii_clock[g%XGMII_PORTS].u_tx_clock.step_ppm = PLAN_SWEEP_PPM;
              g_xgmii_clock[g%XGMII_PORTS].u_tx_clock.set_offset(g_xgmii_clock[g%XGMII_PORTS].u_tx_clock.offset_ppm, 2);
            end
          endcase
        end
      end
    end
  end

  // Offsets fixed by a test during its run
  always @(ctl.offsets_asked) u_core_clock.set_offset(ctl.core_ppm);

  for (genvar g = 0; g < GMII_PORTS; g++) begin : g_gmii_offset
    always @(ctl.offsets_asked) g_gmii_clock[g].u_tx_clock.set_offset(ctl.tx_ppm);
  end

  for (genvar g = 0; g < XGMII_PORTS; g++) begin : g_xgmii_offset
    always @(ctl.offsets_asked) g_xgmii_clock[g].u_tx_clock.set_offset(ctl.tx_ppm);
  end

  wire                   rst_n = ctl.rst_n;
  wire [ GMII_PORTS-1:0] gmii_rx_rst_n = ctl.gmii_rx_rst_n;
  wire [ GMII_PORTS-1:0] gmii_tx_rst_n = ctl.gmii_tx_rst_n;
  wire [XGMII_PORTS-1:0] xgmii_rx_rst_n = ctl.xgmii_rx_rst_n;
  wire [XGMII_PORTS-1:0] xgmii_tx_rst_n = ctl.xgmii_tx_rst_n;

  // ==========================================================================
  // Pins
  // ==========================================================================
  logic [           63:0] gmii_rxd;
  logic [ GMII_PORTS-1:0] gmii_rx_dv;
  logic [ GMII_PORTS-1:0] gmii_rx_er;
  wire  [           63:0] gmii_txd;
  wire  [ GMII_PORTS-1:0] gmii_tx_en;
  wire  [ GMII_PORTS-1:0] gmii_tx_er;
  logic [          127:0] xgmii_rxd;
  logic [           15:0] xgmii_rxc;
  wire  [          127:0] xgmii_txd;
  wire  [           15:0] xgmii_txc;
  wire                    pps_out;
  wire                    irq;
  wire  [            3:0] evt_in = ctl.evt_in;

  assign ctl.irq     = irq;
  assign ctl.pps_out = pps_out;

  lq_axil_if axil (
      .clk  (clk),
      .rst_n(rst_n)
  );
  lq_axis_if s_axis (
      .clk  (clk),
      .rst_n(rst_n)
  );
  lq_axis_if m_axis (
      .clk  (clk),
      .rst_n(rst_n)
  );

  for (genvar g = 0; g < GMII_PORTS; g++) begin : g_gmii
    lq_gmii_if rx_if (
        .clk  (gmii_rx_clk[g]),
        .rst_n(gmii_rx_rst_n[g])
    );
    lq_gmii_if tx_if (
        .clk  (gmii_tx_clk[g]),
        .rst_n(gmii_tx_rst_n[g])
    );
    assign gmii_rxd[8*g+:8] = rx_if.data;
    assign gmii_rx_dv[g]    = rx_if.valid;
    assign gmii_rx_er[g]    = rx_if.error;
    assign tx_if.data       = gmii_txd[8*g+:8];
    assign tx_if.valid      = gmii_tx_en[g];
    assign tx_if.error      = gmii_tx_er[g];
  end

  for (genvar g = 0; g < XGMII_PORTS; g++) begin : g_xgmii
    lq_xgmii_if rx_if (
        .clk  (xgmii_rx_clk[g]),
        .rst_n(xgmii_rx_rst_n[g])
    );
    lq_xgmii_if tx_if (
        .clk  (xgmii_tx_clk[g]),
        .rst_n(xgmii_tx_rst_n[g])
    );
    assign xgmii_rxd[64*g+:64] = rx_if.data;
    assign xgmii_rxc[8*g+:8]   = rx_if.ctrl;
    assign tx_if.data          = xgmii_txd[64*g+:64];
    assign tx_if.ctrl          = xgmii_txc[8*g+:8];
  end

  // ==========================================================================
  // Switch
  // ==========================================================================
  lq_top #(
      .LQ_HAS_PSFP(HAS_PSFP),
      .LQ_HAS_CBS (HAS_CBS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .gmii_rx_clk   (gmii_rx_clk),
      .gmii_rx_rst_n (gmii_rx_rst_n),
      .gmii_rxd      (gmii_rxd),
      .gmii_rx_dv    (gmii_rx_dv),
      .gmii_rx_er    (gmii_rx_er),
      .gmii_tx_clk   (gmii_tx_clk),
      .gmii_tx_rst_n (gmii_tx_rst_n),
      .gmii_txd      (gmii_txd),
      .gmii_tx_en    (gmii_tx_en),
      .gmii_tx_er    (gmii_tx_er),
      .xgmii_rx_clk  (xgmii_rx_clk),
      .xgmii_rx_rst_n(xgmii_rx_rst_n),
      .xgmii_rxd     (xgmii_rxd),
      .xgmii_rxc     (xgmii_rxc),
      .xgmii_tx_clk  (xgmii_tx_clk),
      .xgmii_tx_rst_n(xgmii_tx_rst_n),
      .xgmii_txd     (xgmii_txd),
      .xgmii_txc     (xgmii_txc),
      .s_axis_tdata  (s_axis.tdata),
      .s_axis_tkeep  (s_axis.tkeep),
      .s_axis_tvalid (s_axis.tvalid),
      .s_axis_tready (s_axis.tready),
      .s_axis_tlast  (s_axis.tlast),
      .s_axis_tuser  (s_axis.tuser[15:0]),
      .m_axis_tdata  (m_axis.tdata),
      .m_axis_tkeep  (m_axis.tkeep),
      .m_axis_tvalid (m_axis.tvalid),
      .m_axis_tready (m_axis.tready),
      .m_axis_tlast  (m_axis.tlast),
      .m_axis_tuser  (m_axis.tuser),
      .s_axil_awaddr (axil.awaddr),
      .s_axil_awprot (axil.awprot),
      .s_axil_awvalid(axil.awvalid),
      .s_axil_awready(axil.awready),
      .s_axil_wdata  (axil.wdata),
      .s_axil_wstrb  (axil.wstrb),
      .s_axil_wvalid (axil.wvalid),
      .s_axil_wready (axil.wready),
      .s_axil_bresp  (axil.bresp),
      .s_axil_bvalid (axil.bvalid),
      .s_axil_bready (axil.bready),
      .s_axil_araddr (axil.araddr),
      .s_axil_arprot (axil.arprot),
      .s_axil_arvalid(axil.arvalid),
      .s_axil_arready(axil.arready),
      .s_axil_rdata  (axil.rdata),
      .s_axil_rresp  (axil.rresp),
      .s_axil_rvalid (axil.rvalid),
      .s_axil_rready (axil.rready),
      .pps_out       (pps_out),
      .evt_in        (evt_in),
      .irq           (irq)
  );

  lq_watchdog #(
      .CYCLES(4000000)
  ) u_watchdog (
      .clk(clk)
  );

  // ==========================================================================
  // Checks at the pins
  // ==========================================================================
  longint cycles_since_release;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycles_since_release <= 0;
    else cycles_since_release <= cycles_since_release + 1;
  end

  // No transfer on the register slave in the first two cycles after the
  // core reset (spec 3), and none on the host input while the core is in
  // reset.
  always @(posedge clk) begin
    if (rst_n === 1'b1 && cycles_since_release < 2
        && ((axil.awvalid && axil.awready) || (axil.wvalid && axil.wready) || (axil.arvalid && axil.arready)))
      lq_tb_log::error("tb", $sformatf("register transfer accepted %0d cycles after the core reset",
                                       cycles_since_release));
    if (rst_n !== 1'b1 && s_axis.tready === 1'b1) lq_tb_log::error("tb", "s_axis_tready high during the core reset");
  end

  // ==========================================================================
  // Models and test
  // ==========================================================================
  lq_gmii_rx_phy  gmii_rx  [GMII_PORTS];
  lq_gmii_tx_phy  gmii_tx  [GMII_PORTS];
  lq_xgmii_rx_phy xgmii_rx [XGMII_PORTS];
  lq_xgmii_tx_phy xgmii_tx [XGMII_PORTS];

  for (genvar g = 0; g < GMII_PORTS; g++) begin : g_gmii_model
    initial begin
      gmii_rx[g] = new($sformatf("gmii_rx%0d", g), g_gmii[g].rx_if, g);
      gmii_tx[g] = new($sformatf("gmii_tx%0d", g), g_gmii[g].tx_if, g);
    end
  end

  for (genvar g = 0; g < XGMII_PORTS; g++) begin : g_xgmii_model
    initial begin
      xgmii_rx[g] = new($sformatf("xgmii_rx%0d", GMII_PORTS + g), g_xgmii[g].rx_if, GMII_PORTS + g);
      xgmii_tx[g] = new($sformatf("xgmii_tx%0d", GMII_PORTS + g), g_xgmii[g].tx_if, GMII_PORTS + g);
    end
  end

  initial begin
    lq_top_latency test;
    lq_axil_master bus;
    lq_axis_source host_source;
    lq_axis_sink   host_sink;
    string         name;
    int            seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    process::self().srandom(seed);
    if (!$value$plusargs("test=%s", name)) name = "unicast_flood";

    // the PHY models are built at time zero
    #1ps;
    bus         = new("axil", axil);
    host_source = new("s_axis", s_axis);
    host_sink   = new("m_axis", m_axis);
    bus.reset();
    host_source.reset();
    test = new(ctl, bus, host_source, host_sink, HAS_PSFP, HAS_CBS);
    foreach (gmii_rx[port]) begin
      test.gmii_rx[port] = gmii_rx[port];
      test.gmii_tx[port] = gmii_tx[port];
    end
    foreach (xgmii_rx[port]) begin
      test.xgmii_rx[port] = xgmii_rx[port];
      test.xgmii_tx[port] = xgmii_tx[port];
    end
    test.attach();
    test.start_models();

    lq_tb_log::note("tb", $sformatf("test %s, seed %0d, build psfp %0d cbs %0d", name, seed, HAS_PSFP, HAS_CBS));
    test.run_test(name);
    test.final_idle_check();
    lq_tb_log::finish();
  end
endmodule
