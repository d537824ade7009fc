// ============================================================================
// lq_random.svh : draws that repeat on every simulator
// ============================================================================

// Each user keeps a stream of its own, seeded from its name and the test
// seed, so the draws depend neither on the simulator's generator nor on the
// order in which processes draw. A model without a stream draws from the
// simulator's generator, as before.
class lq_random;
  longint unsigned state;

  function new(string name, int seed);
    state = 64'hCBF2_9CE4_8422_2325;
    foreach (name[i]) state = (state ^ longint'(name[i])) * 64'h0000_0100_0000_01B3;
    state ^= longint'(seed) * 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 1;
  endfunction

  function int unsigned next();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state[63:32];
  endfunction

  // low to high, both included
  function int unsigned range(int unsigned low, int unsigned high);
    longint unsigned span;
    if (high < low) begin
      int unsigned swap = low;
      low  = high;
      high = swap;
    end
    span = longint'(high) - longint'(low) + 1;
    return low + int'(longint'(next()) % span);
  endfunction

  // From the stream, or from the simulator without one
  static function int unsigned pick(lq_random source, int unsigned low, int unsigned high);
    if (source == null) return $urandom_range(high, low);
    return source.range(low, high);
  endfunction

  static function int unsigned word(lq_random source);
    if (source == null) return $urandom;
    return source.next();
  endfunction
endclass
