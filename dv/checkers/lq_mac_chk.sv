// ============================================================================
// lq_mac_chk.sv : assertions on the MAC streams, crossings and counters
// ============================================================================

// ============================================================================
// Core side of one port
// ============================================================================
module lq_mac_port_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        core_ready,
    input logic        rx_valid,
    input logic        rx_ready,
    input logic [63:0] rx_data,
    input logic        rx_sof,
    input logic        rx_eof,
    input logic [ 3:0] rx_nbytes,
    input logic [ 2:0] rx_status,
    input logic        tx_valid,
    input logic        tx_ready,
    input logic        tx_sof,
    input logic        tx_eof,
    input logic [ 3:0] tx_nbytes,
    input logic        tx_launch,
    input logic        tx_up
);

  logic rx_in_frame;
  logic tx_in_frame;
  wire  rx_fire = rx_valid && rx_ready;
  wire  tx_fire = tx_valid && tx_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_in_frame <= 1'b0;
      tx_in_frame <= 1'b0;
    end else begin
      if (rx_fire) rx_in_frame <= !rx_eof;
      if (tx_fire) tx_in_frame <= !tx_eof;
    end
  end

  // Receive stream
  a_rx_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_valid && !rx_ready |=> rx_valid && $stable(
      rx_data
  ) && $stable(
      rx_sof
  ) && $stable(
      rx_eof
  ) && $stable(
      rx_nbytes
  ) && $stable(
      rx_status
  ))
  else $error("mac: rx word changed before it was taken");

  a_rx_sof_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) rx_fire && rx_sof |-> !rx_in_frame)
  else $error("mac: rx_sof inside a frame");

  a_rx_word_outside :
  assert property (@(posedge clk) disable iff (!rst_n) rx_fire && !rx_sof |-> rx_in_frame)
  else $error("mac: rx word outside a frame");

  a_rx_nbytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_valid |-> (rx_eof ? (rx_nbytes >= 4'd1 && rx_nbytes <= 4'd8) : rx_nbytes == 4'd8))
  else $error("mac: rx_nbytes %0d", rx_nbytes);

  a_rx_status_on_end :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid && !rx_eof |-> rx_status == 3'd0)
  else $error("mac: rx status on a middle word");

  a_rx_only_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid && rx_sof |-> $past(core_ready))
  else $error("mac: frame passed before core_ready");

  // Transmit stream
  a_tx_only_ready :
  assert property (@(posedge clk) disable iff (!rst_n) tx_ready |-> core_ready)
  else $error("mac: transmit word taken before core_ready");

  a_tx_start_up :
  assert property (@(posedge clk) disable iff (!rst_n) tx_fire && !tx_in_frame |-> tx_up)
  else $error("mac: frame taken while the tx domain is down");

  a_tx_ready_no_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && tx_ready && !tx_eof |-> tx_nbytes == 4'd8)
  else $error("mac: tx middle word of %0d bytes", tx_nbytes);

  // The launch toggle needs two tx clocks and one core cycle between pulses
  a_launch_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) tx_launch |=> !tx_launch [* 6])
  else $error("mac: tx_launch pulses closer than seven cycles");

endmodule

// ============================================================================
// Receive framing
// ============================================================================
module lq_mac_gmii_rx_chk (
    input logic clk,
    input logic rst_n,
    input logic fifo_wr_en,
    input logic fifo_wr_full,
    input logic pending_q,
    input logic write_want
);

  a_rx_no_full_write :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_wr_en |-> !fifo_wr_full)
  else $error("mac rx: FIFO write while full");

  // the end word of a truncated frame is the only word that may wait
  a_rx_pending_alone :
  assert property (@(posedge clk) disable iff (!rst_n) pending_q |-> !write_want)
  else $error("mac rx: new word while an end word is pending");

endmodule

// ============================================================================
// Transmit framing
// ============================================================================
module lq_mac_gmii_tx_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       link_ready,
    input logic       underrun,
    input logic       launch,
    input logic       launch_taken,
    input logic [1:0] launch_count_q,
    input logic       gmii_tx_en,
    input logic       gmii_tx_er,
    input logic       sfd_now,
    input logic [3:0] slot_valid_q,
    input logic       queue_has_end,
    input logic       word_start
);

  logic [4:0] idle_q;
  logic       seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 5'd0;
      seen_q <= 1'b0;
    end else if (gmii_tx_en) begin
      idle_q <= 5'd0;
      seen_q <= 1'b1;
    end else if (idle_q != 5'd31) begin
      idle_q <= idle_q + 5'd1;
    end
  end

  a_tx_no_underrun :
  assert property (@(posedge clk) disable iff (!rst_n || !link_ready) !underrun)
  else $error("mac tx: FIFO ran dry in mid-frame");

  logic [2:0] queued_words;
  assign queued_words = 3'($countones(slot_valid_q));

  // A frame starts on its first word, so the words that chunk 0 alone gives
  // must have followed by the SFD. With the outer tag removed that is three,
  // because output word 3 takes its last four bytes from chunk 1.
  a_tx_chunk0_by_sfd :
  assert property (@(posedge clk) disable iff (!rst_n || !link_ready)
      sfd_now |-> (queued_words >= 3'd3) || queue_has_end)
  else $error("mac tx: fewer than three words of the frame queued at the SFD");

  // Keep one word of margin over the wire, which covers the word that waits
  // for chunk 1
  a_tx_word_ahead :
  assert property (@(posedge clk) disable iff (!rst_n || !link_ready)
      word_start |-> queued_words >= 3'd2)
  else $error("mac tx: next word not queued when a word starts on the wire");

  a_tx_gap :
  assert property (@(posedge clk) disable iff (!rst_n) gmii_tx_en && !$past(
      gmii_tx_en
  ) && seen_q |-> $past(
      idle_q
  ) >= 5'd11)
  else $error("mac tx: gap of %0d bytes", $past(idle_q) + 1);

  a_tx_er_only_cut :
  assert property (@(posedge clk) disable iff (!rst_n) gmii_tx_er |-> gmii_tx_en)
  else $error("mac tx: tx_er without tx_en");

  // Launches waiting for their held frames
  a_tx_launch_room :
  assert property (@(posedge clk) disable iff (!rst_n || !link_ready)
      launch && !launch_taken |-> launch_count_q != 2'd3)
  else $error("mac tx: launch count full");

  a_tx_launch_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !link_ready)
      launch_taken |-> launch_count_q != 2'd0 || launch)
  else $error("mac tx: held frame started without a launch");

endmodule

// ============================================================================
// XGMII framing
// ============================================================================
module lq_mac_xgmii_rx_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       fifo_wr_en,
    input logic       fifo_wr_full,
    input logic       aligned_valid,
    input logic       aligned_last,
    input logic [3:0] aligned_count,
    input logic       held_ready
);

  a_xrx_no_full_write :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_wr_en |-> !fifo_wr_full)
  else $error("mac xgmii rx: FIFO write while full");

  // A word is held only when at most four bytes follow it, so the end word
  // is one FIFO write
  a_xrx_one_end_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      aligned_valid && aligned_last && held_ready |-> aligned_count <= 4'd4)
  else $error("mac xgmii rx: held word before a last word of more than four bytes");

  a_xrx_held_before_last :
  assert property (@(posedge clk) disable iff (!rst_n) aligned_valid && held_ready |-> aligned_last)
  else $error("mac xgmii rx: held word followed by more than four bytes");

endmodule

module lq_mac_xgmii_tx_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        link_ready,
    input logic        underrun,
    input logic        launch,
    input logic        launch_taken,
    input logic [ 1:0] launch_count_q,
    input logic [63:0] xgmii_txd,
    input logic [ 7:0] xgmii_txc
);

  logic [7:0] start_lanes;
  always_comb
    for (int lane = 0; lane < 8; lane++)
      start_lanes[lane] = xgmii_txc[lane] && (xgmii_txd[lane*8+:8] == 8'hFB);

  a_xtx_no_underrun :
  assert property (@(posedge clk) disable iff (!rst_n || !link_ready) !underrun)
  else $error("mac xgmii tx: FIFO ran dry in mid-frame");

  a_xtx_start_lane :
  assert property (@(posedge clk) disable iff (!rst_n) (start_lanes & 8'hEE) == 8'h00)
  else $error("mac xgmii tx: start outside lanes 0 and 4");

  // Launches waiting for their held frames
  a_xtx_launch_room :
  assert property (@(posedge clk) disable iff (!rst_n || !link_ready)
      launch && !launch_taken |-> launch_count_q != 2'd3)
  else $error("mac xgmii tx: launch count full");

  a_xtx_launch_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !link_ready)
      launch_taken |-> launch_count_q != 2'd0 || launch)
  else $error("mac xgmii tx: held frame started without a launch");

endmodule

// ============================================================================
// Stamp queue and counters
// ============================================================================
module lq_mac_rx_core_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       rx_up,
    input logic       stamp_in_valid,
    input logic       stamp_full,
    input logic       pop,
    input logic       head_sof,
    input logic       start_pulse,
    input logic [4:0] unread_q
);

  // every first word read belongs to a frame start already counted
  a_start_before_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && head_sof |-> (unread_q != 5'd0) || start_pulse)
  else $error("mac: first word read before its frame start");

  a_stamp_room :
  assert property (@(posedge clk) disable iff (!rst_n) stamp_in_valid && rx_up |-> !stamp_full)
  else $error("mac: stamp queue full");

endmodule

module lq_mac_rmon_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       rx_event_valid,
    input logic       rx_event_ready,
    input logic       tx_event_valid,
    input logic       tx_event_ready,
    input logic       rd_req,
    input logic       rd_ack,
    input logic       preamble_event,
    input logic       preamble_issue,
    input logic [7:0] preamble_count_q
);

  // every preamble error is kept until its update takes it
  a_preamble_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      preamble_event && !preamble_issue |-> preamble_count_q != 8'hFF)
  else $error("mac rmon: preamble error count full");

  // an event waits until the counters take it, at most 20 cycles
  a_rx_event_taken :
  assert property (@(posedge clk) disable iff (!rst_n) rx_event_valid |-> ##[0:20] rx_event_ready)
  else $error("mac rmon: rx event not taken in 20 cycles");

  a_tx_event_taken :
  assert property (@(posedge clk) disable iff (!rst_n) tx_event_valid |-> ##[0:20] tx_event_ready)
  else $error("mac rmon: tx event not taken in 20 cycles");

  a_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req |-> ##[1:6] rd_ack)
  else $error("mac rmon: read not answered in six cycles");

endmodule

// ============================================================================
// Transmit core
// ============================================================================
module lq_mac_tx_core_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       tx_up,
    input logic       frame_done,
    input logic       end_pass,
    input logic       sent_full,
    input logic [3:0] sent_count_q,
    input logic [3:0] sent_done_q,
    input logic       fifo_wr_en,
    input logic       fifo_wr_full
);

  a_sent_room :
  assert property (@(posedge clk) disable iff (!rst_n) end_pass |-> !sent_full)
  else $error("mac tx: frame end with the sent queue full");

  a_done_known :
  assert property (@(posedge clk) disable iff (!rst_n) frame_done |-> sent_done_q < sent_count_q)
  else $error("mac tx: frame end on the wire that the core never sent");

  a_no_full_write :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_wr_en |-> !fifo_wr_full)
  else $error("mac tx: FIFO write while full");

endmodule

// ============================================================================
// Register window
// ============================================================================
module lq_mac_rb_chk (
    input logic clk,
    input logic rst_n,
    input logic rb_req,
    input logic rb_ack
);

  logic busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) busy_q <= 1'b0;
    else if (rb_req) busy_q <= 1'b1;
    else if (rb_ack) busy_q <= 1'b0;
  end

  a_rb_answer :
  assert property (@(posedge clk) disable iff (!rst_n) rb_req |-> ##[1:16] rb_ack)
  else $error("mac: register request not answered in 16 cycles");

  a_rb_ack_requested :
  assert property (@(posedge clk) disable iff (!rst_n) rb_ack |-> busy_q)
  else $error("mac: rb_ack without a request");

endmodule

bind lq_mac_port lq_mac_port_chk u_lq_mac_port_chk (.*);
bind lq_mac_gmii_rx lq_mac_gmii_rx_chk u_lq_mac_gmii_rx_chk (.*);
bind lq_mac_gmii_tx lq_mac_gmii_tx_chk u_lq_mac_gmii_tx_chk (.*);
bind lq_mac_xgmii_rx lq_mac_xgmii_rx_chk u_lq_mac_xgmii_rx_chk (.*);
bind lq_mac_xgmii_tx lq_mac_xgmii_tx_chk u_lq_mac_xgmii_tx_chk (.*);
bind lq_mac_rx_core lq_mac_rx_core_chk u_lq_mac_rx_core_chk (.*);
bind lq_mac_rmon lq_mac_rmon_chk u_lq_mac_rmon_chk (.*);
bind lq_mac_tx_core lq_mac_tx_core_chk u_lq_mac_tx_core_chk (.*);
bind lq_mac lq_mac_rb_chk u_lq_mac_rb_chk (.*);
