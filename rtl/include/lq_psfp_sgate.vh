// ============================================================================
// lq_psfp_sgate.vh : stream gate table rows and states
// ============================================================================
// verilator lint_off UNUSEDPARAM

// gate state: {IPV valid, IPV, open}
localparam integer LQ_SGST_W          = 5;
localparam integer LQ_SGST_OPEN_BIT   = 0;
localparam integer LQ_SGST_IPV_LSB    = 1;
localparam integer LQ_SGST_IPVV_BIT   = 4;
localparam [4:0]   LQ_SGST_CLOSED     = 5'd0;

// pool entry: state, interval
localparam integer LQ_SGP_ENTRY_W     = 37;
localparam integer LQ_SGP_IDX_W       = 10;
localparam integer LQ_SGP_CNT_W       = 11;
localparam integer LQ_SGP_ST_LSB      = 0;
localparam integer LQ_SGP_IVL_LSB     = 5;

// control word, as in LQ_SG_CTRL
localparam integer LQ_SGC_W           = 7;
localparam integer LQ_SGC_EN_BIT      = 0;
localparam integer LQ_SGC_ST_LSB      = 1;
localparam integer LQ_SGC_INVRX_BIT   = 6;

// list configuration, shared by the admin, next and walk rows
localparam integer LQ_SGL_BASE_LSB    = 0;
localparam integer LQ_SGL_CYCLE_LSB   = 64;
localparam integer LQ_SGL_EXT_LSB     = 96;
localparam integer LQ_SGL_FIRST_LSB   = 128;
localparam integer LQ_SGL_COUNT_LSB   = 138;
localparam integer LQ_SGL_W           = 149;

// admin row: list, change time, request time
localparam integer LQ_SGA_CHANGE_LSB  = 149;
localparam integer LQ_SGA_REQ_LSB     = 213;
localparam integer LQ_SGA_W           = 277;

// next row: list, start time of the new list or of the restart
localparam integer LQ_SGN_TIME_LSB    = 149;
localparam integer LQ_SGN_W           = 213;

// walk row: operational list, current segment A, next segment B
localparam integer LQ_SGW_EA_LSB      = 149;
localparam integer LQ_SGW_SA_LSB      = 213;
localparam integer LQ_SGW_EB_LSB      = 277;
localparam integer LQ_SGW_P_LSB       = 341;
localparam integer LQ_SGW_A_LSB       = 346;
localparam integer LQ_SGW_B_LSB       = 351;
localparam integer LQ_SGW_REMB_LSB    = 356;
localparam integer LQ_SGW_IDXB_LSB    = 388;
localparam integer LQ_SGW_BNEW_BIT    = 398;
localparam integer LQ_SGW_W           = 399;

// evaluation row
localparam integer LQ_SGE_SA_LSB      = 0;
localparam integer LQ_SGE_EA_LSB      = 64;
localparam integer LQ_SGE_P_LSB       = 128;
localparam integer LQ_SGE_A_LSB       = 133;
localparam integer LQ_SGE_B_LSB       = 138;
localparam integer LQ_SGE_W           = 143;

// restart and change margin, ns
localparam [63:0]  LQ_SG_SETTLE       = 64'd65536;

// verilator lint_on UNUSEDPARAM

// 64-bit difference in two 32-bit halves, the upper half chosen by the borrow
function [63:0] lq_sg_sub64;
  input [63:0] a;
  input [63:0] b;
  reg   [32:0] low;
  reg   [31:0] high;
  reg   [31:0] high_borrow;
  begin
    low         = {1'b0, a[31:0]} - {1'b0, b[31:0]};
    high        = a[63:32] - b[63:32];
    high_borrow = a[63:32] + ~b[63:32];
    lq_sg_sub64 = {low[32] ? high_borrow : high, low[31:0]};
  end
endfunction

// 64-bit time plus a 32-bit length, the upper half chosen by the carry
function [63:0] lq_sg_add64;
  input [63:0] a;
  input [31:0] b;
  reg   [32:0] low;
  begin
    low         = {1'b0, a[31:0]} + {1'b0, b};
    lq_sg_add64 = {low[32] ? a[63:32] + 32'd1 : a[63:32], low[31:0]};
  end
endfunction
