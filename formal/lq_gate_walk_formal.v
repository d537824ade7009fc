// ============================================================================
// lq_gate_walk_formal.v : proof harness of the gate walker's segment pieces
// ============================================================================

module lq_gate_walk_formal (
    input wire        clk,
    input wire        rst_n,
    input wire [63:0] now,
    input wire [63:0] now_horizon,
    input wire        time_step,
    input wire [ 7:0] pend_len,
    input wire [63:0] pend_base,
    input wire [31:0] pend_cycle,
    input wire [31:0] pend_ext,
    input wire        ext_ok,
    input wire        change_ready,
    input wire [63:0] change_start,
    input wire        restart_ready,
    input wire [63:0] restart_time,
    input wire        freeze,
    input wire        cut,
    input wire [63:0] cut_offset,
    input wire        seg_take
);

  localparam integer PIECE_NS = 16;
  localparam [31:0] PIECE = PIECE_NS;

  localparam [2:0] C_RUN = 3'd2;
  localparam [2:0] C_EXT = 3'd6;

  wire        installed;
  wire        restart_taken;
  wire        walker_on;
  wire        drained;
  wire        adjustable;
  wire [63:0] cycle_start;
  wire [63:0] boundary;
  wire        walk_ok;
  wire [63:0] walk_pos;
  wire        underrun;
  wire        running;
  wire [ 7:0] oper_len;
  wire [63:0] oper_base;
  wire [31:0] oper_cycle;
  wire        oper_sel;
  wire [39:0] list_rdata;
  wire        seg_valid;
  wire [63:0] seg_start;
  wire [63:0] seg_end;
  wire [ 7:0] seg_mask;
  wire        seg_brk;

  lq_gate_walk #(
      .PIECE_NS(PIECE_NS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .now_horizon  (now_horizon),
      .time_step    (time_step),
      .pend_len     (pend_len),
      .pend_base    (pend_base),
      .pend_cycle   (pend_cycle),
      .pend_ext     (pend_ext),
      .ext_ok       (ext_ok),
      .change_ready (change_ready),
      .change_start (change_start),
      .restart_ready(restart_ready),
      .restart_time (restart_time),
      .freeze       (freeze),
      .cut          (cut),
      .cut_offset   (cut_offset),
      .installed    (installed),
      .restart_taken(restart_taken),
      .walker_on    (walker_on),
      .drained      (drained),
      .adjustable   (adjustable),
      .cycle_start  (cycle_start),
      .boundary     (boundary),
      .walk_ok      (walk_ok),
      .walk_pos     (walk_pos),
      .underrun     (underrun),
      .running      (running),
      .oper_len     (oper_len),
      .oper_base    (oper_base),
      .oper_cycle   (oper_cycle),
      .oper_sel     (oper_sel),
      .list_go      (1'b0),
      .list_bank    (1'b0),
      .list_we      (1'b0),
      .list_addr    (7'd0),
      .list_wdata   (40'd0),
      .list_rd_bank (1'b0),
      .list_rdata   (list_rdata),
      .seg_valid    (seg_valid),
      .seg_start    (seg_start),
      .seg_end      (seg_end),
      .seg_mask     (seg_mask),
      .seg_brk      (seg_brk),
      .seg_take     (seg_take && seg_valid)
  );

  // Starts in reset
  reg started_q;
  initial started_q = 1'b0;
  always @(posedge clk) started_q <= 1'b1;
  always @(*) begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // The sequencer cuts only a frozen walker (lq_gate_chk asserts it)
  always @(*) begin
    if (cut) begin
      assume (freeze);
    end
  end

  // ==========================================================================
  // Walker state
  // ==========================================================================
  // Driven by the proof script from the flattened walker
  wire [ 2:0] c_state;
  wire [31:0] st_off;
  wire [31:0] st_len;
  wire [31:0] room;
  wire [31:0] pos;
  wire [31:0] piece_end;
  wire [32:0] piece_lim;
  wire [31:0] split;
  wire        d_valid;
  wire [31:0] d_soff;
  wire [31:0] d_eoff;
  wire        e_valid;
  wire [63:0] e_start;
  wire [63:0] e_end;
  wire [ 2:0] gen;
  wire        head_valid;
  wire [ 2:0] head_gen;
  wire        head_last;
  wire [31:0] head_ivl;

  wire        in_cycle = (c_state == C_RUN) || (c_state == C_EXT);
  wire [31:0] emitted = pos - st_off;
  wire        head_fin = head_last || (head_ivl >= room);

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(posedge clk) begin
    if (started_q && rst_n) begin
      // every segment handed to the window builder is 1 to PIECE ns long
      assert (!seg_valid || ((seg_end - seg_start) != 64'd0 &&
                             (seg_end - seg_start) <= {32'd0, PIECE}));

      // the stages behind it
      assert (!e_valid || ((e_end - e_start) != 64'd0 && (e_end - e_start) <= {32'd0, PIECE}));
      assert (!d_valid || (d_eoff > d_soff && (d_eoff - d_soff) <= PIECE));

      // a walker that runs has had a list installed, so a step stops it
      assert (c_state == 3'd0 || running);

      // piece registers inside a cycle or an extension
      assert (room == st_len - st_off);
      assert (!in_cycle || piece_end == pos + PIECE);
      assert (!in_cycle || piece_lim == {1'b0, emitted} + {1'b0, PIECE});
      assert (!in_cycle || split == emitted);
      assert (!in_cycle || (st_off <= pos && pos <= st_len && st_len <= oper_cycle));

      // an entry split into pieces stays at the head and is longer than what
      // has been emitted
      assert (!(c_state == C_RUN && pos != st_off) || (head_valid && head_gen == gen &&
                                                      (head_fin ? (room >= emitted) :
                                                                  (head_ivl >= emitted))));
    end
  end

  // The properties are not vacuous: pieces of a split entry and extension
  // pieces reach the window builder
  always @(posedge clk) begin
    if (started_q && rst_n) begin
      cover (seg_valid && seg_take && c_state == C_RUN && pos != st_off);
      cover (seg_valid && seg_take && c_state == C_EXT);
    end
  end

endmodule
