// ============================================================================
// lq_phy_base.svh : shared record keeping of the PHY models
// ============================================================================

class lq_phy_base;
  string              name;
  int                 port;
  bit                 quiet;
  int unsigned        error_count;
  int unsigned        quiet_count;
  int                 frame_count;
  lq_frame            frames      [$];
  mailbox #(lq_frame) observer;
  lq_pcap_writer      pcap;
  lq_random           draw;

  function new(string name, int port);
    this.name = name;
    this.port = port;
  endfunction

  // A quiet model only records the fault, for tests that plant faults on purpose.
  function void flag(lq_frame frame, string text);
    error_count++;
    if (quiet) quiet_count++;
    if (frame != null) frame.add_error(text);
    if (quiet) lq_tb_log::note(name, {"flagged: ", text});
    else lq_tb_log::error(name, text);
  endfunction

  function void publish(lq_frame frame);
    frame.port  = port;
    frame.index = frame_count++;
    frames.push_back(frame);
    if (observer != null) void'(observer.try_put(frame));
    if (pcap != null) pcap.write(frame);
  endfunction

  // Splits the bytes after the SFD into data and FCS and checks both.
  function void close_frame(lq_frame frame, ref byte unsigned bytes[$], input int min_length);
    int count = bytes.size();
    if (count < 4) begin
      frame.data = bytes;
      flag(frame, $sformatf("frame of %0d bytes has no FCS", count));
    end else begin
      frame.data   = bytes[0:count-5];
      frame.fcs    = {bytes[count-1], bytes[count-2], bytes[count-3], bytes[count-4]};
      frame.fcs_ok = frame.fcs == frame.crc();
      if (!frame.fcs_ok)
        flag(frame, $sformatf("bad FCS %08x, expected %08x", frame.fcs, frame.crc()));
      if (count < min_length) flag(frame, $sformatf("runt of %0d bytes", count));
    end
    frame.end_time = $realtime;
    publish(frame);
  endfunction
endclass
