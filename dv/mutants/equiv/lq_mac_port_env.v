// ============================================================================
// lq_mac_port_env.v : clocks and resets around a port miter
// ============================================================================

module lq_mac_port_env (
    input wire clk,
    input wire rst_n,
    input wire phy_rx_clk,
    input wire phy_rx_rst_n,
    input wire phy_tx_clk,
    input wire phy_tx_rst_n
);

  miter pair (
      .in_clk         (clk),
      .in_rst_n       (rst_n),
      .in_phy_rx_clk  (phy_rx_clk),
      .in_phy_rx_rst_n(phy_rx_rst_n),
      .in_phy_tx_clk  (phy_tx_clk),
      .in_phy_tx_rst_n(phy_tx_rst_n)
  );

  // Port clocks at most three times apart from the core clock
  lq_formal_clocks #(
      .RATIO(3)
  ) rx_clocks (
      .a_clk (clk),
      .b_clk (phy_rx_clk),
      .a_rise(),
      .b_rise()
  );

  lq_formal_clocks #(
      .RATIO(3)
  ) tx_clocks (
      .a_clk (clk),
      .b_clk (phy_tx_clk),
      .a_rise(),
      .b_rise()
  );

  // Every domain starts in reset
  reg started_q;
  initial started_q = 1'b0;
  always @($global_clock) started_q <= 1'b1;
  always @(*) begin
    if (!started_q) begin
      assume (!rst_n);
      assume (!phy_rx_rst_n);
      assume (!phy_tx_rst_n);
    end
  end

endmodule
