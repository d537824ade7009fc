// ============================================================================
// lq_gate_model.svh : behavioral gate list model with switchovers
// ============================================================================

class lq_gate_list;
  int                len;
  bit          [7:0] mask  [128];
  int unsigned       ivl   [128];
  longint            base;
  int unsigned       cycle;
  int unsigned       ext;

  function lq_gate_list copy();
    lq_gate_list l = new();
    l.len   = len;
    l.mask  = mask;
    l.ivl   = ivl;
    l.base  = base;
    l.cycle = cycle;
    l.ext   = ext;
    return l;
  endfunction
endclass

// One stretch of time run by one list, from its first cycle start to the
// next switchover
class lq_gate_epoch;
  lq_gate_list list;
  longint      start;
  longint      stop;
  bit          has_stop;
  longint      ext_from;
  bit          has_ext;
endclass

class lq_gate_model;
  lq_gate_epoch epochs[$];
  int unsigned extensions;
  int unsigned truncations;

  function void clear();
    epochs.delete();
  endfunction

  // First cycle start of a list at or after t
  static function longint first_start(longint base, int unsigned cycle, longint t);
    longint n;
    if (base >= t) return base;
    n = (t - base + cycle - 1) / cycle;
    return base + n * cycle;
  endfunction

  // New list from time s; the running epoch ends there, with the IEEE
  // 802.1Qbv extension of its last cycle where that cycle would be short.
  // An old cycle start before ext_floor, or any after a step, is cut instead.
  function void add(lq_gate_list l, longint s, longint ext_floor = 0, bit ext_allowed = 1);
    lq_gate_epoch e = new();
    e.list  = l;
    e.start = s;
    if (epochs.size() > 0) begin
      lq_gate_epoch p = epochs[$];
      longint b;
      p.stop     = s;
      p.has_stop = 1;
      if (s > p.start) begin
        b = p.start + ((s - p.start) / p.list.cycle) * p.list.cycle;
        if (s > b && (s - b) < p.list.ext && b > p.start && ext_allowed && b >= ext_floor) begin
          p.has_ext  = 1;
          p.ext_from = b;
          extensions++;
        end else if (s > b) begin
          truncations++;
        end
      end
    end
    epochs.push_back(e);
  endfunction

  // A change replaced before it took effect: its epoch goes, and the epoch
  // before it runs on as if the change had never been asked for
  function void replace_last();
    lq_gate_epoch p;
    void'(epochs.pop_back());
    if (epochs.size() == 0) return;
    p          = epochs[$];
    p.has_stop = 0;
    p.has_ext  = 0;
  endfunction

  function lq_gate_epoch find(longint t);
    for (int i = epochs.size() - 1; i >= 0; i--) begin
      if (epochs[i].start <= t && (!epochs[i].has_stop || t < epochs[i].stop)) return epochs[i];
    end
    return null;
  endfunction

  static function bit [7:0] cycle_state(lq_gate_epoch e, longint t);
    longint k, off, acc;
    k   = (t - e.start) / e.list.cycle;
    off = t - e.start - k * e.list.cycle;
    acc = 0;
    for (int i = 0; i < e.list.len; i++) begin
      if (i == e.list.len - 1 || off < acc + e.list.ivl[i]) return e.list.mask[i];
      acc += e.list.ivl[i];
    end
    return 8'h00;
  endfunction

  function bit [7:0] state_at(longint t);
    lq_gate_epoch e = find(t);
    if (e == null) return 8'h00;
    if (e.has_ext && t >= e.ext_from) return cycle_state(e, e.ext_from - 1);
    return cycle_state(e, t);
  endfunction

  // End of the constant stretch holding t
  function longint piece_end(longint t);
    lq_gate_epoch e = find(t);
    longint best, k, cs, acc;
    best = 64'h7FFF_FFFF_FFFF_FFFF;
    if (e == null) begin
      foreach (epochs[i]) if (epochs[i].start > t && epochs[i].start < best) best = epochs[i].start;
      return best;
    end
    if (e.has_stop) best = e.stop;
    if (e.has_ext && t >= e.ext_from) return best;
    if (e.has_ext && e.ext_from < best) best = e.ext_from;
    k  = (t - e.start) / e.list.cycle;
    cs = e.start + k * e.list.cycle;
    if (cs + e.list.cycle < best) best = cs + e.list.cycle;
    acc = cs;
    for (int i = 0; i < e.list.len - 1; i++) begin
      acc += e.list.ivl[i];
      if (acc > t) begin
        if (acc < best) best = acc;
        break;
      end
    end
    return best;
  endfunction

  // Class c holds value v over [a, b)
  function bit holds(int c, bit v, longint a, longint b);
    longint t = a;
    int guard = 0;
    while (t < b) begin
      if (state_at(t) [c] != v) return 0;
      t = piece_end(t);
      guard++;
      if (guard > 200000) return 0;
    end
    return 1;
  endfunction

  function void dump();
    foreach (epochs[i]) begin
      lq_gate_epoch e = epochs[i];
      string txt;
      txt = $sformatf(
          "epoch %0d start %0d stop %0d/%0b ext %0d/%0b cycle %0d ext %0d len %0d:",
          i,
          e.start,
          e.stop,
          e.has_stop,
          e.ext_from,
          e.has_ext,
          e.list.cycle,
          e.list.ext,
          e.list.len
      );
      for (int k = 0; k < e.list.len; k++)
      txt = {txt, $sformatf(" %02h/%0d", e.list.mask[k], e.list.ivl[k])};
      $display("%s", txt);
    end
  endfunction

  function bit is_boundary(longint t);
    foreach (epochs[i]) begin
      if (epochs[i].start == t) return 1;
      if (epochs[i].has_stop && epochs[i].stop == t) return 1;
    end
    return 0;
  endfunction
endclass
