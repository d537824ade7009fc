// ============================================================================
// lq_gmii_phy.svh : GMII receive driver and transmit checker
// ============================================================================

// ============================================================================
// Receive side, drives the switch's rx pins
// ============================================================================
// The SFD instant is the rising rx clock edge after which the pins carry
// rx_dv high with 0xD5, one clock before the switch samples it.
class lq_gmii_rx_phy extends lq_phy_base;
  virtual lq_gmii_if  vif;
  int                 gap          = 12;
  bit                 idle_noise;
  mailbox #(lq_frame) pending      = new();
  int                 busy;
  int                 idle_count   = 1 << 20;

  function new(string name, virtual lq_gmii_if vif, int port);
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
    vif.data  <= 8'h00;
    vif.valid <= 1'b0;
    vif.error <= 1'b0;
    forever begin
      if (pending.try_get(frame)) begin
        busy = 1;
        drive(frame);
        busy = 0;
      end else begin
        drive_idle();
      end
    end
  endtask

  task tick();
    @(posedge vif.clk);
  endtask

  task drive_idle();
    tick();
    vif.valid <= 1'b0;
    vif.error <= 1'b0;
    vif.data  <= idle_noise ? 8'(lq_random::word(draw)) : 8'h00;
    if (idle_count < (1 << 20)) idle_count++;
  endtask

  // False carrier, rx_er with rx_dv low and 0x0E on the data.
  task false_carrier();
    tick();
    vif.valid <= 1'b0;
    vif.error <= 1'b1;
    vif.data  <= 8'h0E;
    tick();
    vif.error <= 1'b0;
    vif.data  <= 8'h00;
    idle_count = 1;
  endtask

  task drive(lq_frame frame);
    byte unsigned bytes                                               [$];
    int           header;
    int           wanted = frame.gap >= 0 ? frame.gap : gap;
    int unsigned  fcs = frame.crc() ^ (frame.bad_fcs ? 32'h1 : 32'h0);

    while (idle_count < wanted) drive_idle();
    frame.gap_before = idle_count;

    // preamble, SFD, data, FCS
    repeat (frame.preamble_len) bytes.push_back(PREAMBLE_BYTE);
    if (frame.bad_preamble && frame.preamble_len > 2) bytes[2] = 8'h5D;
    bytes.push_back(frame.no_sfd ? PREAMBLE_BYTE : SFD_BYTE);
    header = bytes.size();
    foreach (frame.data[i]) bytes.push_back(frame.data[i]);
    for (int i = 0; i < 4; i++) bytes.push_back(fcs[8*i+:8]);
    if (frame.cut_at >= 0 && header + frame.cut_at < bytes.size())
      bytes = bytes[0:header+frame.cut_at-1];

    foreach (bytes[i]) begin
      tick();
      if (i == 0) frame.start_time = $realtime;
      vif.valid <= 1'b1;
      vif.data  <= bytes[i];
      vif.error <= frame.error_at >= 0 && i == header + frame.error_at;
      if (i == header - 1 && !frame.no_sfd) begin
        frame.sfd_edge = $realtime;
        frame.sfd_time = $realtime;
      end
    end
    idle_count = 0;
    drive_idle();
    frame.end_time = $realtime;
    publish(frame);
  endtask
endclass

// ============================================================================
// Transmit side, checks the switch's tx pins
// ============================================================================
// The SFD instant is the rising tx clock edge at which tx_en high with 0xD5
// is sampled. The gap counts tx clocks with tx_en low between two frames.
class lq_gmii_tx_phy extends lq_phy_base;
  virtual lq_gmii_if vif;
  int                min_gap      = 12;
  int                preamble_len = 7;
  int                min_length   = 64;

  function new(string name, virtual lq_gmii_if vif, int port);
    super.new(name, port);
    this.vif = vif;
  endfunction

  task run();
    bit           active;
    byte unsigned bytes     [$];
    int           idle = -1;
    int           sfd_index;
    lq_frame      frame;
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        active = 0;
        idle   = -1;
        continue;
      end

      if (vif.valid === 1'b1) begin
        if (!active) begin
          active           = 1;
          frame            = new($sformatf("%s.%0d", name, frame_count));
          frame.start_time = $realtime;
          frame.gap_before = idle;
          sfd_index        = -1;
          bytes.delete();
          if (idle >= 0 && idle < min_gap) flag(frame, $sformatf("gap of %0d byte times", idle));
        end
        if (vif.error !== 1'b0) flag(frame, $sformatf("tx_er on byte %0d", bytes.size()));
        if ($isunknown(vif.data)) flag(frame, $sformatf("unknown data on byte %0d", bytes.size()));
        if (sfd_index < 0 && vif.data == SFD_BYTE) begin
          sfd_index      = bytes.size();
          frame.sfd_edge = $realtime;
          frame.sfd_time = $realtime;
          bytes.delete();
        end else if (sfd_index < 0) begin
          if (vif.data != PREAMBLE_BYTE) frame.bad_preamble = 1;
          bytes.push_back(vif.data);
        end else begin
          bytes.push_back(vif.data);
        end
      end else begin
        if (vif.valid !== 1'b0) flag(null, "tx_en unknown");
        if (vif.error === 1'b1) flag(null, "tx_er without tx_en");
        if (active) begin
          active = 0;
          idle   = 0;
          if (sfd_index < 0) begin
            flag(frame, "no SFD");
            frame.data = bytes;
            publish(frame);
          end else begin
            if (frame.bad_preamble || sfd_index != preamble_len)
              flag(frame, $sformatf("bad preamble of %0d bytes before the SFD", sfd_index));
            close_frame(frame, bytes, min_length);
          end
        end
        if (idle >= 0 && idle < (1 << 20)) idle++;
      end
    end
  endtask
endclass
