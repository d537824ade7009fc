// ============================================================================
// lq_buf_info.vh : frame fields carried from decision to commit
// ============================================================================
// verilator lint_off UNUSEDPARAM

localparam integer LQ_BINFO_LEARN_BIT   = 0;
localparam integer LQ_BINFO_SA_LSB      = 1;
localparam integer LQ_BINFO_VID_LSB     = 49;
localparam integer LQ_BINFO_PCP_LSB     = 61;
localparam integer LQ_BINFO_DEI_BIT     = 64;
localparam integer LQ_BINFO_NTAGS_LSB   = 65;
localparam integer LQ_BINFO_PTP_BIT     = 67;
localparam integer LQ_BINFO_UNTAG_LSB   = 68;
localparam integer LQ_BINFO_ARRIVAL_LSB = 79;
localparam integer LQ_BINFO_ITIME_LSB   = 103;
localparam integer LQ_BINFO_METV_BIT    = 135;
localparam integer LQ_BINFO_METER_LSB   = 136;
localparam integer LQ_BINFO_FILTV_BIT   = 144;
localparam integer LQ_BINFO_FILTER_LSB  = 145;
localparam integer LQ_BINFO_MAXSDU_LSB  = 153;
localparam integer LQ_BINFO_W           = 164;

// verilator lint_on UNUSEDPARAM
