// ============================================================================
// lq_frame.svh : one Ethernet frame with stimulus knobs and record
// ============================================================================

class lq_frame;
  string               name;
  string               flags;
  byte unsigned        data         [$];

  // stimulus knobs, data excludes the FCS
  bit                  bad_fcs;
  int                  error_at          = -1;
  int                  cut_at            = -1;
  int                  preamble_len      = 7;
  bit                  bad_preamble;
  bit                  no_sfd;
  int                  gap               = -1;
  bit           [63:0] tuser;

  // decode expected by the generator
  int                  vid               = -1;
  int                  pcp               = -1;
  int                  outer_vid         = -1;
  int                  outer_pcp         = -1;
  int                  ptp_type          = -1;
  int                  ptp_seq           = -1;

  // record filled by the model that sent or received the frame
  int                  port              = -1;
  int                  index             = -1;
  realtime             start_time        = -1;
  realtime             sfd_edge          = -1;
  int                  sfd_lane;
  realtime             sfd_time          = -1;
  realtime             end_time          = -1;
  int                  gap_before        = -1;
  int unsigned         fcs;
  bit                  fcs_ok;
  string               errors;

  function new(string name = "frame");
    this.name = name;
  endfunction

  function int length();
    return data.size();
  endfunction

  function int wire_length();
    return data.size() + 4;
  endfunction

  function int unsigned crc();
    int unsigned value = 0;
    foreach (data[i]) value = lq_crc32_byte(value, data[i]);
    return value;
  endfunction

  // Errors a receiving MAC must detect in this frame.
  function bit corrupt();
    return bad_fcs || error_at >= 0 || cut_at >= 0 || bad_preamble || no_sfd;
  endfunction

  function lq_frame copy();
    lq_frame other = new(name);
    other.flags        = flags;
    other.data         = data;
    other.bad_fcs      = bad_fcs;
    other.error_at     = error_at;
    other.cut_at       = cut_at;
    other.preamble_len = preamble_len;
    other.bad_preamble = bad_preamble;
    other.no_sfd       = no_sfd;
    other.gap          = gap;
    other.tuser        = tuser;
    other.vid          = vid;
    other.pcp          = pcp;
    other.outer_vid    = outer_vid;
    other.outer_pcp    = outer_pcp;
    other.ptp_type     = ptp_type;
    other.ptp_seq      = ptp_seq;
    return other;
  endfunction

  function bit same_data(lq_frame other);
    if (other.data.size() != data.size()) return 0;
    foreach (data[i]) if (data[i] != other.data[i]) return 0;
    return 1;
  endfunction

  // First differing byte, or -1.
  function int first_difference(lq_frame other);
    int limit = data.size() < other.data.size() ? data.size() : other.data.size();
    for (int i = 0; i < limit; i++) if (data[i] != other.data[i]) return i;
    return data.size() == other.data.size() ? -1 : limit;
  endfunction

  function string hex();
    string text = "";
    foreach (data[i]) text = {text, $sformatf("%02x", data[i])};
    return text;
  endfunction

  function string describe();
    return $sformatf(
        "%s port %0d #%0d len %0d sfd %0.6f ns%s",
        name,
        port,
        index,
        data.size(),
        sfd_time,
        errors == "" ? "" : {" errors: ", errors}
    );
  endfunction

  function void add_error(string text);
    errors = errors == "" ? text : {errors, ", ", text};
  endfunction

  // Destination and source MAC, EtherType and a random payload.
  static function lq_frame build(int length, bit [47:0] destination = 48'h02_00_00_00_00_01,
                                 bit [47:0] source = 48'h02_00_00_00_00_02,
                                 bit [15:0] ethertype = 16'h88B5);
    lq_frame frame = new("built");
    for (int i = 5; i >= 0; i--) frame.data.push_back(destination[8*i+:8]);
    for (int i = 5; i >= 0; i--) frame.data.push_back(source[8*i+:8]);
    frame.data.push_back(ethertype[15:8]);
    frame.data.push_back(ethertype[7:0]);
    while (frame.data.size() < length) frame.data.push_back(8'($urandom));
    return frame;
  endfunction
endclass
