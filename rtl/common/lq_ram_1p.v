// ============================================================================
// lq_ram_1p.v : single-port RAM wrapper
// ============================================================================

// One access per cycle. rdata is registered and valid only in the cycle
// after an access. A write is read-first: rdata then shows the word's old
// contents. After an idle cycle rdata is undefined, as on the macros.
//
// Arrays of up to FLOP_MAX_BITS bits are flops. Larger arrays, with
// LQ_ASAP7_MACROS defined, are tiled from the platform's fakeram7 macros
// (lq_ram_macro_tile). The macro is picked by the least estimated area,
// counting each tile's own area plus TILE_OVERHEAD square microns for its
// halo and routing. Without the define, every size is a flop array, as
// simulation needs.
//
// MUX_GROUP above 1 builds the read mux of a macro array in two levels, first
// within each group of that many consecutive rows and then across the groups,
// so that a layout can place each first level beside its group of macros.

module lq_ram_1p #(
    parameter integer DEPTH  = 256,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter integer MUX_GROUP = 0
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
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
  // Kinds: 0 256x256, 1 2048x39, 2 256x32, 3 256x34, 4 128x64, 5 64x256,
  // 6 64x21, 7 64x25, 8 64x28. Areas in square microns from the LEF sizes.
  localparam integer KIND_COUNT = 9;
  localparam integer TILE_OVERHEAD = 200;

  function integer lq_ram_kind_depth;
    input integer kind;
    begin
      case (kind)
        0, 2, 3: lq_ram_kind_depth = 256;
        1:       lq_ram_kind_depth = 2048;
        4:       lq_ram_kind_depth = 128;
        default: lq_ram_kind_depth = 64;
      endcase
    end
  endfunction

  function integer lq_ram_kind_width;
    input integer kind;
    begin
      case (kind)
        0, 5:    lq_ram_kind_width = 256;
        1:       lq_ram_kind_width = 39;
        2:       lq_ram_kind_width = 32;
        3:       lq_ram_kind_width = 34;
        4:       lq_ram_kind_width = 64;
        6:       lq_ram_kind_width = 21;
        7:       lq_ram_kind_width = 25;
        default: lq_ram_kind_width = 28;
      endcase
    end
  endfunction

  function integer lq_ram_kind_area;
    input integer kind;
    begin
      case (kind)
        0:       lq_ram_kind_area = 2793;
        1:       lq_ram_kind_area = 3387;
        2:       lq_ram_kind_area = 351;
        3:       lq_ram_kind_area = 375;
        4:       lq_ram_kind_area = 361;
        5:       lq_ram_kind_area = 1556;
        6:       lq_ram_kind_area = 62;
        7:       lq_ram_kind_area = 79;
        default: lq_ram_kind_area = 88;
      endcase
    end
  endfunction

  function integer lq_ram_pick_kind;
    input integer depth;
    input integer width;
    integer kind;
    integer tiles;
    integer cost;
    integer best_cost;
    begin
      lq_ram_pick_kind = 0;
      best_cost        = 0;
      for (kind = 0; kind < KIND_COUNT; kind = kind + 1) begin
        tiles = ((depth + lq_ram_kind_depth(kind) - 1) / lq_ram_kind_depth(kind)) *
            ((width + lq_ram_kind_width(kind) - 1) / lq_ram_kind_width(kind));
        cost = tiles * (lq_ram_kind_area(kind) + TILE_OVERHEAD);
        if (kind == 0 || cost < best_cost) begin
          lq_ram_pick_kind = kind;
          best_cost        = cost;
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
        if (en && we) begin
          storage_q[addr] <= wdata;
        end
      end

      // Below a power-of-two depth the address can pass the last word. Such
      // a read is skipped and leaves rdata unchanged.
      if (DEPTH < (1 << ADDR_W)) begin : g_partial
        localparam integer LAST = DEPTH - 1;
        localparam [ADDR_W-1:0] LAST_ADDR = LAST[ADDR_W-1:0];

        always @(posedge clk) begin
          if (en) begin
            if (addr <= LAST_ADDR) begin
              rdata_q <= storage_q[addr];
            end
          end
        end
      end else begin : g_whole
        always @(posedge clk) begin
          if (en) begin
            rdata_q <= storage_q[addr];
          end
        end
      end

      assign rdata = rdata_q;

    end else begin : g_macros
      // ======================================================================
      // Macro tiling
      // ======================================================================
      localparam integer KIND = lq_ram_pick_kind(DEPTH, WIDTH);
      localparam integer TILE_DEPTH = lq_ram_kind_depth(KIND);
      localparam integer TILE_WIDTH = lq_ram_kind_width(KIND);
      localparam integer TILE_ADDR_W = $clog2(TILE_DEPTH);
      localparam integer ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
      localparam integer COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
      localparam integer PADDED_WIDTH = COLUMNS * TILE_WIDTH;
      localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

      wire [PADDED_WIDTH-1:0] wdata_padded;
      wire [PADDED_WIDTH-1:0] row_rdata    [0:ROWS-1];
      wire [       ROW_W-1:0] row_select;
      wire [ TILE_ADDR_W-1:0] tile_addr;

      if (PADDED_WIDTH > WIDTH) begin : g_pad
        assign wdata_padded = {{(PADDED_WIDTH - WIDTH) {1'b0}}, wdata};
      end else begin : g_nopad
        assign wdata_padded = wdata;
      end

      if (ROWS > 1) begin : g_rows
        assign row_select = addr[ADDR_W-1:TILE_ADDR_W];
      end else begin : g_one_row
        assign row_select = 1'b0;
      end

      if (ADDR_W >= TILE_ADDR_W) begin : g_addr_full
        assign tile_addr = addr[TILE_ADDR_W-1:0];
      end else begin : g_addr_short
        assign tile_addr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, addr};
      end

      genvar row;
      genvar column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          lq_ram_macro_tile #(
              .KIND  (KIND),
              .ADDR_W(TILE_ADDR_W),
              .WIDTH (TILE_WIDTH)
          ) u_tile (
              .clk  (clk),
              .ce   (en && (row_select == row[ROW_W-1:0])),
              .we   (we),
              .addr (tile_addr),
              .wdata(wdata_padded[column*TILE_WIDTH+:TILE_WIDTH]),
              .rdata(row_rdata[row][column*TILE_WIDTH+:TILE_WIDTH])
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
        reg  [       ROW_W-1:0] row_select_q;
        wire [PADDED_WIDTH-1:0] mux_rdata    [0:MUX_ROWS-1];

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            row_select_q <= {ROW_W{1'b0}};
          end else if (en) begin
            row_select_q <= row_select;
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

        localparam integer GROUP_W = (MUX_GROUP > 1) ? $clog2(MUX_GROUP) : 1;
        localparam integer GROUPED = ((MUX_GROUP > 1) && ((1 << GROUP_W) == MUX_GROUP) &&
            (MUX_ROWS > MUX_GROUP)) ? 1 : 0;

        if (GROUPED != 0) begin : g_grouped
          // Synthesis keeps the group results, so it cannot flatten the two
          // levels into one mux whose cells sit anywhere.
          localparam integer GROUPS = MUX_ROWS / MUX_GROUP;
          (* keep *) wire [PADDED_WIDTH-1:0] group_rdata[0:GROUPS-1];

          genvar group;
          for (group = 0; group < GROUPS; group = group + 1) begin : g_group
            localparam integer FIRST = group * MUX_GROUP;
            localparam [ROW_W-1:0] FIRST_ROW = FIRST[ROW_W-1:0];
            wire [ROW_W-1:0] member = FIRST_ROW |
                {{(ROW_W - GROUP_W) {1'b0}}, row_select_q[GROUP_W-1:0]};
            assign group_rdata[group] = mux_rdata[member];
          end

          assign selected_rdata = group_rdata[row_select_q[ROW_W-1:GROUP_W]];
        end else begin : g_flat
          assign selected_rdata = mux_rdata[row_select_q];
        end
      end else begin : g_single_row
        assign selected_rdata = row_rdata[0];
      end

      assign rdata = selected_rdata[WIDTH-1:0];
    end
  endgenerate

endmodule
