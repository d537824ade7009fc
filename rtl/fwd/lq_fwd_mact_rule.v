// ============================================================================
// lq_fwd_mact_rule.v : MAC table row update for each engine operation
// ============================================================================

module lq_fwd_mact_rule (
    input  wire [  2:0] kind,
    input  wire [303:0] row,
    input  wire [ 59:0] key,
    input  wire [ 15:0] data,
    input  wire [  1:0] index_way,
    input  wire [  3:0] match,
    input  wire [  3:0] free,
    output reg  [303:0] new_row,
    output reg          new_write,
    output reg          outcome_ok,
    output reg          outcome_fail,
    output reg  [  1:0] outcome_way,
    output reg  [  2:0] removed,
    output reg          added,
    output reg          learned
);

  `include "lq_defs.vh"
  `include "lq_fwd_mact.vh"

  wire    [              1:0] match_way = lq_mtbl_lowest(match);
  wire    [              1:0] free_way = lq_mtbl_lowest(free);
  wire                        hit = |match;
  wire                        has_free = |free;
  wire    [             15:0] hit_data = row[match_way*LQ_MTBL_WAY_W+LQ_MTBL_DATA_LSB+:16];
  wire    [LQ_MTBL_WAY_W-1:0] indexed_way = row[index_way*LQ_MTBL_WAY_W+:LQ_MTBL_WAY_W];
  wire    [             15:0] learned_data = {1'b1, 1'b1, 1'b0, 1'b0, 8'd0, data[3:0]};
  wire    [             15:0] set_data = data | 16'h8000;

  reg     [             15:0] way_data;
  integer                     way;

  always @(*) begin
    new_row      = row;
    new_write    = 1'b0;
    outcome_ok   = 1'b0;
    outcome_fail = 1'b0;
    outcome_way  = match_way;
    removed      = 3'd0;
    added        = 1'b0;
    way_data     = 16'd0;
    learned      = 1'b0;
    case (kind)
      LQ_MTBL_LEARN: begin
        if (hit) begin
          if (!hit_data[LQ_MTBL_STATIC_BIT] && hit_data != learned_data) begin
            new_row[match_way*LQ_MTBL_WAY_W+LQ_MTBL_DATA_LSB+:16] = learned_data;
            new_write = 1'b1;
          end
          outcome_ok = 1'b1;
        end else if (has_free) begin
          new_row[free_way*LQ_MTBL_WAY_W+:LQ_MTBL_WAY_W] = {learned_data, key};
          new_write                                      = 1'b1;
          added                                          = 1'b1;
          learned                                        = 1'b1;
          outcome_ok                                     = 1'b1;
        end else begin
          outcome_fail = 1'b1;
        end
      end
      LQ_MTBL_INSERT: begin
        if (hit) begin
          new_row[match_way*LQ_MTBL_WAY_W+LQ_MTBL_DATA_LSB+:16] = set_data;
          new_write = 1'b1;
          outcome_ok    = 1'b1;
        end else if (has_free) begin
          new_row[free_way*LQ_MTBL_WAY_W+:LQ_MTBL_WAY_W] = {set_data, key};
          new_write                                      = 1'b1;
          added                                          = 1'b1;
          outcome_ok                                     = 1'b1;
          outcome_way                                    = free_way;
        end else begin
          outcome_fail = 1'b1;
        end
      end
      LQ_MTBL_DELETE: begin
        if (hit) begin
          new_row[match_way*LQ_MTBL_WAY_W+LQ_MTBL_DATA_LSB+LQ_MTBL_VALID_BIT] = 1'b0;
          new_write = 1'b1;
          removed   = 3'd1;
          outcome_ok    = 1'b1;
        end
      end
      LQ_MTBL_LOOKUP: begin
        outcome_ok = hit;
      end
      LQ_MTBL_READ: begin
        outcome_ok  = indexed_way[LQ_MTBL_DATA_LSB+LQ_MTBL_VALID_BIT];
        outcome_way = index_way;
      end
      LQ_MTBL_FLUSH, LQ_MTBL_AGE: begin
        for (way = 0; way < LQ_MAC_WAYS; way = way + 1) begin
          way_data = row[way*LQ_MTBL_WAY_W+LQ_MTBL_DATA_LSB+:16];
          if (way_data[LQ_MTBL_VALID_BIT] && !way_data[LQ_MTBL_STATIC_BIT]) begin
            new_write = 1'b1;
            if (kind == LQ_MTBL_AGE && way_data[LQ_MTBL_AGE_BIT]) begin
              new_row[way*LQ_MTBL_WAY_W+LQ_MTBL_DATA_LSB+LQ_MTBL_AGE_BIT] = 1'b0;
            end else begin
              new_row[way*LQ_MTBL_WAY_W+LQ_MTBL_DATA_LSB+LQ_MTBL_VALID_BIT] = 1'b0;
              removed = removed + 3'd1;
            end
          end
        end
        outcome_ok = 1'b1;
      end
      default: begin
        outcome_fail = 1'b1;
      end
    endcase
  end

endmodule
