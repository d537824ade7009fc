// ============================================================================
// lq_pcap_writer.svh : egress frames into a nanosecond pcap file
// ============================================================================

class lq_pcap_writer;
  string path;
  int    handle = -1;
  int    frames;

  function new(string path);
    this.path = path;
    handle    = lq_pcap_open(path);
    if (handle < 0) lq_tb_log::error("lq_pcap_writer", {"cannot create ", path});
  endfunction

  // Frame bytes without FCS, stamped with the SFD instant.
  function void write(lq_frame frame);
    if (handle < 0) return;
    foreach (frame.data[i]) lq_pcap_byte(handle, frame.data[i]);
    lq_pcap_commit(handle, longint'(frame.sfd_time < 0 ? $realtime : frame.sfd_time));
    frames++;
  endfunction

  function void close();
    if (handle >= 0) lq_pcap_close(handle);
    handle = -1;
  endfunction
endclass
