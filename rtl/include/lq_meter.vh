// ============================================================================
// lq_meter.vh : flow meter widths, fields and states
// ============================================================================
// verilator lint_off UNUSEDPARAM

// ----------------------------------------------------------------------------
// Arithmetic, times in units of 2^-16 ns
// ----------------------------------------------------------------------------
localparam integer LQ_MTR_RATE_W   = 24;
localparam integer LQ_MTR_BURST_W  = 24;
localparam integer LQ_MTR_TAT_W    = 48;
localparam integer LQ_MTR_INC_W    = 32;
localparam integer LQ_MTR_TOL_W    = 46;
localparam integer LQ_MTR_RATIO_W  = 32;
localparam integer LQ_MTR_PROD_W   = 43;
localparam integer LQ_MTR_CREDIT_W = 47;
localparam integer LQ_MTR_DELTA_W  = 30;
localparam integer LQ_MTR_CNT_W    = 32;
localparam integer LQ_MTR_FRAC_W   = 16;
localparam integer LQ_MTR_MIN_RATE = 128;

// 8 x 10^6 x 2^16: bits per byte, ns per s over kbit/s, fraction
localparam [39:0]  LQ_MTR_INC_DIVIDEND = 40'd524288000000;

// expiry window of the sweep on TAT bits [47:40]
localparam [7:0]   LQ_MTR_EXPIRE_LO = 8'd65;
localparam [7:0]   LQ_MTR_EXPIRE_HI = 8'd127;

// ----------------------------------------------------------------------------
// Configuration bits and colours
// ----------------------------------------------------------------------------
localparam integer LQ_MTR_CFG_W         = 5;
localparam integer LQ_MTR_CFGB_ENABLE   = 0;
localparam integer LQ_MTR_CFGB_AWARE    = 1;
localparam integer LQ_MTR_CFGB_COUPLING = 2;
localparam integer LQ_MTR_CFGB_DROPY    = 3;
localparam integer LQ_MTR_CFGB_MARKALL  = 4;

localparam [1:0]   LQ_COLOUR_GREEN  = 2'd0;
localparam [1:0]   LQ_COLOUR_YELLOW = 2'd1;
localparam [1:0]   LQ_COLOUR_RED    = 2'd2;
localparam [1:0]   LQ_COLOUR_NONE   = 2'd3;

// ----------------------------------------------------------------------------
// Configuration RAM row
// ----------------------------------------------------------------------------
localparam integer LQ_MROW_CIR_LSB   = 0;
localparam integer LQ_MROW_CBS_LSB   = 24;
localparam integer LQ_MROW_EIR_LSB   = 48;
localparam integer LQ_MROW_EBS_LSB   = 72;
localparam integer LQ_MROW_CFG_LSB   = 96;
localparam integer LQ_MROW_INCC_LSB  = 101;
localparam integer LQ_MROW_INCE_LSB  = 133;
localparam integer LQ_MROW_TOLC_LSB  = 165;
localparam integer LQ_MROW_TOLE_LSB  = 211;
localparam integer LQ_MROW_RATIO_LSB = 257;
localparam integer LQ_MROW_W         = 289;

// ----------------------------------------------------------------------------
// State RAM row
// ----------------------------------------------------------------------------
localparam integer LQ_MSTATE_TATC_LSB   = 0;
localparam integer LQ_MSTATE_TATE_LSB   = 48;
localparam integer LQ_MSTATE_GREEN_LSB  = 96;
localparam integer LQ_MSTATE_YELLOW_LSB = 128;
localparam integer LQ_MSTATE_RED_LSB    = 160;
localparam integer LQ_MSTATE_W          = 192;

// ----------------------------------------------------------------------------
// Command states
// ----------------------------------------------------------------------------
localparam integer LQ_MCMD_W       = 3;
localparam [2:0]   LQ_MCMD_IDLE    = 3'd0;
localparam [2:0]   LQ_MCMD_CALC    = 3'd1;
localparam [2:0]   LQ_MCMD_DRAIN   = 3'd2;
localparam [2:0]   LQ_MCMD_APPLY   = 3'd3;
localparam [2:0]   LQ_MCMD_FETCH   = 3'd4;
localparam [2:0]   LQ_MCMD_COUNT   = 3'd5;

localparam integer LQ_MCALC_W      = 3;
localparam [2:0]   LQ_MCALC_IDLE   = 3'd0;
localparam [2:0]   LQ_MCALC_DIV_C  = 3'd1;
localparam [2:0]   LQ_MCALC_DIV_E  = 3'd2;
localparam [2:0]   LQ_MCALC_DIV_P  = 3'd3;
localparam [2:0]   LQ_MCALC_MUL_C  = 3'd4;
localparam [2:0]   LQ_MCALC_MUL_E  = 3'd5;
localparam [2:0]   LQ_MCALC_DONE   = 3'd6;

// verilator lint_on UNUSEDPARAM
