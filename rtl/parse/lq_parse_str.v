// ============================================================================
// lq_parse_str.v : stream identification table and its operations
// ============================================================================

module lq_parse_str (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 1:0] phase,
    // header lookups: keys valid in phase 2, result in phase 1
    input  wire        lookup_valid,
    input  wire [47:0] lookup_da,
    input  wire [47:0] lookup_sa,
    input  wire [11:0] lookup_vid,
    output wire        lookup_hit,
    output wire [ 7:0] lookup_handle,
    // table operation
    input  wire        op_start,
    input  wire [ 2:0] op_code,
    input  wire [ 9:0] op_index,
    input  wire [47:0] op_mac,
    input  wire [11:0] op_vid,
    input  wire        op_source,
    input  wire [ 7:0] op_data,
    output reg         op_busy,
    output reg         op_done,
    output reg         op_ok,
    output reg         op_fail,
    output reg  [ 9:0] op_result_index,
    output reg  [47:0] op_result_mac,
    output reg  [11:0] op_result_vid,
    output reg         op_result_source,
    output reg  [ 7:0] op_result_data,
    output reg         init_done
);

  `include "lq_defs.vh"
  `include "lq_hash.vh"

  // Way layout
  localparam integer WAY_MAC_LSB = 0;
  localparam integer WAY_VID_LSB = 48;
  localparam integer WAY_SOURCE_BIT = 60;
  localparam integer WAY_HANDLE_LSB = 61;
  localparam integer WAY_VALID_BIT = 69;
  localparam integer WAY_W = 70;
  localparam integer KEY_W = 61;
  localparam integer ROW_W = WAY_W * LQ_STR_WAYS;

  localparam [2:0] OP_INSERT = 3'd1;
  localparam [2:0] OP_DELETE = 3'd2;
  localparam [2:0] OP_LOOKUP = 3'd3;
  localparam [2:0] OP_READ = 3'd4;

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_READ = 3'd1;
  localparam [2:0] STATE_LATCH = 3'd2;
  localparam [2:0] STATE_DECIDE = 3'd3;
  localparam [2:0] STATE_WRITE = 3'd4;

  localparam [1:0] PHASE_OP_READ = 2'd0;
  localparam [1:0] PHASE_DA_READ = 2'd2;
  localparam [1:0] PHASE_SA_READ = 2'd3;

  // ==========================================================================
  // RAM and its schedule
  // ==========================================================================
  reg  [LQ_STR_SET_W-1:0] sweep_q;
  reg  [             2:0] state_q;
  reg  [LQ_STR_SET_W-1:0] op_set_q;
  reg  [       ROW_W-1:0] op_row_q;
  reg                     op_write_q;

  wire [LQ_STR_SET_W-1:0] da_set = lq_str_hash(lookup_da, lookup_vid, 1'b0);
  wire [LQ_STR_SET_W-1:0] sa_set = lq_str_hash(lookup_sa, lookup_vid, 1'b1);

  reg                     ram_en;
  reg                     ram_we;
  reg  [LQ_STR_SET_W-1:0] ram_addr;
  reg  [       ROW_W-1:0] ram_wdata;
  wire [       ROW_W-1:0] ram_rdata;

  always @(*) begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = op_set_q;
    ram_wdata = op_row_q;
    if (!init_done) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = sweep_q;
      ram_wdata = {ROW_W{1'b0}};
    end else if (lookup_valid && phase == PHASE_DA_READ) begin
      ram_en   = 1'b1;
      ram_addr = da_set;
    end else if (lookup_valid && phase == PHASE_SA_READ) begin
      ram_en   = 1'b1;
      ram_addr = sa_set;
    end else if (state_q == STATE_READ && phase == PHASE_OP_READ) begin
      ram_en = 1'b1;
    end else if (state_q == STATE_WRITE && phase == PHASE_OP_READ && op_write_q) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
    end
  end

  lq_ram_1p #(
      .DEPTH(LQ_STR_SETS),
      .WIDTH(ROW_W)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // init sweep
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q   <= {LQ_STR_SET_W{1'b0}};
      init_done <= 1'b0;
    end else if (!init_done) begin
      sweep_q <= sweep_q + 1'b1;
      if (sweep_q == {LQ_STR_SET_W{1'b1}}) begin
        init_done <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Header lookups
  // ==========================================================================
  // The DA row is registered in phase 3 and compared in phase 0, the SA row
  // registered in phase 0 and compared in phase 1.
  reg [ROW_W-1:0] da_row_q;
  reg [ROW_W-1:0] sa_row_q;
  reg [KEY_W-1:0] da_key_q;
  reg [KEY_W-1:0] da_compare_key_q;
  reg [KEY_W-1:0] sa_key_q;
  reg [KEY_W-1:0] sa_compare_key_q;
  reg             da_hit_q;
  reg [      7:0] da_handle_q;

  function [LQ_STR_WAYS-1:0] row_match;
    input [ROW_W-1:0] row;
    input [KEY_W-1:0] key;
    integer way;
    begin
      for (way = 0; way < LQ_STR_WAYS; way = way + 1) begin
        row_match[way] = row[way*WAY_W+WAY_VALID_BIT] && (row[way*WAY_W+:KEY_W] == key);
      end
    end
  endfunction

  function [7:0] row_handle;
    input [ROW_W-1:0] row;
    input [LQ_STR_WAYS-1:0] match;
    integer way;
    begin
      row_handle = 8'd0;
      for (way = LQ_STR_WAYS - 1; way >= 0; way = way - 1) begin
        if (match[way]) begin
          row_handle = row[way*WAY_W+WAY_HANDLE_LSB+:8];
        end
      end
    end
  endfunction

  wire [LQ_STR_WAYS-1:0] da_match = row_match(da_row_q, da_compare_key_q);
  wire [LQ_STR_WAYS-1:0] sa_match = row_match(sa_row_q, sa_compare_key_q);

  always @(posedge clk) begin
    if (lookup_valid && phase == PHASE_DA_READ) begin
      da_key_q <= {1'b0, lookup_vid, lookup_da};
      sa_key_q <= {1'b1, lookup_vid, lookup_sa};
    end
    if (phase == PHASE_SA_READ) begin
      da_row_q <= ram_rdata;
      da_compare_key_q <= da_key_q;
    end
    if (phase == 2'd0) begin
      sa_row_q    <= ram_rdata;
      sa_compare_key_q    <= sa_key_q;
      da_hit_q    <= |da_match;
      da_handle_q <= row_handle(da_row_q, da_match);
    end
  end

  assign lookup_hit    = da_hit_q || (|sa_match);
  assign lookup_handle = da_hit_q ? da_handle_q : row_handle(sa_row_q, sa_match);

  // ==========================================================================
  // Table operations
  // ==========================================================================
  reg     [            2:0] op_code_q;
  reg     [            1:0] op_way_q;
  reg     [      KEY_W-1:0] op_key_q;
  reg     [            7:0] op_data_q;

  wire    [LQ_STR_WAYS-1:0] op_match = row_match(op_row_q, op_key_q);
  reg     [LQ_STR_WAYS-1:0] op_free;
  reg     [            1:0] match_way;
  reg     [            1:0] free_way;
  integer                   way;
  always @(*) begin
    match_way = 2'd0;
    free_way  = 2'd0;
    for (way = LQ_STR_WAYS - 1; way >= 0; way = way - 1) begin
      op_free[way] = !op_row_q[way*WAY_W+WAY_VALID_BIT];
      if (op_match[way]) begin
        match_way = way[1:0];
      end
      if (op_free[way]) begin
        free_way = way[1:0];
      end
    end
  end

  wire [WAY_W-1:0] read_way = op_row_q[op_way_q*WAY_W+:WAY_W];
  wire [      7:0] match_handle = op_row_q[match_way*WAY_W+WAY_HANDLE_LSB+:8];

  // operation outcome
  reg  [ROW_W-1:0] decide_row;
  reg              decide_write;
  reg              decide_ok;
  reg              decide_fail;
  reg  [      9:0] decide_index;
  always @(*) begin
    decide_row   = op_row_q;
    decide_write = 1'b0;
    decide_ok    = 1'b0;
    decide_fail  = 1'b0;
    decide_index = {op_set_q, match_way};
    case (op_code_q)
      OP_INSERT: begin
        if (|op_match) begin
          decide_row[match_way*WAY_W+WAY_HANDLE_LSB+:8] = op_data_q;
          decide_write = 1'b1;
          decide_ok    = 1'b1;
        end else if (|op_free) begin
          decide_row[free_way*WAY_W+:WAY_W] = {1'b1, op_data_q, op_key_q};
          decide_index = {op_set_q, free_way};
          decide_write = 1'b1;
          decide_ok    = 1'b1;
        end else begin
          decide_fail = 1'b1;
        end
      end
      OP_DELETE: begin
        if (|op_match) begin
          decide_row[match_way*WAY_W+WAY_VALID_BIT] = 1'b0;
          decide_write = 1'b1;
          decide_ok    = 1'b1;
        end
      end
      OP_LOOKUP: begin
        decide_ok = |op_match;
      end
      OP_READ: begin
        decide_ok    = read_way[WAY_VALID_BIT];
        decide_index = {op_set_q, op_way_q};
      end
      default: begin
        decide_fail = 1'b1;
      end
    endcase
  end


  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q          <= STATE_IDLE;
      op_busy          <= 1'b0;
      op_done          <= 1'b0;
      op_ok            <= 1'b0;
      op_fail          <= 1'b0;
      op_result_index  <= 10'd0;
      op_result_mac    <= 48'd0;
      op_result_vid    <= 12'd0;
      op_result_source <= 1'b0;
      op_result_data   <= 8'd0;
      op_write_q       <= 1'b0;
      op_code_q        <= 3'd0;
      op_way_q         <= 2'd0;
      op_key_q         <= {KEY_W{1'b0}};
      op_data_q        <= 8'd0;
      op_set_q         <= {LQ_STR_SET_W{1'b0}};
    end else begin
      op_done <= 1'b0;
      case (state_q)
        STATE_IDLE: begin
          if (op_start) begin
            op_busy <= 1'b1;
            op_code_q <= op_code;
            op_way_q <= op_index[1:0];
            op_key_q <= {op_source, op_vid, op_mac};
            op_data_q <= op_data;
            op_set_q <= (op_code == OP_READ) ? op_index[9:2] : lq_str_hash(
                op_mac, op_vid, op_source
            );
            state_q <= STATE_READ;
          end
        end
        STATE_READ: begin
          if (init_done && phase == PHASE_OP_READ) begin
            state_q <= STATE_LATCH;
          end
        end
        STATE_LATCH: begin
          state_q <= STATE_DECIDE;
        end
        STATE_DECIDE: begin
          op_write_q      <= decide_write;
          op_ok           <= decide_ok;
          op_fail         <= decide_fail;
          op_result_index <= decide_index;
          if (op_code_q == OP_LOOKUP && (|op_match)) begin
            op_result_data <= match_handle;
          end
          if (op_code_q == OP_READ) begin
            op_result_mac    <= read_way[WAY_MAC_LSB+:48];
            op_result_vid    <= read_way[WAY_VID_LSB+:12];
            op_result_source <= read_way[WAY_SOURCE_BIT];
            op_result_data   <= read_way[WAY_HANDLE_LSB+:8];
          end
          state_q <= STATE_WRITE;
        end
        STATE_WRITE: begin
          if (phase == PHASE_OP_READ) begin
            op_busy <= 1'b0;
            op_done <= 1'b1;
            state_q <= STATE_IDLE;
          end
        end
        default: state_q <= STATE_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (state_q == STATE_LATCH) begin
      op_row_q <= ram_rdata;
    end else if (state_q == STATE_DECIDE) begin
      op_row_q <= decide_row;
    end
  end

endmodule
