// ============================================================================
// lq_clock_gen.sv : drifting clock with random phase and offset
// ============================================================================
`timescale 1ns / 1fs

// The offset starts anywhere in +-limit_ppm and then wanders by a random walk
// (DRIFT 1) or a triangular sweep (DRIFT 2), reflected at the limits. Edges
// are placed on an absolute time line, so rounding to 1 fs never accumulates.
// The draws come from a private xorshift generator seeded by SEED, so every
// simulator gives the same edges. +lq_clock_seed=N mixes N into every seed,
// so that a test can draw other phases and offsets.
module lq_clock_gen #(
    parameter real PERIOD_NS  = 8.0,
    parameter int  SEED       = 1,
    parameter real LIMIT_PPM  = 100.0,
    parameter int  DRIFT      = 1,
    parameter real STEP_PPM   = 1.0,
    parameter int  STEP_EDGES = 1000
) (
    output logic clk
);
  longint unsigned state;
  real             limit_ppm;
  real             offset_ppm;
  real             step_ppm;
  int              drift;
  real             next_edge;
  longint unsigned edges;
  real             sweep_direction;
  int unsigned     salt;

  function automatic real uniform();
    state = state ^ (state << 13);
    state = state ^ (state >> 7);
    state = state ^ (state << 17);
    return real'(state >> 11) / 9007199254740992.0;
  endfunction

  function automatic real reflect(real value);
    if (value > limit_ppm) begin
      sweep_direction = -1.0;
      return 2.0 * limit_ppm - value;
    end
    if (value < -limit_ppm) begin
      sweep_direction = 1.0;
      return -2.0 * limit_ppm - value;
    end
    return value;
  endfunction

  // Fixes the offset, for tests that need a clock at a limit.
  function automatic void set_offset(real ppm, int drift_mode = 0);
    offset_ppm = ppm;
    drift      = drift_mode;
  endfunction

  function automatic real period_ns();
    return PERIOD_NS * (1.0 + offset_ppm * 1.0e-6);
  endfunction

  initial begin
    state = 64'h9E37_79B9_7F4A_7C15 ^ (longint'(SEED) * 64'hBF58_476D_1CE4_E5B9);
    if ($value$plusargs("lq_clock_seed=%d", salt)) state ^= longint'(salt) * 64'h94D0_49BB_1331_11EB;
    if (state == 0) state = 1;
    limit_ppm       = LIMIT_PPM;
    step_ppm        = STEP_PPM;
    drift           = DRIFT;
    sweep_direction = 1.0;
    offset_ppm      = (2.0 * uniform() - 1.0) * limit_ppm;
    next_edge       = uniform() * PERIOD_NS;
    edges           = 0;
    clk             = 1'b0;
    forever begin
      next_edge += period_ns() / 2.0;
      #(next_edge - $realtime) clk = ~clk;
      if (clk) begin
        edges++;
        if (drift != 0 && edges % STEP_EDGES == 0) begin
          if (drift == 1) offset_ppm = reflect(offset_ppm + (2.0 * uniform() - 1.0) * step_ppm);
          else offset_ppm = reflect(offset_ppm + sweep_direction * step_ppm);
        end
      end
    end
  end
endmodule
