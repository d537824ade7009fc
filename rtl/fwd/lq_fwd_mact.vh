// ============================================================================
// lq_fwd_mact.vh : MAC table row layout and engine operations
// ============================================================================
// verilator lint_off UNUSEDPARAM

// ----------------------------------------------------------------------------
// Row: four ways of key {VID, MAC} and the data word of LQ_MACT_DATA
// ----------------------------------------------------------------------------
localparam integer LQ_MTBL_KEY_W      = 60;
localparam integer LQ_MTBL_DATA_LSB   = 60;
localparam integer LQ_MTBL_WAY_W      = 76;
localparam integer LQ_MTBL_ROW_W      = LQ_MTBL_WAY_W * LQ_MAC_WAYS;
localparam integer LQ_MTBL_STATIC_BIT = 13;
localparam integer LQ_MTBL_AGE_BIT    = 14;
localparam integer LQ_MTBL_VALID_BIT  = 15;

// ----------------------------------------------------------------------------
// Engine operations
// ----------------------------------------------------------------------------
localparam [2:0]   LQ_MTBL_LEARN  = 3'd0;
localparam [2:0]   LQ_MTBL_INSERT = 3'd1;
localparam [2:0]   LQ_MTBL_DELETE = 3'd2;
localparam [2:0]   LQ_MTBL_LOOKUP = 3'd3;
localparam [2:0]   LQ_MTBL_READ   = 3'd4;
localparam [2:0]   LQ_MTBL_FLUSH  = 3'd5;
localparam [2:0]   LQ_MTBL_AGE    = 3'd6;
localparam [2:0]   LQ_MTBL_BAD    = 3'd7;

// verilator lint_on UNUSEDPARAM

// lowest set way of a match or free vector
function [1:0] lq_mtbl_lowest;
  input [LQ_MAC_WAYS-1:0] bits;
  integer index;
  begin
    lq_mtbl_lowest = 2'd0;
    for (index = LQ_MAC_WAYS - 1; index >= 0; index = index - 1) begin
      if (bits[index]) begin
        lq_mtbl_lowest = index[1:0];
      end
    end
  end
endfunction
