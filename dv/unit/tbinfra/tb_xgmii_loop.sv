// ============================================================================
// tb_xgmii_loop.sv : behavioral XGMII loopback between two clocks
// ============================================================================
`timescale 1ns / 1fs

// Words cross in an unbounded FIFO. Before a word holding a start character
// is sent, the FIFO must hold PRIME words, and idle words are inserted while
// it does not. A gap only grows, so a -100 ppm tx clock cannot underrun.
module tb_xgmii_loop #(
    parameter int PRIME = 4
) (
    input  logic        rx_clk,
    input  logic [63:0] rx_data,
    input  logic [ 7:0] rx_ctrl,
    input  logic        tx_clk,
    output logic [63:0] tx_data,
    output logic [ 7:0] tx_ctrl
);
  bit      [71:0] words      [$];
  realtime        rx_sfd_edge[$];
  int             rx_sfd_lane[$];
  realtime        tx_launch  [$];
  int             tx_lane    [$];
  int             underruns;
  int             inserted;
  int             rx_state;
  int             tx_state;

  // Returns the lane of an SFD that follows a start, or -1, and advances state.
  function automatic int find_sfd(bit [71:0] word, ref int state);
    int found = -1;
    for (int lane = 0; lane < 8; lane++) begin
      bit [7:0] value = word[8*lane+:8];
      bit       control = word[64+lane];
      if (control && value == 8'hFB) state = 1;
      else if (control && value == 8'hFD) state = 0;
      else if (state == 1 && !control && value == 8'hD5) begin
        state = 2;
        if (found < 0) found = lane;
      end
    end
    return found;
  endfunction

  function automatic bit has_start(bit [71:0] word);
    for (int lane = 0; lane < 8; lane++) if (word[64+lane] && word[8*lane+:8] == 8'hFB) return 1;
    return 0;
  endfunction

  always @(posedge rx_clk) begin
    automatic logic [71:0] word = {rx_ctrl, rx_data};
    int                    lane;
    if (!$isunknown(word)) begin
      words.push_back(word);
      lane = find_sfd(word, rx_state);
      if (lane >= 0) begin
        rx_sfd_edge.push_back($realtime);
        rx_sfd_lane.push_back(lane);
      end
    end
  end

  always @(posedge tx_clk) begin
    bit [71:0] word;
    int        lane;
    if (words.size() == 0 || (has_start(words[0]) && words.size() < PRIME)) begin
      if (tx_state != 0) begin
        underruns++;
        $error("tb_xgmii_loop: underrun inside a frame");
      end
      word = {8'hFF, {8{8'h07}}};
      inserted++;
    end else begin
      word = words.pop_front();
    end
    tx_ctrl <= word[71:64];
    tx_data <= word[63:0];
    lane = find_sfd(word, tx_state);
    if (lane >= 0) begin
      tx_launch.push_back($realtime);
      tx_lane.push_back(lane);
    end
  end
endmodule
