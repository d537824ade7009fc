// ============================================================================
// lq_time_model.svh : reference model of the switch time base
// ============================================================================

typedef bit signed [127:0] lq_time_t;

// ============================================================================
// Span
// ============================================================================
// One stretch of the time base between two commands. Values are the PTP time
// as a linear count, (seconds x 10^9 + ns) x 2^32 plus the fraction, and an
// interval where the switch may have taken a command at any edge of a window.
class lq_time_span;
  longint   first;
  longint   sure;
  bit       separate;
  longint   ref_edge;
  lq_time_t ref_lo;
  lq_time_t ref_hi;
  lq_time_t addend;

  bit       slewing;
  longint   slew_edge;
  lq_time_t slew_total;
  lq_time_t slew_rate;
  longint   slew_end    = -1;

  function lq_time_span copy();
    lq_time_span other = new();
    other.first      = first;
    other.sure       = sure;
    other.separate   = separate;
    other.ref_edge   = ref_edge;
    other.ref_lo     = ref_lo;
    other.ref_hi     = ref_hi;
    other.addend     = addend;
    other.slewing    = slewing;
    other.slew_edge  = slew_edge;
    other.slew_total = slew_total;
    other.slew_rate  = slew_rate;
    other.slew_end   = slew_end;
    return other;
  endfunction

  // Copy with a finished slew folded into the reference time, as the start
  // of the next span.
  function lq_time_span settled();
    lq_time_span other = copy();
    if (slewing && slew_end >= 0) begin
      other.ref_lo += slew_total;
      other.ref_hi += slew_total;
      other.slewing = 0;
    end
    return other;
  endfunction

  function void value(longint cycle, output lq_time_t lo, output lq_time_t hi);
    lq_time_t advance = lq_time_t'(cycle - ref_edge) * addend;
    lq_time_t bound;
    lo = ref_lo + advance;
    hi = ref_hi + advance;
    if (!slewing || cycle <= slew_edge) return;

    // absorbed offset: towards the total, at most the rate per cycle
    if (slew_end >= 0 && cycle >= slew_end) begin
      lo += slew_total;
      hi += slew_total;
      return;
    end
    bound = lq_time_t'(cycle - slew_edge) * slew_rate;
    if (slew_total >= 0) hi += slew_total < bound ? slew_total : bound;
    else lo -= -slew_total < bound ? -slew_total : bound;
  endfunction
endclass

// ============================================================================
// Error statistics of one kind of stamp
// ============================================================================
class lq_time_stats;
  string       name;
  int unsigned count;
  real         lowest;
  real         highest;
  real         sum;
  real         sum_squares;
  real         limit;
  int unsigned failures;

  function new(string name, real limit);
    this.name  = name;
    this.limit = limit;
  endfunction

  function bit add(real error);
    if (count == 0 || error < lowest) lowest = error;
    if (count == 0 || error > highest) highest = error;
    sum += error;
    sum_squares += error * error;
    count++;
    if (error > limit || error < -limit) begin
      failures++;
      return 0;
    end
    return 1;
  endfunction

  function real worst();
    return -lowest > highest ? -lowest : highest;
  endfunction

  function string text();
    if (count == 0) return $sformatf("%s: no stamps", name);
    return $sformatf("%s: %0d stamps, error %0.3f to %0.3f ns, mean %0.3f, spread %0.3f, worst %0.3f, %0d beyond %0.3f",
                     name, count, lowest, highest, sum / count, highest - lowest, worst(), failures, limit);
  endfunction
endclass

// ============================================================================
// Time base model
// ============================================================================
// The model sees every core clock edge and every completed AXI4-Lite write.
// A set makes the time equal to its operand at the edge that completes the
// write of LQ_TIME_CMD. A step or set may be applied at any edge up to 40
// cycles later, and a stamp of an SFD shortly before the command may carry
// it already, so both values are accepted in that window. The PTP time is
// unknown until the first set. +lq_set_delay=N moves the edge at which a set
// takes its operand N edges later, to measure other readings of the set.
class lq_time_model;
  localparam int RING = 1 << 18;
  localparam longint COMMAND_CYCLES = 40;
  localparam longint STAMP_MARGIN = 64;
  localparam longint ADDEND_CYCLES = 64;
  localparam lq_time_t ONE_NS = lq_time_t'(1) << 32;
  localparam lq_time_t ONE_SECOND = lq_time_t'(64'd1_000_000_000) << 32;

  string             name;
  virtual lq_axil_if vif;
  realtime           edge_time      [RING];
  longint            edges;
  event              edge_counted;
  lq_time_span       spans          [$];

  // shadow of the time registers
  bit        [ 7:0]  addend_ns;
  bit        [31:0]  addend_frac;
  bit        [15:0]  set_sec_hi;
  bit        [31:0]  set_sec_lo;
  bit        [31:0]  set_ns;
  bit        [31:0]  slew_ns;
  bit        [15:0]  slew_rate;
  longint            command_edge   [4];
  int                set_delay;

  // register offsets
  int unsigned       unit;
  int unsigned       reg_addend_ns;
  int unsigned       reg_addend_frac;
  int unsigned       reg_cmd;
  int unsigned       reg_set_sec_hi;
  int unsigned       reg_set_sec_lo;
  int unsigned       reg_set_ns;
  int unsigned       reg_slew_ns;
  int unsigned       reg_slew_rate;

  // write in progress on the bus
  bit                aw_seen;
  bit                w_seen;
  bit        [15:0]  aw_address;
  bit        [31:0]  w_data;
  longint            aw_edge;
  longint            w_edge;

  function new(string name, virtual lq_axil_if vif);
    this.name       = name;
    this.vif        = vif;
    unit            = lq_regs::get("LQ_UNIT_TIME");
    reg_addend_ns   = lq_regs::get("LQ_TIME_ADDEND_NS");
    reg_addend_frac = lq_regs::get("LQ_TIME_ADDEND_FRAC");
    reg_cmd         = lq_regs::get("LQ_TIME_CMD");
    reg_set_sec_hi  = lq_regs::get("LQ_TIME_SET_SEC_HI");
    reg_set_sec_lo  = lq_regs::get("LQ_TIME_SET_SEC_LO");
    reg_set_ns      = lq_regs::get("LQ_TIME_SET_NS");
    reg_slew_ns     = lq_regs::get("LQ_TIME_SLEW_NS");
    reg_slew_rate   = lq_regs::get("LQ_TIME_SLEW_RATE");
    void'($value$plusargs("lq_set_delay=%d", set_delay));
    reset();
  endfunction

  // Register reset values of the specification, time unknown.
  function void reset();
    addend_ns   = 8'd3;
    addend_frac = 32'h00C4_CE08;
    set_sec_hi  = 0;
    set_sec_lo  = 0;
    set_ns      = 0;
    slew_ns     = 0;
    slew_rate   = 0;
    spans.delete();
    foreach (command_edge[i]) command_edge[i] = -1;
  endfunction

  function lq_time_t addend();
    return (lq_time_t'(addend_ns) << 32) | lq_time_t'(addend_frac);
  endfunction

  function bit anchored();
    return spans.size() != 0;
  endfunction

  // ==========================================================================
  // Edges and writes
  // ==========================================================================
  task run();
    forever begin
      @(posedge vif.clk);
      edges++;
      edge_time[edges%RING] = $realtime;
      -> edge_counted;
      if (vif.rst_n !== 1'b1) begin
        if (anchored()) lq_tb_log::note(name, "core reset, the time is unknown until the next set");
        reset();
        aw_seen = 0;
        w_seen  = 0;
        continue;
      end
      if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
        aw_seen    = 1;
        aw_address = vif.awaddr;
        aw_edge    = edges;
      end
      if (vif.wvalid === 1'b1 && vif.wready === 1'b1) begin
        w_seen = 1;
        w_data = vif.wdata;
        w_edge = edges;
      end
      if (aw_seen && w_seen) begin
        aw_seen = 0;
        w_seen  = 0;
        write(aw_address, w_data, aw_edge > w_edge ? aw_edge : w_edge);
      end
    end
  endtask

  function void write(bit [15:0] address, bit [31:0] data, longint cycle);
    int unsigned offset;
    if ((address & 16'hF000) != unit) return;
    offset = address & 16'h0FFF;
    if (offset == reg_addend_ns) begin
      addend_ns = data[7:0];
      change_addend(cycle);
    end else if (offset == reg_addend_frac) begin
      addend_frac = data;
      change_addend(cycle);
    end else if (offset == reg_set_sec_hi) set_sec_hi = data[15:0];
    else if (offset == reg_set_sec_lo) set_sec_lo = data;
    else if (offset == reg_set_ns) set_ns = data;
    else if (offset == reg_slew_ns) slew_ns = data;
    else if (offset == reg_slew_rate) slew_rate = data[15:0];
    else if (offset == reg_cmd) begin
      for (int bit_index = 0; bit_index < 4; bit_index++) if (data[bit_index]) command_edge[bit_index] = cycle;
      if (data[2]) set(cycle);
      else if (data[1]) step(cycle);
      if (data[3]) slew(cycle);
    end
  endfunction

  function lq_time_span latest();
    return spans[$];
  endfunction

  // The new addend takes over at an unknown edge of a window, which leaves
  // the time uncertain by the window times the change.
  function void change_addend(longint cycle);
    lq_time_span span;
    lq_time_t    old_lo;
    lq_time_t    old_hi;
    lq_time_t    end_lo;
    lq_time_t    end_hi;
    lq_time_t    late_lo;
    lq_time_t    late_hi;
    if (!anchored()) return;
    latest().value(cycle, old_lo, old_hi);
    latest().value(cycle + ADDEND_CYCLES, end_lo, end_hi);
    span          = latest().settled();
    span.first    = cycle;
    span.sure     = cycle + ADDEND_CYCLES;
    span.separate = 0;
    span.addend   = addend();
    span.ref_edge = cycle + ADDEND_CYCLES;
    late_lo       = old_lo + lq_time_t'(ADDEND_CYCLES) * span.addend;
    late_hi       = old_hi + lq_time_t'(ADDEND_CYCLES) * span.addend;
    span.ref_lo   = late_lo < end_lo ? late_lo : end_lo;
    span.ref_hi   = late_hi > end_hi ? late_hi : end_hi;
    spans.push_back(span);
  endfunction

  function lq_time_t operand();
    return (lq_time_t'({set_sec_hi, set_sec_lo}) * lq_time_t'(64'd1_000_000_000) + lq_time_t'(set_ns[29:0])) << 32;
  endfunction

  // The time after a set equals the operand, fraction zero.
  function void set(longint cycle);
    lq_time_span span = new();
    span.first    = cycle - STAMP_MARGIN;
    span.sure     = cycle + COMMAND_CYCLES + 1;
    span.separate = 1;
    span.ref_edge = cycle + set_delay;
    span.ref_lo   = operand();
    span.ref_hi   = operand();
    span.addend   = addend();
    spans.push_back(span);
  endfunction

  function void step(longint cycle);
    lq_time_span span;
    lq_time_t    offset = operand();
    if (!anchored()) return;
    if (set_ns[31]) offset = -offset;
    span          = latest().settled();
    span.first    = cycle - STAMP_MARGIN;
    span.sure     = cycle + COMMAND_CYCLES + 1;
    span.separate = 1;
    span.ref_lo += offset;
    span.ref_hi += offset;
    spans.push_back(span);
  endfunction

  function void slew(longint cycle);
    lq_time_span span;
    if (!anchored()) return;
    span            = latest().settled();
    span.first      = cycle;
    span.sure       = cycle;
    span.separate   = 0;
    span.slewing    = 1;
    span.slew_edge  = cycle;
    span.slew_total = lq_time_t'(signed'(slew_ns)) << 32;
    span.slew_rate  = lq_time_t'(slew_rate);
    span.slew_end   = -1;
    spans.push_back(span);
  endfunction

  // The slew is over by this edge, as the switch has reported.
  function void slew_finished(longint cycle);
    lq_time_span span;
    if (!anchored() || !latest().slewing) return;
    span          = latest().copy();
    span.slew_end = cycle;
    span.first    = cycle;
    span.sure     = cycle;
    spans.push_back(span);
  endfunction

  // ==========================================================================
  // Values
  // ==========================================================================
  // Latest edge at or before the instant.
  function longint locate(realtime instant);
    longint low = edges - RING + 2;
    longint high = edges;
    if (low < 1) low = 1;
    if (instant < edge_time[low%RING]) return -1;
    while (low < high) begin
      longint middle = (low + high + 1) / 2;
      if (edge_time[middle%RING] <= instant) low = middle;
      else high = middle - 1;
    end
    return low;
  endfunction

  // Candidate intervals of the time at an edge, or 0 when the time is unknown.
  function bit at_edge(longint cycle, output lq_time_t lo[$], output lq_time_t hi[$]);
    bit merge = 0;
    lo.delete();
    hi.delete();
    for (int index = spans.size() - 1; index >= 0; index--) begin
      lq_time_t span_lo;
      lq_time_t span_hi;
      if (spans[index].first > cycle) continue;
      spans[index].value(cycle, span_lo, span_hi);
      if (merge) begin
        if (span_lo < lo[$]) lo[$] = span_lo;
        if (span_hi > hi[$]) hi[$] = span_hi;
      end else begin
        lo.push_back(span_lo);
        hi.push_back(span_hi);
      end
      if (cycle >= spans[index].sure) return 1;
      merge = !spans[index].separate;
    end
    return 0;
  endfunction

  // Candidate intervals at an instant, between the values of the two edges
  // around it.
  function bit at_instant(realtime instant, output lq_time_t lo[$], output lq_time_t hi[$]);
    longint   cycle = locate(instant);
    lq_time_t next_lo[$];
    lq_time_t next_hi[$];
    realtime  period;
    real      phase;
    if (cycle < 0 || cycle >= edges) return 0;
    if (!at_edge(cycle, lo, hi) || !at_edge(cycle + 1, next_lo, next_hi)) return 0;
    if (next_lo.size() != lo.size()) return 0;
    period = edge_time[(cycle+1)%RING] - edge_time[cycle%RING];
    phase  = (instant - edge_time[cycle%RING]) / period;
    foreach (lo[i]) begin
      lo[i] += lq_time_t'(longint'(phase * real'(longint'(next_lo[i] - lo[i]))));
      hi[i] += lq_time_t'(longint'(phase * real'(longint'(next_hi[i] - hi[i]))));
    end
    return 1;
  endfunction

  static function real to_ns(lq_time_t value);
    if (value > (lq_time_t'(1) << 62) || value < -(lq_time_t'(1) << 62)) return value > 0 ? 1.0e9 : -1.0e9;
    return real'(longint'(value)) / 4294967296.0;
  endfunction

  // Linear count of a stamp whose seconds hold only their low bits, placed in
  // the second nearest to the reference.
  static function lq_time_t stamp_value(lq_time_t reference, bit [47:0] seconds, int second_bits, bit [29:0] ns);
    lq_time_t span = lq_time_t'(1) << second_bits;
    lq_time_t reference_seconds = reference / ONE_SECOND;
    lq_time_t low = lq_time_t'(seconds) & (span - 1);
    lq_time_t best = 0;
    lq_time_t best_distance = -1;
    lq_time_t base = reference_seconds - (reference_seconds & (span - 1)) + low;
    for (int shift = -1; shift <= 1; shift++) begin
      lq_time_t candidate = ((base + shift * span) * lq_time_t'(64'd1_000_000_000) + lq_time_t'(ns)) << 32;
      lq_time_t distance = candidate > reference ? candidate - reference : reference - candidate;
      if (best_distance < 0 || distance < best_distance) begin
        best          = candidate;
        best_distance = distance;
      end
    end
    return best;
  endfunction

  // Error of a stamp in ns against the true time at the instant: zero inside
  // an interval, else the distance to the nearest end of the nearest
  // candidate. Returns 0 when the model has no value there.
  function bit stamp_error(realtime instant, bit [47:0] seconds, int second_bits, bit [29:0] ns, output real error);
    lq_time_t lo[$];
    lq_time_t hi[$];
    real      best;
    if (!at_instant(instant, lo, hi)) return 0;
    foreach (lo[i]) begin
      lq_time_t stamp = stamp_value(lo[i], seconds, second_bits, ns);
      real      distance = 0.0;
      if (stamp < lo[i]) distance = to_ns(stamp - lo[i]);
      else if (stamp > hi[i]) distance = to_ns(stamp - hi[i]);
      if (i == 0 || (distance < 0 ? -distance : distance) < (best < 0 ? -best : best)) best = distance;
    end
    error = best;
    return 1;
  endfunction

  // Seconds and ns of the time at an edge (lower end of the first candidate).
  function bit split_at_edge(longint cycle, output bit [47:0] seconds, output lq_time_t into_second);
    lq_time_t lo[$];
    lq_time_t hi[$];
    if (!at_edge(cycle, lo, hi)) return 0;
    seconds = 48'(lo[0] / ONE_SECOND);
    into_second  = lo[0] % ONE_SECOND;
    return 1;
  endfunction

  // The model is certain at the edge (no command window open).
  function bit certain(longint cycle);
    lq_time_t lo[$];
    lq_time_t hi[$];
    if (!at_edge(cycle, lo, hi)) return 0;
    return lo.size() == 1 && hi[0] - lo[0] < ONE_NS;
  endfunction

  function realtime time_of_edge(longint cycle);
    return edge_time[cycle%RING];
  endfunction
endclass
