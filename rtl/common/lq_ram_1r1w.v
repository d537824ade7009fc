// ============================================================================
// lq_ram_1r1w.v : one-read one-write RAM wrapper
// ============================================================================

// One read and one write per cycle. rdata is registered and valid only in
// the cycle after a read. A read of the word written in the same cycle
// returns an undefined value, as on the macros, so the user must bypass it.
// A write is seen by every read from the next cycle on.
//
// Arrays of up to FLOP_MAX_BITS bits are flops. Larger arrays, with
// LQ_ASAP7_MACROS defined, are tiled from the platform's fakeregfile macros
// (lq_ram_regfile_tile), picked by the least estimated area as in lq_ram_1p.

module lq_ram_1r1w #(
    parameter integer DEPTH  = 256,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              ren,
    input  wire [ADDR_W-1:0] raddr,
    output wire [ WIDTH-1:0] rdata,
    input  wire              wen,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [ WIDTH-1:0] wdata
);

`ifdef LQ_ASAP7_MACROS
  localparam integer FLOP_MAX_BITS = 4096;
  localparam integer USE_MACROS = (DEPTH * WIDTH > FLOP_MAX_BITS) ? 1 : 0;
`else
  localparam integer USE_MACROS = 0;
`endif

  // ==========================================================================
  // Macro choice
  // ==========================================================================
  // Kinds: 0 128x64, 1 64x64, 2 32x46. Areas in square microns from the LEF
  // sizes.
  localparam integer KIND_COUNT = 3;
  localparam integer TILE_OVERHEAD = 200;

  function integer lq_regfile_kind_depth;
    input integer kind;
    begin
      case (kind)
        0:       lq_regfile_kind_depth = 128;
        1:       lq_regfile_kind_depth = 64;
        default: lq_regfile_kind_depth = 32;
      endcase
    end
  endfunction

  function integer lq_regfile_kind_width;
    input integer kind;
    begin
      case (kind)
        0, 1:    lq_regfile_kind_width = 64;
        default: lq_regfile_kind_width = 46;
      endcase
    end
  endfunction

  function integer lq_regfile_kind_area;
    input integer kind;
    begin
      case (kind)
        0:       lq_regfile_kind_area = 281;
        1:       lq_regfile_kind_area = 234;
        default: lq_regfile_kind_area = 102;
      endcase
    end
  endfunction

  function integer lq_regfile_pick_kind;
    input integer depth;
    input integer width;
    integer kind;
    integer tiles;
    integer cost;
    integer best_cost;
    begin
      lq_regfile_pick_kind = 0;
      best_cost            = 0;
      for (kind = 0; kind < KIND_COUNT; kind = kind + 1) begin
        tiles = ((depth + lq_regfile_kind_depth(kind) - 1) / lq_regfile_kind_depth(kind)) *
            ((width + lq_regfile_kind_width(kind) - 1) / lq_regfile_kind_width(kind));
        cost = tiles * (lq_regfile_kind_area(kind) + TILE_OVERHEAD);
        if (kind == 0 || cost < best_cost) begin
          lq_regfile_pick_kind = kind;
          best_cost            = cost;
        end
      end
    end
  endfunction

  generate
    if (USE_MACROS == 0) begin : g_flops
      // ======================================================================
      // Flop array
      // ======================================================================
      reg  [WIDTH-1:0] storage_q            [0:DEPTH-1];
      reg  [WIDTH-1:0] rdata_q;

      // Only the macro row select is control state
      /* verilator lint_off UNUSEDSIGNAL */
      wire             unused_reset = rst_n;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        if (wen) begin
          storage_q[waddr] <= wdata;
        end
      end

      // Below a power-of-two depth the address can pass the last word. Such
      // a read is skipped and leaves rdata unchanged.
      if (DEPTH < (1 << ADDR_W)) begin : g_partial
        localparam integer LAST = DEPTH - 1;
        localparam [ADDR_W-1:0] LAST_ADDR = LAST[ADDR_W-1:0];

        always @(posedge clk) begin
          if (ren) begin
            if (raddr <= LAST_ADDR) begin
              rdata_q <= storage_q[raddr];
            end
          end
        end
      end else begin : g_whole
        always @(posedge clk) begin
          if (ren) begin
            rdata_q <= storage_q[raddr];
          end
        end
      end

      assign rdata = rdata_q;

    end else begin : g_macros
      // ======================================================================
      // Macro tiling
      // ======================================================================
      localparam integer KIND = lq_regfile_pick_kind(DEPTH, WIDTH);
      localparam integer TILE_DEPTH = lq_regfile_kind_depth(KIND);
      localparam integer TILE_WIDTH = lq_regfile_kind_width(KIND);
      localparam integer TILE_ADDR_W = $clog2(TILE_DEPTH);
      localparam integer ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
      localparam integer COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
      localparam integer PADDED_WIDTH = COLUMNS * TILE_WIDTH;
      localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

      wire [PADDED_WIDTH-1:0] wdata_padded;
      wire [PADDED_WIDTH-1:0] row_rdata    [0:ROWS-1];
      wire [       ROW_W-1:0] read_row;
      wire [       ROW_W-1:0] write_row;
      wire [ TILE_ADDR_W-1:0] tile_raddr;
      wire [ TILE_ADDR_W-1:0] tile_waddr;

      if (PADDED_WIDTH > WIDTH) begin : g_pad
        assign wdata_padded = {{(PADDED_WIDTH - WIDTH) {1'b0}}, wdata};
      end else begin : g_nopad
        assign wdata_padded = wdata;
      end

      if (ROWS > 1) begin : g_rows
        assign read_row  = raddr[ADDR_W-1:TILE_ADDR_W];
        assign write_row = waddr[ADDR_W-1:TILE_ADDR_W];
      end else begin : g_one_row
        assign read_row  = 1'b0;
        assign write_row = 1'b0;
      end

      if (ADDR_W >= TILE_ADDR_W) begin : g_addr_full
        assign tile_raddr = raddr[TILE_ADDR_W-1:0];
        assign tile_waddr = waddr[TILE_ADDR_W-1:0];
      end else begin : g_addr_short
        assign tile_raddr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, raddr};
        assign tile_waddr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, waddr};
      end

      genvar row;
      genvar column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          lq_ram_regfile_tile #(
              .KIND  (KIND),
              .ADDR_W(TILE_ADDR_W),
              .WIDTH (TILE_WIDTH)
          ) u_tile (
              .clk  (clk),
              .ren  (ren && (read_row == row[ROW_W-1:0])),
              .raddr(tile_raddr),
              .rdata(row_rdata[row][column*TILE_WIDTH+:TILE_WIDTH]),
              .wen  (wen && (write_row == row[ROW_W-1:0])),
              .waddr(tile_waddr),
              .wdata(wdata_padded[column*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end

      /* verilator lint_off UNUSEDSIGNAL */
      // Padding columns of the last macro are never read
      wire [PADDED_WIDTH-1:0] selected_rdata;
      /* verilator lint_on UNUSEDSIGNAL */

      if (ROWS > 1) begin : g_row_mux
        // Read row select, held like the macro outputs. Rows past the last
        // macro read as zero, so the mux never indexes past the array.
        localparam integer MUX_ROWS = 1 << ROW_W;
        reg  [       ROW_W-1:0] read_row_q;
        wire [PADDED_WIDTH-1:0] mux_rdata  [0:MUX_ROWS-1];

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            read_row_q <= {ROW_W{1'b0}};
          end else if (ren) begin
            read_row_q <= read_row;
          end
        end

        genvar mux_row;
        for (mux_row = 0; mux_row < MUX_ROWS; mux_row = mux_row + 1) begin : g_mux_row
          if (mux_row < ROWS) begin : g_used
            assign mux_rdata[mux_row] = row_rdata[mux_row];
          end else begin : g_unused
            assign mux_rdata[mux_row] = {PADDED_WIDTH{1'b0}};
          end
        end

        assign selected_rdata = mux_rdata[read_row_q];
      end else begin : g_single_row
        // One row needs no row select, so no control state
        /* verilator lint_off UNUSEDSIGNAL */
        wire unused_reset = rst_n;
        /* verilator lint_on UNUSEDSIGNAL */

        assign selected_rdata = row_rdata[0];
      end

      assign rdata = selected_rdata[WIDTH-1:0];
    end
  endgenerate

endmodule
