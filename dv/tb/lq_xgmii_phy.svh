// ============================================================================
// lq_xgmii_phy.svh : XGMII receive driver and transmit checker
// ============================================================================

// ============================================================================
// Receive side, drives the switch's rx pins
// ============================================================================
// The SFD edge is the rising rx clock edge after which the pins carry the
// word holding 0xD5, one clock before the switch samples it. The SFD instant
// adds 0.8 ns for every lane before it.
// The gap counts the terminate character and the idles after it.
class lq_xgmii_rx_phy extends lq_phy_base;
  virtual lq_xgmii_if vif;
  int                 gap              = 12;
  int                 start_mode       = START_DIC;
  int                 deficit;
  mailbox #(lq_frame) pending          = new();
  int                 busy;
  int                 idle_run         = 1 << 20;
  byte unsigned       lane_data   [8];
  bit                 lane_ctrl   [8];
  int                 lane_count;
  lq_frame            word_start;
  lq_frame            word_sfd;

  function new(string name, virtual lq_xgmii_if vif, int port);
    super.new(name, port);
    this.vif = vif;
  endfunction

  function void post(lq_frame frame);
    void'(pending.try_put(frame));
  endfunction

  task send(lq_frame frame);
    post(frame);
    wait (frame.end_time >= 0);
  endtask

  task wait_idle();
    while (pending.num() != 0 || busy != 0) @(posedge vif.clk);
  endtask

  task run();
    lq_frame frame;
    vif.data <= {8{XGMII_IDLE}};
    vif.ctrl <= 8'hFF;
    forever begin
      if (pending.try_get(frame)) begin
        busy = 1;
        drive(frame);
        busy = 0;
      end else begin
        do push(XGMII_IDLE, 1'b1); while (lane_count != 0);
      end
    end
  endtask

  task flush();
    bit [63:0] word;
    bit [ 7:0] control;
    @(posedge vif.clk);
    if (word_start != null) begin
      word_start.start_time = $realtime;
      word_start            = null;
    end
    for (int lane = 0; lane < 8; lane++) begin
      word[8*lane+:8] = lane_data[lane];
      control[lane]   = lane_ctrl[lane];
    end
    vif.data <= word;
    vif.ctrl <= control;
    if (word_sfd != null) begin
      word_sfd.sfd_edge = $realtime;
      word_sfd.sfd_time = $realtime + word_sfd.sfd_lane * XGMII_LANE_NS;
    end
    word_sfd   = null;
    lane_count  = 0;
  endtask

  task push(byte unsigned value, bit control);
    lane_data[lane_count] = value;
    lane_ctrl[lane_count] = control;
    lane_count++;
    if (control && value == XGMII_IDLE && idle_run < (1 << 20)) idle_run++;
    if (lane_count == 8) flush();
  endtask

  // Start lane for a gap ending at lane position, with the deficit idle count.
  function int choose_start(int position, int wanted);
    int late = (position + 3) / 4 * 4;
    int early = position / 4 * 4;
    int shortened;
    case (start_mode)
      START_LANE0:  return (position + 7) / 8 * 8;
      START_LANE4:  return (position + 3) / 8 * 8 + 4;
      START_RANDOM: return late + (lq_random::pick(draw, 0, 1) ? 4 : 0);
      default: begin
        shortened = deficit + wanted - (idle_run + early - lane_count);
        if (early != position && early >= lane_count && shortened <= 3) return early;
        return late;
      end
    endcase
  endfunction

  task drive(lq_frame frame);
    byte unsigned bytes                                               [$];
    int           wanted = frame.gap >= 0 ? frame.gap : gap;
    int           need = wanted > idle_run ? wanted - idle_run : 0;
    int           start = choose_start(lane_count + need, wanted);
    int unsigned  fcs = frame.crc() ^ (frame.bad_fcs ? 32'h1 : 32'h0);

    frame.gap_before = idle_run + start - lane_count;
    if (start_mode == START_DIC) begin
      deficit = deficit + wanted - frame.gap_before;
      if (deficit < 0) deficit = 0;
    end
    repeat (start - lane_count) push(XGMII_IDLE, 1'b1);

    // start and preamble
    word_start = frame;
    push(XGMII_START, 1'b1);
    idle_run = 0;
    for (int i = 0; i < 6; i++) push(frame.bad_preamble && i == 2 ? 8'h5D : PREAMBLE_BYTE, 1'b0);
    if (!frame.no_sfd) begin
      word_sfd       = frame;
      frame.sfd_lane = lane_count;
    end
    push(frame.no_sfd ? PREAMBLE_BYTE : SFD_BYTE, 1'b0);

    // data, FCS and terminate
    foreach (frame.data[i]) bytes.push_back(frame.data[i]);
    for (int i = 0; i < 4; i++) bytes.push_back(fcs[8*i+:8]);
    if (frame.cut_at >= 0 && frame.cut_at < bytes.size()) bytes = bytes[0:frame.cut_at-1];
    foreach (bytes[i]) begin
      if (i == frame.error_at) push(XGMII_ERROR, 1'b1);
      else push(bytes[i], 1'b0);
    end
    push(XGMII_END, 1'b1);
    idle_run       = 1;
    frame.end_time = $realtime;
    publish(frame);
  endtask
endclass

// ============================================================================
// Transmit side, checks the switch's tx pins
// ============================================================================
// Every gap must hold at least min_gap bytes, and the deficit idle count,
// raised by 12 less each gap and floored at zero, must never pass 3. That
// keeps the long-run average gap at 12 bytes or more.
class lq_xgmii_tx_phy extends lq_phy_base;
  localparam int STATE_IDLE = 0;
  localparam int STATE_PREAMBLE = 1;
  localparam int STATE_DATA = 2;

  virtual lq_xgmii_if vif;
  int                 min_gap           = 9;
  int                 nominal_gap       = 12;
  int                 max_deficit       = 3;
  int                 min_length        = 64;
  int                 deficit;

  int                 state             = STATE_IDLE;
  int                 idle              = -1;
  int                 preamble;
  bit                 preamble_bad;
  byte unsigned       bytes        [$];
  lq_frame            frame;

  function new(string name, virtual lq_xgmii_if vif, int port);
    super.new(name, port);
    this.vif = vif;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        state   = STATE_IDLE;
        idle    = -1;
        deficit = 0;
        continue;
      end
      if ($isunknown({vif.data, vif.ctrl})) begin
        flag(null, "unknown value on XGMII");
        continue;
      end
      for (int lane = 0; lane < 8; lane++) step(vif.data[8*lane+:8], vif.ctrl[lane], lane);
    end
  endtask

  function void start_frame(int lane);
    frame            = new($sformatf("%s.%0d", name, frame_count));
    frame.start_time = $realtime;
    frame.gap_before = idle;
    if (lane != 0 && lane != 4) flag(frame, $sformatf("start in lane %0d", lane));
    if (idle >= 0) begin
      if (idle < min_gap) flag(frame, $sformatf("gap of %0d bytes", idle));
      deficit = deficit + nominal_gap - idle;
      if (deficit < 0) deficit = 0;
      if (deficit > max_deficit) flag(frame, $sformatf("deficit idle count reached %0d", deficit));
    end
    preamble     = 1;
    preamble_bad = 0;
    bytes.delete();
    state = STATE_PREAMBLE;
  endfunction

  function void end_frame();
    close_frame(frame, bytes, min_length);
    state = STATE_IDLE;
    idle  = 1;
  endfunction

  function void step(byte unsigned value, bit control, int lane);
    case (state)
      STATE_IDLE: begin
        if (control && value == XGMII_IDLE) begin
          if (idle >= 0 && idle < (1 << 20)) idle++;
        end else if (control && value == XGMII_START) begin
          start_frame(lane);
        end else begin
          flag(null, $sformatf(
               "%s 0x%02x on lane %0d between frames", control ? "control" : "data", value, lane));
        end
      end
      STATE_PREAMBLE: begin
        if (!control && value == PREAMBLE_BYTE && preamble < 7) begin
          preamble++;
        end else if (!control && value == SFD_BYTE) begin
          if (preamble != 7 || preamble_bad) flag(frame, "bad preamble");
          frame.sfd_edge = $realtime;
          frame.sfd_lane = lane;
          frame.sfd_time = $realtime + lane * XGMII_LANE_NS;
          state          = STATE_DATA;
        end else if (control && value == XGMII_END) begin
          flag(frame, "terminate before the SFD");
          bytes.delete();
          end_frame();
        end else begin
          preamble_bad = 1;
          preamble++;
        end
      end
      default: begin
        if (!control) bytes.push_back(value);
        else if (value == XGMII_END) end_frame();
        else if (value == XGMII_ERROR)
          flag(frame, $sformatf("error character on byte %0d", bytes.size()));
        else flag(frame, $sformatf("control 0x%02x on byte %0d", value, bytes.size()));
      end
    endcase
  endfunction
endclass
