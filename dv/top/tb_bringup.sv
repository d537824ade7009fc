// ============================================================================
// tb_bringup.sv : first frames through the whole switch, 1G to 1G
// ============================================================================
// Directed bring-up test: program VLAN 1, send frames between GMII ports and
// check that each comes out unchanged where forwarding says it must. The
// expected ports follow the forwarding rules of the interface specification
// (flood while unknown, unicast once learned).
`timescale 1ns / 1ps

module tb_bringup;

`include "lq_regs.vh"

  // --------------------------------------------------------------------------
  // clocks and resets
  // --------------------------------------------------------------------------
  reg        clk = 1'b0;
  reg        rst_n;
  reg  [7:0] gmii_rx_clk = 8'd0;
  reg  [7:0] gmii_tx_clk = 8'd0;
  reg  [7:0] port_rst_n;

  always #1.5015 clk = ~clk;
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
  // switch
  // --------------------------------------------------------------------------
  reg  [63:0]  gmii_rxd = 64'd0;
  reg  [7:0]   gmii_rx_dv = 8'd0;
  reg  [7:0]   gmii_rx_er = 8'd0;
  wire [63:0]  gmii_txd;
  wire [7:0]   gmii_tx_en;
  wire [7:0]   gmii_tx_er;
  wire [127:0] xgmii_txd;
  wire [15:0]  xgmii_txc;
  reg  [15:0]  awaddr = 16'd0;
  reg          awvalid = 1'b0;
  wire         awready;
  reg  [31:0]  wdata = 32'd0;
  reg          wvalid = 1'b0;
  wire         wready;
  wire [1:0]   bresp;
  wire         bvalid;
  reg  [15:0]  araddr = 16'd0;
  reg          arvalid = 1'b0;
  wire         arready;
  wire [31:0]  rdata;
  wire [1:0]   rresp;
  wire         rvalid;
  wire [63:0]  m_axis_tdata;
  wire [7:0]   m_axis_tkeep;
  wire         m_axis_tvalid;
  wire         m_axis_tlast;
  wire [63:0]  m_axis_tuser;
  wire         s_axis_tready;
  wire         pps_out;
  wire         irq;

  lq_top dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .gmii_rx_clk   (gmii_rx_clk),
      .gmii_rx_rst_n (port_rst_n),
      .gmii_rxd      (gmii_rxd),
      .gmii_rx_dv    (gmii_rx_dv),
      .gmii_rx_er    (gmii_rx_er),
      .gmii_tx_clk   (gmii_tx_clk),
      .gmii_tx_rst_n (port_rst_n),
      .gmii_txd      (gmii_txd),
      .gmii_tx_en    (gmii_tx_en),
      .gmii_tx_er    (gmii_tx_er),
      .xgmii_rx_clk  ({2{clk}}),
      .xgmii_rx_rst_n(2'b00),
      .xgmii_rxd     ({16{8'h07}}),
      .xgmii_rxc     (16'hFFFF),
      .xgmii_tx_clk  ({2{clk}}),
      .xgmii_tx_rst_n(2'b00),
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
      .s_axil_awaddr (awaddr),
      .s_axil_awprot (3'd0),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_wdata  (wdata),
      .s_axil_wstrb  (4'hF),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_bresp  (bresp),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (1'b1),
      .s_axil_araddr (araddr),
      .s_axil_arprot (3'd0),
      .s_axil_arvalid(arvalid),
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
  // register access
  // --------------------------------------------------------------------------
  int errors = 0;

  task automatic reg_write(input [15:0] addr, input [31:0] data);
    @(posedge clk);
    awaddr  <= addr;
    awvalid <= 1'b1;
    wdata   <= data;
    wvalid  <= 1'b1;
    fork
      begin
        do @(posedge clk); while (!awready);
        awvalid <= 1'b0;
      end
      begin
        do @(posedge clk); while (!wready);
        wvalid <= 1'b0;
      end
    join
    while (!bvalid) @(posedge clk);
    if (bresp != 2'b00) begin
      $display("ERROR write %h answered %0d", addr, bresp);
      errors++;
    end
  endtask

  task automatic reg_read(input [15:0] addr, output [31:0] data);
    @(posedge clk);
    araddr  <= addr;
    arvalid <= 1'b1;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    while (!rvalid) @(posedge clk);
    data = rdata;
  endtask

  // --------------------------------------------------------------------------
  // frames
  // --------------------------------------------------------------------------
  function automatic [31:0] crc32(input byte unsigned data[$]);
    reg [31:0] crc;
    crc = 32'hFFFFFFFF;
    foreach (data[i]) begin
      crc = crc ^ {24'd0, data[i]};
      for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB88320 : (crc >> 1);
    end
    return ~crc;
  endfunction

  typedef byte unsigned frame_t[$];

  function automatic frame_t make_frame(input [47:0] da, input [47:0] sa, input int len, input int seed);
    frame_t f;
    reg [31:0] fcs;
    for (int i = 0; i < 6; i++) f.push_back(da[47-8*i-:8]);
    for (int i = 0; i < 6; i++) f.push_back(sa[47-8*i-:8]);
    f.push_back(8'h08);
    f.push_back(8'h00);
    for (int i = 14; i < len - 4; i++) f.push_back(8'((i * 7 + seed) & 8'hFF));
    fcs = crc32(f);
    for (int i = 0; i < 4; i++) f.push_back(fcs[8*i+:8]);
    return f;
  endfunction

  task automatic send(input int port, input frame_t f);
    @(posedge gmii_rx_clk[port]);
    for (int i = 0; i < 8; i++) begin
      gmii_rx_dv[port] <= 1'b1;
      gmii_rxd[port*8+:8] <= (i == 7) ? 8'hD5 : 8'h55;
      @(posedge gmii_rx_clk[port]);
    end
    foreach (f[i]) begin
      gmii_rxd[port*8+:8] <= f[i];
      @(posedge gmii_rx_clk[port]);
    end
    gmii_rx_dv[port] <= 1'b0;
    gmii_rxd[port*8+:8] <= 8'd0;
    repeat (12) @(posedge gmii_rx_clk[port]);
  endtask

  // transmit monitors: frames seen per port, preamble stripped
  frame_t seen[8][$];
  generate
    for (g = 0; g < 8; g = g + 1) begin : g_mon
      frame_t cur;
      int     pre;
      always @(posedge gmii_tx_clk[g]) begin
        if (gmii_tx_en[g]) begin
          if (pre < 8) begin
            if (gmii_txd[g*8+:8] != ((pre == 7) ? 8'hD5 : 8'h55)) begin
              $display("ERROR port %0d preamble byte %0d is %h", g, pre, gmii_txd[g*8+:8]);
              errors++;
            end
            pre++;
          end else begin
            cur.push_back(gmii_txd[g*8+:8]);
          end
        end else if (pre != 0) begin
          seen[g].push_back(cur);
          cur = {};
          pre = 0;
        end
      end
    end
  endgenerate

  task automatic expect_frame(input int port, input frame_t f);
    frame_t s;
    if (seen[port].size() == 0) begin
      $display("ERROR port %0d: frame missing", port);
      errors++;
      return;
    end
    s = seen[port].pop_front();
    if (s != f) begin
      $display("ERROR port %0d: frame differs (%0d bytes seen, %0d expected)", port, s.size(), f.size());
      errors++;
    end
  endtask

  // --------------------------------------------------------------------------
  // test
  // --------------------------------------------------------------------------
  // Resets fall from unknown at time 0, so every asynchronous reset sees
  // its edge before the first clock
  initial begin
    rst_n      = 1'b0;
    port_rst_n = 8'h00;
  end

  int lens[4] = '{64, 65, 127, 1522};

  initial begin
    frame_t f;
    reg [31:0] data;

    #100;
    rst_n      <= 1'b1;
    port_rst_n <= 8'hFF;

    // wait for init done
    do begin
      #1000;
      reg_read(LQ_STATUS, data);
    end while (data[0] == 1'b0);

    // VLAN 1: every port a member, every port untagged
    reg_write(LQ_UNIT_FWD + LQ_VLAN_ADDR, 32'd1);
    reg_write(LQ_UNIT_FWD + LQ_VLAN_DATA, {5'd0, 11'h7FF, 5'd0, 11'h7FF});
    reg_write(LQ_UNIT_FWD + LQ_VLAN_CMD, 32'd1);
    #200;

    // unknown destination floods to every other 1G port, host too
    foreach (lens[n]) begin
      f = make_frame(48'h0200_0000_0001, 48'h0200_0000_0000, lens[n], n);
      send(0, f);
      #(20000);
      for (int p = 1; p < 8; p++) expect_frame(p, f);
    end

    // port 1 answers, then port 0 is known and the reply is unicast
    f = make_frame(48'h0200_0000_0000, 48'h0200_0000_0001, 64, 9);
    send(1, f);
    #20000;
    expect_frame(0, f);
    for (int p = 2; p < 8; p++) begin
      if (seen[p].size() != 0) begin
        $display("ERROR port %0d: unicast reply was flooded", p);
        errors++;
      end
    end

    for (int p = 0; p < 8; p++) begin
      if (seen[p].size() != 0) begin
        $display("ERROR port %0d: %0d unexpected frames", p, seen[p].size());
        errors++;
      end
    end
    $display("%0d errors", errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #2000000;
    $display("watchdog");
    $display("TEST FAILED");
    $finish;
  end

endmodule
