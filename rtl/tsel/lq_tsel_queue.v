// ============================================================================
// lq_tsel_queue.v : window lead and fit check of one queue head
// ============================================================================

module lq_tsel_queue #(
    parameter [ 1:0] KIND       = 2'd0,
    parameter [15:0] WRITE_WAIT = 16'd127
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [63:0] time_sched,
    input  wire        head_valid,
    input  wire [10:0] head_elen,
    input  wire [10:0] head_desc,
    input  wire        head_pending,
    input  wire        win_valid,
    input  wire [63:0] win_open,
    input  wire [63:0] win_close,
    input  wire        next_valid,
    input  wire [63:0] next_open,
    input  wire [63:0] next_close,
    input  wire [31:0] lead,
    input  wire [31:0] base_rel,
    input  wire [31:0] present_rel,
    input  wire [31:0] present_max_rel,
    input  wire        shaper_ok,
    output wire        elig,
    output wire [10:0] desc,
    output wire        hold,
    output wire [31:0] fit_rel,
    output wire [15:0] occ,
    output wire        unwritten
);

  `include "lq_defs.vh"

  // ==========================================================================
  // Per-kind constants
  // ==========================================================================
  // Occupancy is units x ns-per-unit in 16 fractional bits, rounded up. A
  // unit is a byte on a MAC port and a chunk on the host port. 8.0016 and
  // 0.80016 ns are 8 and 0.8 ns at +200 ppm, and XGMII adds 3 bytes of DIC.
  // The overhead and the round-up are folded into one constant so that the
  // head path is a multiply and an add. The margin is 200 ppm because a
  // transmit clock 100 ppm slow and a core clock 100 ppm fast make the wire
  // that much longer in the schedule count, and the plan after a stamp is
  // sound only while it is never shorter.
  //
  // The host port reads one chunk in its one read slot per calendar turn,
  // so a frame holds the port for a turn of 42 core cycles per chunk, and
  // the next frame's first chunk is read a turn after the last one. The
  // constant is a turn at the reset addend (3.003003 ns per cycle). A tag
  // removal makes the stored frame 4 bytes longer than ELEN, so the chunk
  // count is taken from ELEN + 4.
  localparam [23:0] NS_PER_UNIT = (KIND == LQ_KIND_1G) ? 24'd524393 :
                                  (KIND == LQ_KIND_10G) ? 24'd52440 : 24'd8265802;
  localparam [11:0] OVERHEAD = (KIND == LQ_KIND_1G) ? 12'd24 :
                               (KIND == LQ_KIND_10G) ? 12'd27 : 12'd0;
  localparam [31:0] OCC_ADD = {20'd0, OVERHEAD} * {8'd0, NS_PER_UNIT} + 32'd65535;
  localparam [31:0] REL_MAX = 32'h7FFF_FFFF;

  localparam [32:0] OCC_LATE_ADD = {1'b0, OCC_ADD} + {1'b0, WRITE_WAIT, 16'd0};

  // ==========================================================================
  // Window path, independent of the head
  // ==========================================================================
  // Both windows of the class run through three stages against the time of
  // stage 1: distances, clamp and lead, start and room. The head's occupancy
  // is registered once and compared with the room in the choice cycle, so a
  // new head can be chosen in the cycle after it appears.
  wire [31:0] room_start                                               [0:1];
  wire [32:0] room_open                                                [0:1];
  wire [32:0] room_base                                                [0:1];
  wire [ 1:0] room_ok;
  wire [ 1:0] room_hold;
  wire [ 1:0] room_wait;
  wire [ 1:0] room_hold_late;
  wire [ 1:0] room_wait_late;
  wire [31:0] present_late_rel = present_max_rel + {16'd0, WRITE_WAIT};

  wire [63:0] in_open                                                  [0:1];
  wire [63:0] in_close                                                 [0:1];
  wire [ 1:0] in_valid = {next_valid, win_valid};

  assign in_open[0]  = win_open;
  assign in_open[1]  = next_open;
  assign in_close[0] = win_close;
  assign in_close[1] = next_close;

  genvar w;
  generate
    for (w = 0; w < 2; w = w + 1) begin : g_window
      reg  [63:0] w1_dopen;
      reg  [63:0] w1_dclose;
      reg         w1_valid;
      reg  [31:0] w2_open;
      reg  [31:0] w2_close;
      reg         w2_ok;
      reg  [31:0] w3_start;
      reg  [32:0] w3_room_open;
      reg  [32:0] w3_room_base;
      reg         w3_ok;
      reg         w3_hold;
      reg         w3_wait;
      reg         w3_hold_late;
      reg         w3_wait_late;

      wire        dopen_neg = w1_dopen[63];
      wire        dopen_big = !w1_dopen[63] && (w1_dopen[62:31] != 32'd0);
      wire        dclose_pos = !w1_dclose[63] && (w1_dclose != 64'd0);
      wire        dclose_big = !w1_dclose[63] && (w1_dclose[62:31] != 32'd0);
      wire        lead_ok = dopen_neg || (w1_dopen[62:32] == 31'd0 && w1_dopen[31:0] <= lead);
      wire [31:0] start = (w2_open > base_rel) ? w2_open : base_rel;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          w1_dopen     <= 64'd0;
          w1_dclose    <= 64'd0;
          w1_valid     <= 1'b0;
          w2_open      <= 32'd0;
          w2_close     <= 32'd0;
          w2_ok        <= 1'b0;
          w3_start     <= 32'd0;
          w3_room_open <= 33'd0;
          w3_room_base <= 33'd0;
          w3_ok        <= 1'b0;
          w3_hold      <= 1'b0;
          w3_wait      <= 1'b0;
          w3_hold_late <= 1'b0;
          w3_wait_late <= 1'b0;
        end else begin
          // stage 1
          w1_dopen     <= in_open[w] - time_sched;
          w1_dclose    <= in_close[w] - time_sched;
          w1_valid     <= in_valid[w];

          // stage 2: a far close saturates low, which can only refuse a frame
          w2_open      <= dopen_neg ? 32'd0 : (dopen_big ? REL_MAX : w1_dopen[31:0]);
          w2_close     <= dclose_pos ? (dclose_big ? REL_MAX : w1_dclose[31:0]) : 32'd0;
          w2_ok        <= w1_valid && lead_ok && dclose_pos;

          // Stage 3: room after the open and after the base, negative when
          // none. The room after the start is the smaller of the two, so
          // the choice compares the need with both and no subtract waits
          // for the start's compare.
          w3_start     <= start;
          w3_room_open <= {1'b0, w2_close} - {1'b0, w2_open};
          w3_room_base <= {1'b0, w2_close} - {1'b0, base_rel};
          w3_ok        <= w2_ok;
          w3_hold      <= (w2_open > present_max_rel);
          w3_wait      <= (w2_open > present_rel) && !(w2_open > present_max_rel);
          w3_hold_late <= (w2_open > present_late_rel);
          w3_wait_late <= (w2_open > present_rel) && !(w2_open > present_late_rel);
        end
      end

      assign room_start[w]     = w3_start;
      assign room_open[w]      = w3_room_open;
      assign room_base[w]      = w3_room_base;
      assign room_ok[w]        = w3_ok;
      assign room_hold[w]      = w3_hold;
      assign room_wait[w]      = w3_wait;
      assign room_hold_late[w] = w3_hold_late;
      assign room_wait_late[w] = w3_wait_late;
    end
  endgenerate

  // ==========================================================================
  // Head path: occupancy
  // ==========================================================================
  wire [10:0] elen_min = (head_elen < 11'd60) ? 11'd60 : head_elen;
  wire [11:0] host_chunks = ({1'b0, elen_min} + 12'd35) >> 5;
  wire [11:0] pay_units = (KIND == LQ_KIND_HOST) ? host_chunks : {1'b0, elen_min};
  // the low half is the fraction, already rounded up into the high half
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] occ_full = {20'd0, pay_units} * {8'd0, NS_PER_UNIT} + OCC_ADD;
  wire [32:0] occ_late_full = {1'b0, {20'd0, pay_units} * {8'd0, NS_PER_UNIT}} + OCC_LATE_ADD;
  /* verilator lint_on UNUSEDSIGNAL */

  reg h1_valid;
  reg [10:0] h1_desc;
  reg [15:0] h1_occ;
  reg [16:0] h1_occ_late;
  reg h1_unwritten;

  // ==========================================================================
  // Fit: the current window if the head fits it, else the next
  // ==========================================================================
  // A window that opens between the earliest and the latest presentation
  // is left until it has opened, because neither a hold nor an immediate
  // start would be exact there. The next window is not taken meanwhile.
  // A head still being written needs the write wait on top of its
  // occupancy only where it would not be held. Both needs are compared and
  // the result is picked, so the flags select no comparator operand.
  wire [1:0] wait_now = h1_unwritten ? room_wait_late : room_wait;
  wire [1:0] hold_now = h1_unwritten ? room_hold_late : room_hold;
  wire [1:0] late_now = h1_unwritten ? ~room_hold_late : 2'b00;
  wire [1:0] fits_occ;
  wire [1:0] fits_late;
  wire [1:0] room_fits;
  genvar f;
  generate
    for (f = 0; f < 2; f = f + 1) begin : g_fit
      wire room_any = room_ok[f] && !room_open[f][32] && !room_base[f][32];
      assign fits_occ[f]  = room_any && ({16'd0, h1_occ} <= room_open[f][31:0]) &&
                            ({16'd0, h1_occ} <= room_base[f][31:0]);
      assign fits_late[f] = room_any && ({15'd0, h1_occ_late} <= room_open[f][31:0]) &&
                            ({15'd0, h1_occ_late} <= room_base[f][31:0]);
      assign room_fits[f] = late_now[f] ? fits_late[f] : fits_occ[f];
    end
  endgenerate
  wire fit_cur = room_fits[0] && !wait_now[0];
  wire fit_next = room_fits[1] && !wait_now[1] && !(room_fits[0] && wait_now[0]);
  wire use_next = !fit_cur;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h1_valid <= 1'b0;
      h1_desc <= 11'd0;
      h1_occ <= 16'd0;
      h1_occ_late <= 17'd0;
      h1_unwritten <= 1'b0;
    end else begin
      h1_valid <= head_valid;
      h1_desc <= head_desc;
      h1_occ <= occ_full[31:16];
      h1_occ_late <= occ_late_full[32:16];
      h1_unwritten <= head_pending;
    end
  end

  assign elig      = h1_valid && shaper_ok && (fit_cur || fit_next);
  assign desc      = h1_desc;
  assign hold      = use_next ? hold_now[1] : hold_now[0];
  assign fit_rel   = use_next ? room_start[1] : room_start[0];
  assign occ       = h1_occ;
  assign unwritten = h1_unwritten;

endmodule
