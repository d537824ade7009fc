// ============================================================================
// lq_gate_win_formal.v : proof harness of the gate windows
// ============================================================================

module lq_gate_win_formal (
    input wire        clk,
    input wire        rst_n,
    input wire        clear,
    input wire [63:0] now,
    input wire        seg_valid,
    input wire [63:0] seg_start,
    input wire [63:0] seg_end,
    input wire [ 1:0] seg_mask,
    input wire        seg_brk
);

  localparam integer CLASSES = 2;
  localparam [63:0] PIECE = 64'd512;
  localparam [1:0] GROW_CUR = 2'd1;
  localparam [1:0] GROW_NXT = 2'd2;

  wire         seg_take;
  wire [  7:0] cur_valid;
  wire [511:0] cur_open;
  wire [511:0] cur_close;
  wire [  7:0] nxt_valid;
  wire [511:0] nxt_open;
  wire [511:0] nxt_close;
  wire [  7:0] cur_state;

  // Segments name two classes only
  lq_gate_win #(
      .CLASSES(CLASSES)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .now      (now),
      .seg_valid(seg_valid),
      .seg_start(seg_start),
      .seg_end  (seg_end),
      .seg_mask ({6'd0, seg_mask}),
      .seg_brk  (seg_brk),
      .seg_take (seg_take),
      .cur_valid(cur_valid),
      .cur_open (cur_open),
      .cur_close(cur_close),
      .nxt_valid(nxt_valid),
      .nxt_open (nxt_open),
      .nxt_close(nxt_close),
      .cur_state(cur_state)
  );

  // The point of time that the proof follows
  (* anyconst *) reg [63:0] point;

  // The schedule count is taken to stay below 2^63 ns (year 2262 in PTP
  // time), so that times compare as plain numbers
  localparam [63:0] TIME_END = 64'h8000_0000_0000_0000;

  function automatic inside;
    input [63:0] a;
    input [63:0] from;
    input [63:0] to;
    begin
      inside = (from <= a) && (a < to);
    end
  endfunction

  // ==========================================================================
  // Segment stream
  // ==========================================================================
  reg         started_q;
  reg         wait_q;
  reg  [63:0] wait_start_q;
  reg  [63:0] wait_end_q;
  reg  [ 1:0] wait_mask_q;
  reg         wait_brk_q;
  reg         have_end_q;
  reg  [63:0] scan_end_q;
  reg         point_seen_q;
  reg  [ 1:0] point_mask_q;

  initial started_q = 1'b0;

  wire        take = rst_n && !clear && seg_valid && seg_take;

  always @(posedge clk) begin
    started_q    <= 1'b1;
    wait_q       <= rst_n && !clear && seg_valid && !seg_take;
    wait_start_q <= seg_start;
    wait_end_q   <= seg_end;
    wait_mask_q  <= seg_mask;
    wait_brk_q   <= seg_brk;
    if (!rst_n || clear) begin
      have_end_q   <= 1'b0;
      point_seen_q <= 1'b0;
    end else if (take) begin
      have_end_q <= 1'b1;
      scan_end_q <= seg_end;
      if (inside(point, seg_start, seg_end)) begin
        point_seen_q <= 1'b1;
        point_mask_q <= seg_mask;
      end
    end
  end

  // The walker holds a segment until it is taken, emits pieces of 1 to
  // PIECE ns (proven in lq_gate_walk.sby), and each piece starts where the
  // last one ended until a time step clears the windows.
  always @(*) begin
    if (!started_q) begin
      assume (!rst_n);
    end
    if (wait_q && !clear) begin
      assume (seg_valid && seg_start == wait_start_q && seg_end == wait_end_q &&
              seg_mask == wait_mask_q && seg_brk == wait_brk_q);
    end
    if (seg_valid) begin
      assume (seg_start < seg_end && seg_end < TIME_END && seg_end - seg_start <= PIECE);
    end
    if (seg_valid && have_end_q) begin
      assume (seg_start == scan_end_q);
    end
  end

  // ==========================================================================
  // Windows
  // ==========================================================================
  // Driven by the proof script from the flattened builder
  wire [1:0] grow0;
  wire [1:0] grow1;

  genvar c;
  generate
    for (c = 0; c < CLASSES; c = c + 1) begin : g_class
      wire        cv = cur_valid[c];
      wire [63:0] co = cur_open[c*64+:64];
      wire [63:0] cc = cur_close[c*64+:64];
      wire        nv = nxt_valid[c];
      wire [63:0] no = nxt_open[c*64+:64];
      wire [63:0] nc = nxt_close[c*64+:64];
      // compared in place, because an alias would lose the driver
      wire        grow_cur = ((c == 0) ? grow0 : grow1) == GROW_CUR;
      wire        grow_nxt = ((c == 0) ? grow0 : grow1) == GROW_NXT;
      wire        grow_bad = ((c == 0) ? grow0 : grow1) == 2'd3;

      always @(*) begin
        if (started_q && rst_n) begin
          // a window covers only time in which its gate is open
          if (cv && inside(point, co, cc)) assert (point_seen_q && point_mask_q[c]);
          if (nv && inside(point, no, nc)) assert (point_seen_q && point_mask_q[c]);

          // windows are not empty, and the next one follows the current one
          if (cv) assert (co < cc);
          if (nv) assert (no < nc && cv && cc <= no);

          // shape of the windows against the scanned range
          if (cv) assert (have_end_q && cc <= scan_end_q);
          if (nv) assert (nc <= scan_end_q);
          if (grow_cur) assert (cv && cc == scan_end_q);
          if (grow_nxt) assert (nv && nc == scan_end_q);
          assert (!grow_bad);
        end
      end
    end
  endgenerate

  // Reachability
  always @(*) begin
    if (started_q && rst_n) begin
      cover (cur_valid[0] && nxt_valid[0] && inside(point, nxt_open[63:0], nxt_close[63:0]));
      cover (cur_valid[1] && inside(point, cur_open[127:64], cur_close[127:64]) &&
             cur_close[127:64] > cur_open[127:64] + 64'd1024);
    end
  end

endmodule
