// ============================================================================
// lq_fwd_mact.v : MAC table, learn queue, aging and table operations
// ============================================================================

module lq_fwd_mact (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 1:0] phase,
    // header lookups: DA key in phase 0, SA key in phase 1
    input  wire        lookup_da_valid,
    input  wire [47:0] lookup_da,
    input  wire [11:0] lookup_da_vid,
    input  wire        lookup_sa_valid,
    input  wire [47:0] lookup_sa,
    input  wire [11:0] lookup_sa_vid,
    output reg         da_hit,
    output reg  [15:0] da_data,
    output reg         sa_hit,
    output reg  [15:0] sa_data,
    // learn requests from commit
    input  wire        learn_valid,
    input  wire [47:0] learn_mac,
    input  wire [11:0] learn_vid,
    input  wire [ 3:0] learn_port,
    // aging
    input  wire        age_enable,
    input  wire [23:0] age_step,
    // table operation
    input  wire        op_start,
    input  wire [ 2:0] op_code,
    input  wire [12:0] op_index,
    input  wire [47:0] op_mac,
    input  wire [11:0] op_vid,
    input  wire [15:0] op_data,
    output reg         op_busy,
    output reg         op_done,
    output reg         op_ok,
    output reg         op_fail,
    output reg  [12:0] op_result_index,
    output reg  [47:0] op_result_mac,
    output reg  [11:0] op_result_vid,
    output reg  [15:0] op_result_data,
    // counters and events
    output reg  [31:0] count_learned,
    output reg  [31:0] count_learn_fail,
    output reg  [31:0] count_entries,
    output reg  [31:0] count_aged,
    output reg         learn_fail_event,
    output reg         init_done
);

  `include "lq_defs.vh"
  `include "lq_hash.vh"
  `include "lq_regs.vh"
  `include "lq_fwd_mact.vh"

  localparam [1:0] PHASE_DA = 2'd0;
  localparam [1:0] PHASE_SA = 2'd1;
  localparam [1:0] PHASE_READ = 2'd2;
  localparam [1:0] PHASE_WRITE = 2'd3;

  localparam integer LEARN_DEPTH = 16;
  localparam integer LEARN_PTR_W = 4;

  // ==========================================================================
  // Learn queue
  // ==========================================================================
  reg [63:0] learn_fifo_q[0:LEARN_DEPTH-1];
  reg [LEARN_PTR_W-1:0] learn_wr_q;
  reg [LEARN_PTR_W-1:0] learn_rd_q;
  reg [LEARN_PTR_W:0] learn_fill_q;
  wire learn_empty = (learn_fill_q == {(LEARN_PTR_W + 1) {1'b0}});
  wire learn_full = (learn_fill_q == LEARN_DEPTH[LEARN_PTR_W:0]);
  wire learn_pop;
  wire learn_push = learn_valid && !learn_full;
  wire learn_refuse = learn_valid && learn_full;
  wire [63:0] learn_head = learn_fifo_q[learn_rd_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      learn_wr_q   <= {LEARN_PTR_W{1'b0}};
      learn_rd_q   <= {LEARN_PTR_W{1'b0}};
      learn_fill_q <= {(LEARN_PTR_W + 1) {1'b0}};
    end else begin
      if (learn_push) begin
        learn_wr_q <= learn_wr_q + 1'b1;
      end
      if (learn_pop) begin
        learn_rd_q <= learn_rd_q + 1'b1;
      end
      if (learn_push && !learn_pop) begin
        learn_fill_q <= learn_fill_q + 1'b1;
      end else if (learn_pop && !learn_push) begin
        learn_fill_q <= learn_fill_q - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (learn_push) begin
      learn_fifo_q[learn_wr_q] <= {learn_port, learn_vid, learn_mac};
    end
  end

  // ==========================================================================
  // Aging timer
  // ==========================================================================
  reg  [            23:0] age_timer_q;
  reg  [            23:0] age_limit_q;
  reg  [             1:0] age_owed_q;
  reg  [LQ_MAC_SET_W-1:0] age_set_q;
  reg                     flush_active_q;
  wire                    age_take;
  wire                    age_run = age_enable && init_done && !flush_active_q;
  wire                    age_tick = age_run && (age_timer_q >= age_limit_q);

  // The timer keeps counting while a visit waits for its slot, so the sweep
  // period stays exact. Steps the table cannot serve are raised to its minimum.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_timer_q <= 24'd0;
      age_limit_q <= LQ_AGE_STEP_MIN - 24'd1;
      age_owed_q  <= 2'd0;
      age_set_q   <= {LQ_MAC_SET_W{1'b0}};
    end else begin
      age_limit_q <= (age_step < LQ_AGE_STEP_MIN) ? LQ_AGE_STEP_MIN - 24'd1 : age_step - 24'd1;
      age_timer_q <= age_tick ? 24'd0 : age_timer_q + {23'd0, age_run};
      age_owed_q  <= age_owed_q + {1'b0, age_tick} - {1'b0, age_take};
      if (age_take) begin
        age_set_q <= age_set_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Register operation requests
  // ==========================================================================
  reg                      req_pending_q;
  reg  [              2:0] req_kind_q;
  reg  [             12:0] req_index_q;
  reg  [LQ_MTBL_KEY_W-1:0] req_key_q;
  reg  [             15:0] req_data_q;
  reg  [ LQ_MAC_SET_W-1:0] flush_set_q;
  reg                      flush_issued_q;
  wire                     req_take;
  wire                     flush_take;

  // ==========================================================================
  // Issue, phase 2
  // ==========================================================================
  reg                      issue;
  reg  [              2:0] issue_kind;
  reg  [ LQ_MAC_SET_W-1:0] issue_set;
  reg  [LQ_MTBL_KEY_W-1:0] issue_key;
  reg  [             15:0] issue_data;
  reg  [              1:0] issue_way;

  wire [LQ_MTBL_KEY_W-1:0] learn_key = learn_head[LQ_MTBL_KEY_W-1:0];
  reg                      age_turn_q;
  reg  [              1:0] flush_run_q;
  wire                     flush_wait = flush_active_q && !flush_issued_q;

  always @(*) begin
    issue      = 1'b0;
    issue_kind = LQ_MTBL_LEARN;
    issue_set  = lq_mac_hash(learn_key[47:0], learn_key[59:48]);
    issue_key  = learn_key;
    issue_data = {12'd0, learn_head[63:60]};
    issue_way  = 2'd0;
    if (init_done && phase == PHASE_READ) begin
      if (req_pending_q) begin
        issue = 1'b1;
        issue_kind = req_kind_q;
        issue_set = (req_kind_q == LQ_MTBL_READ) ? req_index_q[12:2] :
            lq_mac_hash(req_key_q[47:0], req_key_q[59:48]);
        issue_key = req_key_q;
        issue_data = req_data_q;
        issue_way = req_index_q[1:0];
      end else if (flush_wait && (learn_empty || flush_run_q != 2'd2)) begin
        issue      = 1'b1;
        issue_kind = LQ_MTBL_FLUSH;
        issue_set  = flush_set_q;
      end else if (age_owed_q != 2'd0 && !flush_wait && (age_turn_q || learn_empty)) begin
        issue      = 1'b1;
        issue_kind = LQ_MTBL_AGE;
        issue_set  = age_set_q;
      end else if (!learn_empty) begin
        issue = 1'b1;
      end
    end
  end

  assign req_take   = issue && req_pending_q;
  assign age_take   = issue && issue_kind == LQ_MTBL_AGE;
  assign learn_pop  = issue && issue_kind == LQ_MTBL_LEARN;
  assign flush_take = issue && issue_kind == LQ_MTBL_FLUSH;

  // Aging and learning alternate while both wait, so neither starves.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_turn_q <= 1'b0;
    end else if (age_take) begin
      age_turn_q <= 1'b0;
    end else if (learn_pop) begin
      age_turn_q <= 1'b1;
    end
  end

  // A flush holds the aging visits and leaves learning one slot in three,
  // so its 2,048 sets take at most 3,072 slots whatever the traffic.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_run_q <= 2'd0;
    end else if (learn_pop) begin
      flush_run_q <= 2'd0;
    end else if (flush_take && flush_run_q != 2'd2) begin
      flush_run_q <= flush_run_q + 2'd1;
    end
  end

  // ==========================================================================
  // RAM
  // ==========================================================================
  reg  [ LQ_MAC_SET_W-1:0] sweep_q;
  reg                      write_valid_q;
  reg                      write_needed_q;
  reg  [ LQ_MAC_SET_W-1:0] write_set_q;
  reg  [LQ_MTBL_ROW_W-1:0] write_new_row_q;

  reg                      ram_en;
  reg                      ram_we;
  reg  [ LQ_MAC_SET_W-1:0] ram_addr;
  reg  [LQ_MTBL_ROW_W-1:0] ram_wdata;
  wire [LQ_MTBL_ROW_W-1:0] ram_rdata;

  always @(*) begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = issue_set;
    ram_wdata = write_new_row_q;
    if (!init_done) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = sweep_q;
      ram_wdata = {LQ_MTBL_ROW_W{1'b0}};
    end else begin
      case (phase)
        PHASE_DA: begin
          ram_en   = lookup_da_valid;
          ram_addr = lq_mac_hash(lookup_da, lookup_da_vid);
        end
        PHASE_SA: begin
          ram_en   = lookup_sa_valid;
          ram_addr = lq_mac_hash(lookup_sa, lookup_sa_vid);
        end
        PHASE_READ: begin
          ram_en = issue;
        end
        default: begin
          ram_en   = write_valid_q && write_needed_q;
          ram_we   = 1'b1;
          ram_addr = write_set_q;
        end
      endcase
    end
  end

  lq_ram_1p #(
      .DEPTH(LQ_MAC_SETS),
      .WIDTH(LQ_MTBL_ROW_W)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q   <= {LQ_MAC_SET_W{1'b0}};
      init_done <= 1'b0;
    end else if (!init_done) begin
      sweep_q <= sweep_q + 1'b1;
      if (sweep_q == {LQ_MAC_SET_W{1'b1}}) begin
        init_done <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Row matching
  // ==========================================================================
  function [LQ_MAC_WAYS-1:0] row_match;
    input [LQ_MTBL_ROW_W-1:0] row;
    input [LQ_MTBL_KEY_W-1:0] key;
    integer way;
    begin
      for (way = 0; way < LQ_MAC_WAYS; way = way + 1) begin
        row_match[way] = row[way*LQ_MTBL_WAY_W+LQ_MTBL_DATA_LSB+LQ_MTBL_VALID_BIT] && (row[way*LQ_MTBL_WAY_W+:LQ_MTBL_KEY_W] == key);
      end
    end
  endfunction


  // ==========================================================================
  // Header lookups
  // ==========================================================================
  reg [LQ_MTBL_ROW_W-1:0] da_row_q;
  reg [LQ_MTBL_ROW_W-1:0] sa_row_q;
  reg [LQ_MTBL_KEY_W-1:0] da_key_q;
  reg [LQ_MTBL_KEY_W-1:0] da_compare_key_q;
  reg [LQ_MTBL_KEY_W-1:0] sa_key_q;
  reg [LQ_MTBL_KEY_W-1:0] sa_compare_key_q;

  wire [LQ_MAC_WAYS-1:0] da_match = row_match(da_row_q, da_compare_key_q);
  wire [LQ_MAC_WAYS-1:0] sa_match = row_match(sa_row_q, sa_compare_key_q);
  wire [1:0] da_way = lq_mtbl_lowest(da_match);
  wire [1:0] sa_way = lq_mtbl_lowest(sa_match);

  always @(posedge clk) begin
    if (phase == PHASE_DA) begin
      da_key_q <= {lookup_da_vid, lookup_da};
    end
    if (phase == PHASE_SA) begin
      sa_key_q <= {lookup_sa_vid, lookup_sa};
      da_row_q <= ram_rdata;
      da_compare_key_q <= da_key_q;
    end
    if (phase == PHASE_READ) begin
      sa_row_q <= ram_rdata;
      sa_compare_key_q <= sa_key_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      da_hit  <= 1'b0;
      da_data <= 16'd0;
      sa_hit  <= 1'b0;
      sa_data <= 16'd0;
    end else begin
      if (phase == PHASE_READ) begin
        da_hit  <= |da_match;
        da_data <= da_row_q[da_way*LQ_MTBL_WAY_W+LQ_MTBL_DATA_LSB+:16];
      end
      if (phase == PHASE_WRITE) begin
        sa_hit  <= |sa_match;
        sa_data <= sa_row_q[sa_way*LQ_MTBL_WAY_W+LQ_MTBL_DATA_LSB+:16];
      end
    end
  end

  // ==========================================================================
  // Engine: read stage (phase 2 to 3)
  // ==========================================================================
  reg                     read_valid_q;
  reg [              2:0] read_kind_q;
  reg [ LQ_MAC_SET_W-1:0] read_set_q;
  reg [LQ_MTBL_KEY_W-1:0] read_key_q;
  reg [             15:0] read_data_q;
  reg [              1:0] read_way_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_kind_q  <= LQ_MTBL_LEARN;
      read_set_q   <= {LQ_MAC_SET_W{1'b0}};
      read_key_q   <= {LQ_MTBL_KEY_W{1'b0}};
      read_data_q  <= 16'd0;
      read_way_q   <= 2'd0;
    end else if (phase == PHASE_READ) begin
      read_valid_q <= issue;
      read_kind_q  <= issue_kind;
      read_set_q   <= issue_set;
      read_key_q   <= issue_key;
      read_data_q  <= issue_data;
      read_way_q   <= issue_way;
    end
  end

  // A write of the previous operation lands in the same phase 3 in which
  // this operation's row arrives, so the written row is forwarded.
  wire                     bypass = write_valid_q && write_needed_q && (write_set_q == read_set_q);
  wire [LQ_MTBL_ROW_W-1:0] read_row = bypass ? write_new_row_q : ram_rdata;

  // ==========================================================================
  // Engine: decide and write stage (phase 3 to the next phase 3)
  // ==========================================================================
  reg  [              2:0] write_kind_q;
  reg  [LQ_MTBL_KEY_W-1:0] write_key_q;
  reg  [             15:0] write_data_q;
  reg  [              1:0] write_way_q;
  reg  [LQ_MTBL_ROW_W-1:0] write_row_q;
  reg  [  LQ_MAC_WAYS-1:0] write_match_q;
  reg  [  LQ_MAC_WAYS-1:0] write_free_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
      write_kind_q  <= LQ_MTBL_LEARN;
      write_set_q   <= {LQ_MAC_SET_W{1'b0}};
      write_key_q   <= {LQ_MTBL_KEY_W{1'b0}};
      write_data_q  <= 16'd0;
      write_way_q   <= 2'd0;
    end else if (phase == PHASE_WRITE) begin
      write_valid_q <= read_valid_q;
      write_kind_q  <= read_kind_q;
      write_set_q   <= read_set_q;
      write_key_q   <= read_key_q;
      write_data_q  <= read_data_q;
      write_way_q   <= read_way_q;
    end
  end

  reg [LQ_MAC_WAYS-1:0] row_free;
  integer free_index;
  always @(*) begin
    for (free_index = 0; free_index < LQ_MAC_WAYS; free_index = free_index + 1) begin
      row_free[free_index] = !write_row_q[free_index*LQ_MTBL_WAY_W+LQ_MTBL_DATA_LSB+LQ_MTBL_VALID_BIT];
    end
  end

  always @(posedge clk) begin
    if (phase == PHASE_WRITE) begin
      write_row_q <= read_row;
    end
    if (phase == PHASE_DA) begin
      write_match_q <= row_match(write_row_q, write_key_q);
      write_free_q  <= row_free;
    end
  end

  // outcome, computed in phase 1 from the registered match
  wire [LQ_MTBL_ROW_W-1:0] new_row;
  wire                     new_write;
  wire                     outcome_ok;
  wire                     outcome_fail;
  wire [              1:0] outcome_way;
  wire [              2:0] removed;
  wire                     added;
  wire                     learned;

  lq_fwd_mact_rule u_rule (
      .kind        (write_kind_q),
      .row         (write_row_q),
      .key         (write_key_q),
      .data        (write_data_q),
      .index_way   (write_way_q),
      .match       (write_match_q),
      .free        (write_free_q),
      .new_row     (new_row),
      .new_write   (new_write),
      .outcome_ok  (outcome_ok),
      .outcome_fail(outcome_fail),
      .outcome_way (outcome_way),
      .removed     (removed),
      .added       (added),
      .learned     (learned)
  );

  reg [2:0] decided_removed_q;
  reg       decided_added_q;
  reg       decided_learned_q;
  reg       decided_ok_q;
  reg       decided_fail_q;
  reg [1:0] decided_way_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_needed_q    <= 1'b0;
      decided_removed_q <= 3'd0;
      decided_added_q   <= 1'b0;
      decided_learned_q <= 1'b0;
      decided_ok_q      <= 1'b0;
      decided_fail_q    <= 1'b0;
      decided_way_q     <= 2'd0;
    end else if (phase == PHASE_SA) begin
      write_needed_q    <= new_write;
      decided_removed_q <= removed;
      decided_added_q   <= added;
      decided_learned_q <= learned;
      decided_ok_q      <= outcome_ok;
      decided_fail_q    <= outcome_fail;
      decided_way_q     <= outcome_way;
    end
  end

  always @(posedge clk) begin
    if (phase == PHASE_SA) begin
      write_new_row_q <= new_row;
    end
  end

  // ==========================================================================
  // Completion, phase 3
  // ==========================================================================
  wire complete = (phase == PHASE_WRITE) && write_valid_q;
  wire is_register_op = (write_kind_q != LQ_MTBL_LEARN) && (write_kind_q != LQ_MTBL_AGE) && (write_kind_q != LQ_MTBL_FLUSH);
  wire [LQ_MTBL_WAY_W-1:0] result_way = write_row_q[decided_way_q*LQ_MTBL_WAY_W+:LQ_MTBL_WAY_W];
  wire flush_last = (flush_set_q == {LQ_MAC_SET_W{1'b1}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_pending_q    <= 1'b0;
      req_kind_q       <= LQ_MTBL_LEARN;
      req_index_q      <= 13'd0;
      req_key_q        <= {LQ_MTBL_KEY_W{1'b0}};
      req_data_q       <= 16'd0;
      flush_active_q   <= 1'b0;
      flush_set_q      <= {LQ_MAC_SET_W{1'b0}};
      flush_issued_q   <= 1'b0;
      op_busy          <= 1'b0;
      op_done          <= 1'b0;
      op_ok            <= 1'b0;
      op_fail          <= 1'b0;
      op_result_index  <= 13'd0;
      op_result_mac    <= 48'd0;
      op_result_vid    <= 12'd0;
      op_result_data   <= 16'd0;
      count_learned    <= 32'd0;
      count_learn_fail <= 32'd0;
      count_entries    <= 32'd0;
      count_aged       <= 32'd0;
      learn_fail_event <= 1'b0;
    end else begin
      op_done          <= 1'b0;
      learn_fail_event <= 1'b0;

      // start
      if (op_start && !op_busy) begin
        op_busy <= 1'b1;
        op_ok   <= 1'b0;
        op_fail <= 1'b0;
        if (op_code == LQ_TBL_OP_FLUSH[2:0]) begin
          flush_active_q <= 1'b1;
          flush_set_q    <= {LQ_MAC_SET_W{1'b0}};
          flush_issued_q <= 1'b0;
        end else begin
          req_pending_q <= 1'b1;
          req_kind_q    <= (op_code >= LQ_MTBL_INSERT && op_code <= LQ_MTBL_READ) ? op_code : LQ_MTBL_BAD;
          req_index_q <= op_index;
          req_key_q <= {op_vid, op_mac};
          req_data_q <= op_data;
        end
      end
      if (req_take) begin
        req_pending_q <= 1'b0;
      end
      if (flush_take) begin
        if (flush_last) begin
          flush_issued_q <= 1'b1;
        end else begin
          flush_set_q <= flush_set_q + 1'b1;
        end
      end

      // completion
      if (complete) begin
        count_entries <= count_entries + {31'd0, decided_added_q} - {29'd0, decided_removed_q};
        if (decided_learned_q) begin
          count_learned <= count_learned + 32'd1;
        end
        if (write_kind_q == LQ_MTBL_AGE) begin
          count_aged <= count_aged + {29'd0, decided_removed_q};
        end
        if (is_register_op) begin
          op_busy         <= 1'b0;
          op_done         <= 1'b1;
          op_ok           <= decided_ok_q;
          op_fail         <= decided_fail_q;
          op_result_index <= {write_set_q, decided_way_q};
          if (write_kind_q == LQ_MTBL_LOOKUP || write_kind_q == LQ_MTBL_READ) begin
            op_result_data <= result_way[LQ_MTBL_DATA_LSB+:16];
          end
          if (write_kind_q == LQ_MTBL_READ) begin
            op_result_mac <= result_way[47:0];
            op_result_vid <= result_way[59:48];
          end
        end
        if (write_kind_q == LQ_MTBL_FLUSH && flush_issued_q && write_set_q == {LQ_MAC_SET_W{1'b1}}) begin
          flush_active_q <= 1'b0;
          flush_issued_q <= 1'b0;
          op_busy        <= 1'b0;
          op_done        <= 1'b1;
          op_ok          <= 1'b1;
        end
      end

      // refusals: set full at the engine, queue full at the input
      if ((complete && write_kind_q == LQ_MTBL_LEARN && decided_fail_q) || learn_refuse) begin
        count_learn_fail <= count_learn_fail + 32'd1 +
                          {31'd0, complete && write_kind_q == LQ_MTBL_LEARN && decided_fail_q && learn_refuse};
        learn_fail_event <= 1'b1;
      end
    end
  end

endmodule
