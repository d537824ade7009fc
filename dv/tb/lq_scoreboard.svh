// ============================================================================
// lq_scoreboard.svh : reference model checks over DPI
// ============================================================================
// Include where lq_tb_pkg is visible (inside the package after
// lq_axis_bfm.svh, or in a package that imports it), and add
// dv/model/lq_ref.c to the file list.

import "DPI-C" function void lq_ref_init(
  input int has_psfp,
  input int has_cbs
);
import "DPI-C" function void lq_ref_reg_write(
  input int addr,
  input int data
);
import "DPI-C" function int lq_ref_reg_known(input int addr);
import "DPI-C" function int lq_ref_reg_expect(input int addr);
import "DPI-C" function int lq_ref_reg_check(
  input int addr,
  input int value
);
import "DPI-C" function void lq_ref_time(input longint now_ps);
import "DPI-C" function void lq_ref_rx_frame(
  input int port,
  input byte unsigned bytes[],
  input int nbytes,
  input int phy_error,
  input longint sfd_ps,
  input longint end_ps,
  input int host_tuser
);
import "DPI-C" function int lq_ref_tx_frame(
  input int port,
  input byte unsigned bytes[],
  input int nbytes,
  input longint sfd_ps,
  input longint host_tuser
);
import "DPI-C" function string lq_ref_error();
import "DPI-C" function int lq_ref_pending(input int port);
import "DPI-C" function int lq_ref_drops(input int reason);
import "DPI-C" function int lq_ref_status();
import "DPI-C" function string lq_ref_status_text();
import "DPI-C" function void lq_ref_rx_lost(
  input int port,
  input int kind
);
import "DPI-C" function void lq_ref_tx_hold(
  input int port,
  input int hold
);
import "DPI-C" function int lq_ref_tx_abort(
  input int port,
  input byte unsigned bytes[],
  input int nbytes
);
import "DPI-C" function void lq_ref_tx_losses(
  input int port,
  output int cut,
  output int lost_sure,
  output int lost_free
);
import "DPI-C" function void lq_ref_buffer_idle();
import "DPI-C" function void lq_ref_copy_drops(
  input int kind,
  output int lo,
  output int hi
);
import "DPI-C" function int lq_ref_held(input int port);
import "DPI-C" function int lq_ref_psfp_tally(input int which);
import "DPI-C" function int lq_ref_meter_update(
  input int unsigned cir,
  input int unsigned cbs,
  input int unsigned eir,
  input int unsigned ebs,
  input int unsigned cfg,
  input int length,
  input int dei,
  input longint t,
  inout longint tat_c,
  inout longint tat_e,
  inout int marked
);

class lq_scoreboard;
  localparam int PORTS = 11;
  localparam int HOST = 10;
  localparam int LOST_ABORT = 0;
  localparam int LOST_PREAMBLE = 1;
  localparam int LOST_RESTART = 2;
  localparam int MAX_BYTES = 4096;

  string         name;
  lq_axil_master bus;
  int unsigned   rx_frames;
  int unsigned   tx_frames;
  int unsigned   registers_checked;
  int            reported_status;

  // Frames cross to the model in a fixed array, which every simulator passes
  // as an open array; dynamic arrays are not accepted there by all of them.
  byte unsigned  buffer            [MAX_BYTES];

  function new(string name, lq_axil_master bus, bit has_psfp = 1, bit has_cbs = 1);
    this.name = name;
    this.bus  = bus;
    lq_ref_init(int'(has_psfp), int'(has_cbs));
  endfunction

  // ==========================================================================
  // Time and model health
  // ==========================================================================
  static function longint to_ps(realtime value);
    return longint'(value / 1ps);
  endfunction

  function void sync();
    lq_ref_time(to_ps($realtime));
    check_status();
  endfunction

  // A condition the model does not predict fails the test with its text.
  function void check_status();
    int status = lq_ref_status();
    if (status != reported_status) begin
      reported_status = status;
      lq_tb_log::error(name, {"model cannot predict: ", lq_ref_status_text()});
    end
  endfunction

  // ==========================================================================
  // Register mirror
  // ==========================================================================
  // The model takes the write once the bus has answered it.
  task write(input bit [15:0] address, input bit [31:0] data, input bit [1:0] expected = AXI_OKAY);
    bus.write32(address, data, 4'hF, expected);
    mirror_write(address, data, expected);
  endtask

  task write_reg(input string expression, input bit [31:0] data, input bit [1:0] expected = AXI_OKAY);
    write(16'(lq_regs::get(expression)), data, expected);
  endtask

  function void mirror_write(bit [15:0] address, bit [31:0] data, bit [1:0] response = AXI_OKAY);
    if (response != AXI_OKAY) return;
    sync();
    lq_ref_reg_write(int'(address), int'(data));
    check_status();
  endfunction

  // ==========================================================================
  // Frames into the switch
  // ==========================================================================
  // Wire bytes from the first destination byte, FCS included, as the PHY
  // model drove them.
  function int wire_bytes(lq_frame frame);
    int unsigned fcs = frame.crc() ^ (frame.bad_fcs ? 32'h1 : 32'h0);
    int          length = frame.data.size() + 4;
    if (frame.cut_at >= 0 && frame.cut_at < length) length = frame.cut_at;
    if (length > MAX_BYTES) length = MAX_BYTES;
    for (int i = 0; i < length; i++)
    buffer[i] = i < frame.data.size() ? frame.data[i] : fcs[8*(i-frame.data.size())+:8];
    return length;
  endfunction

  // Frame data, and the FCS when given.
  function int data_bytes(lq_frame frame, bit with_fcs);
    int length = frame.data.size() < MAX_BYTES - 4 ? frame.data.size() : MAX_BYTES - 4;
    for (int i = 0; i < length; i++) buffer[i] = frame.data[i];
    if (!with_fcs) return length;
    for (int i = 0; i < 4; i++) buffer[length+i] = frame.fcs[8*i+:8];
    return length + 4;
  endfunction

  // An Ethernet frame whose last byte has entered the pins.
  function void rx(lq_frame frame);
    int length;
    int phy_error;
    sync();
    // a byte other than 0x55 before the SFD, or no SFD, loses the frame;
    // a frame with no preamble byte at all is received
    if (frame.no_sfd || (frame.bad_preamble && frame.preamble_len > 2)) begin
      lq_ref_rx_lost(frame.port, LOST_PREAMBLE);
      return;
    end
    length    = wire_bytes(frame);
    phy_error = int'(frame.error_at >= 0 && frame.error_at < length);
    lq_ref_rx_frame(frame.port, buffer, length, phy_error, to_ps(frame.sfd_time), to_ps(frame.end_time), 0);
    rx_frames++;
    check_status();
  endfunction

  // A host frame; its ingress time is the first accepted beat.
  function void rx_host(lq_frame frame);
    int length = data_bytes(frame, 0);
    sync();
    lq_ref_rx_frame(HOST, buffer, length, 0, to_ps(frame.start_time), to_ps(frame.end_time), int'(frame.tuser[15:0]));
    rx_frames++;
    check_status();
  endfunction

  // A frame the testbench knows was lost before the core (receive reset,
  // preamble fault, or start before the crossing was usable).
  function void rx_lost(int port, int kind);
    lq_ref_rx_lost(port, kind);
  endfunction

  // ==========================================================================
  // Frames out of the switch
  // ==========================================================================
  function void tx(lq_frame frame);
    int length;
    int result;
    sync();
    if (frame.port == HOST) begin
      length = data_bytes(frame, 0);
      result = lq_ref_tx_frame(HOST, buffer, length, to_ps(frame.start_time), longint'(frame.tuser));
    end else begin
      length = data_bytes(frame, 1);
      result = lq_ref_tx_frame(frame.port, buffer, length, to_ps(frame.sfd_time), 0);
    end
    tx_frames++;
    void'(lq_tb_log::check(result == 0, name, $sformatf("%s: %s", frame.describe(), lq_ref_error())));
    check_status();
  endfunction

  // A frame cut off by a transmit reset, with the bytes seen before the cut.
  function void tx_abort(lq_frame frame);
    int length = data_bytes(frame, 0);
    sync();
    void'(lq_tb_log::check(lq_ref_tx_abort(frame.port, buffer, length) == 0, name, lq_ref_error()));
  endfunction

  // Transmit domain of a port held in reset, or released.
  function void tx_hold(int port, bit hold);
    sync();
    lq_ref_tx_hold(port, int'(hold));
  endfunction

  // ==========================================================================
  // Observers
  // ==========================================================================
  task watch_rx(mailbox#(lq_frame) box);
    lq_frame frame;
    forever begin
      box.get(frame);
      if (frame.port == HOST) rx_host(frame);
      else rx(frame);
    end
  endtask

  task watch_tx(mailbox#(lq_frame) box);
    lq_frame frame;
    forever begin
      box.get(frame);
      tx(frame);
    end
  endtask

  // ==========================================================================
  // End of test
  // ==========================================================================
  function int pending(int port);
    sync();
    return lq_ref_pending(port);
  endfunction

  // Waits up to timeout for every expected frame to leave.
  task drain(realtime timeout);
    realtime limit = $realtime + timeout;
    int      total;
    do begin
      #(100ns);
      total = 0;
      for (int port = 0; port < PORTS; port++) total += pending(port);
    end while (total != 0 && $realtime < limit);
    if (total != 0) lq_tb_log::note(name, $sformatf("%0d frames still expected after %0.1f us", total, timeout / 1us));
  endtask

  // Nothing may still be owed, and every register the model predicts must
  // read back as predicted.
  task final_check(realtime timeout = 200us);
    bit [31:0] value;
    int        delay;
    drain(timeout);
    for (int port = 0; port < PORTS; port++)
      void'(lq_tb_log::check(
          pending(port) == 0, name, $sformatf("port %0d: %0d frames expected but never seen", port, pending(port))
      ));

    // The comparison reads over a thousand registers, so it runs without
    // the random bus delays, which every other access keeps.
    delay         = bus.max_delay;
    bus.max_delay = 0;
    for (int address = 0; address < 'h10000; address += 4) begin
      if (lq_ref_reg_known(address) == 0) continue;
      bus.read32(16'(address), value);
      sync();
      registers_checked++;
      void'(lq_tb_log::check(lq_ref_reg_check(address, int'(value)) != 0, name, lq_ref_error()));
    end
    bus.max_delay = delay;
    void'(lq_tb_log::check(registers_checked > 0, name, "no register was compared"));
    void'(lq_tb_log::check(lq_ref_status() == 0, name, {"model cannot predict: ", lq_ref_status_text()}));
    lq_tb_log::note(name, $sformatf(
                    "%0d frames in, %0d out, %0d registers compared", rx_frames, tx_frames, registers_checked));
  endtask
endclass
