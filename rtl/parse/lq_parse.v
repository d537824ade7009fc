// ============================================================================
// lq_parse.v : header captures, header arbiter and classifier
// ============================================================================

module lq_parse #(
    parameter integer LQ_HAS_PSFP = 1
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [  10:0] rx_fire,
    input  wire [ 703:0] rx_data,
    input  wire [  10:0] rx_sof,
    input  wire [  10:0] rx_eof,
    input  wire [  43:0] rx_nbytes,
    input  wire [1209:0] rx_stamp,
    input  wire [ 175:0] rx_meta,
    output reg           hdr_valid,
    output reg  [ 335:0] hdr_rec,
    output reg           ts_valid,
    output reg  [   3:0] ts_port,
    output reg  [   3:0] ts_msg,
    output reg  [  15:0] ts_seq,
    output reg  [ 109:0] ts_stamp,
    input  wire          rb_req,
    input  wire          rb_wr,
    input  wire [  11:0] rb_addr,
    input  wire [  31:0] rb_wdata,
    output reg           rb_ack,
    output reg           rb_err,
    output reg  [  31:0] rb_rdata,
    output wire          init_done
);

  `include "lq_defs.vh"
  `include "lq_regs.vh"

  // header FIFO entry, LSB first
  localparam integer ENTRY_HEADER_LSB = 0;
  localparam integer ENTRY_SEQ_LSB = 192;
  localparam integer ENTRY_COUNT_LSB = 208;
  localparam integer ENTRY_COUNT_W = 6;
  localparam integer ENTRY_STAMP_LSB = 214;
  localparam integer ENTRY_META_LSB = 324;
  localparam integer ENTRY_W = 340;

  localparam integer DEPTH_1G = 2;
  localparam integer DEPTH_FAST = 4;
  localparam integer NHIGH = 3;

  localparam [15:0] CTAG_TPID = 16'h8100;
  localparam [1:0] PHASE_ARBITRATE = 2'd0;
  localparam [1:0] PHASE_DECODE = 2'd1;

  localparam [14:0] CFG_RESET = 15'h0001;
  localparam [23:0] MAP_RESET = 24'hFAC688;
  localparam [15:0] PTP_RESET = 16'h88F7;
  localparam [15:0] STAG_RESET = 16'h88A8;

  // ==========================================================================
  // Configuration registers
  // ==========================================================================
  reg [14:0] cfg_q         [0:LQ_NPORT-1];
  reg [23:0] map_q         [0:LQ_NPORT-1];
  reg [15:0] ptp_etype_q;
  reg [15:0] stag_tpid_q;
  reg [31:0] stream_key0_q;
  reg [28:0] stream_key1_q;
  reg [ 7:0] stream_data_q;

  // ==========================================================================
  // Slot phase
  // ==========================================================================
  reg [ 1:0] phase_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= 2'd0;
    end else begin
      phase_q <= phase_q + 2'd1;
    end
  end

  // ==========================================================================
  // Per-port captures
  // ==========================================================================
  wire [LQ_NPORT-1:0] head_valid;
  wire [ ENTRY_W-1:0] head_entry [0:LQ_NPORT-1];
  wire [LQ_NPORT-1:0] pop;
  // Overflow is observed by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LQ_NPORT-1:0] overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar port;
  generate
    for (port = 0; port < LQ_NPORT; port = port + 1) begin : g_capture
      lq_parse_capture #(
          .DEPTH  ((port >= LQ_PORT_10G0) ? DEPTH_FAST : DEPTH_1G),
          .ENTRY_W(ENTRY_W)
      ) u_capture (
          .clk       (clk),
          .rst_n     (rst_n),
          .rx_fire   (rx_fire[port]),
          .rx_data   (rx_data[port*LQ_WORD_W+:LQ_WORD_W]),
          .rx_sof    (rx_sof[port]),
          .rx_eof    (rx_eof[port]),
          .rx_nbytes (rx_nbytes[port*LQ_NBYTES_W+:LQ_NBYTES_W]),
          .rx_stamp  (rx_stamp[port*LQ_STAMP_W+:LQ_STAMP_W]),
          .rx_meta   (rx_meta[port*LQ_META_W+:LQ_META_W]),
          .stag_tpid (stag_tpid_q),
          .ptp_etype (ptp_etype_q),
          .pop       (pop[port]),
          .head_valid(head_valid[port]),
          .head_entry(head_entry[port]),
          .overflow  (overflow[port])
      );
    end
  endgenerate

  // ==========================================================================
  // Arbiter
  // ==========================================================================
  // 10G and host ports round-robin among themselves ahead of the 1G ports,
  // which round-robin among themselves. After each host grant the host waits
  // for the next 1G grant while a 1G header waits, because the host port can
  // send short frames far faster than the header pipeline takes them.
  reg     [          1:0] high_ptr_q;
  reg                     host_yield_q;
  reg     [          2:0] low_ptr_q;
  reg                     grant_any;
  reg     [LQ_PORT_W-1:0] grant_port;
  reg                     grant_high;
  reg     [          1:0] high_index;
  reg     [          2:0] low_index;
  reg                     high_found;
  reg                     low_found;
  integer                 step;
  reg     [          2:0] high_try;
  reg     [          2:0] low_try;

  // 10G and host heads, padded to four so every index is in range
  wire                    low_waiting = |head_valid[LQ_N1G-1:0];
  wire                    host_valid = head_valid[LQ_PORT_HOST] && !(host_yield_q && low_waiting);
  wire    [          3:0] high_valid = {1'b0, host_valid, head_valid[LQ_PORT_10G1:LQ_PORT_10G0]};

  always @(*) begin
    high_found = 1'b0;
    low_found  = 1'b0;
    high_index = 2'd0;
    low_index  = 3'd0;
    for (step = 0; step < NHIGH; step = step + 1) begin
      high_try = {1'b0, high_ptr_q} + step[2:0];
      if (high_try >= NHIGH[2:0]) begin
        high_try = high_try - NHIGH[2:0];
      end
      if (!high_found && high_valid[high_try[1:0]]) begin
        high_found = 1'b1;
        high_index = high_try[1:0];
      end
    end
    for (step = 0; step < LQ_N1G; step = step + 1) begin
      low_try = low_ptr_q + step[2:0];
      if (!low_found && head_valid[{1'b0, low_try}]) begin
        low_found = 1'b1;
        low_index = low_try;
      end
    end
    grant_any  = (phase_q == PHASE_ARBITRATE) && (high_found || low_found);
    grant_high = high_found;
    grant_port = high_found ? LQ_PORT_10G0[LQ_PORT_W-1:0] + {2'd0, high_index} : {1'b0, low_index};
  end

  genvar pop_port;
  generate
    for (pop_port = 0; pop_port < LQ_NPORT; pop_port = pop_port + 1) begin : g_pop
      assign pop[pop_port] = grant_any && (grant_port == pop_port);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_ptr_q   <= 2'd0;
      low_ptr_q    <= 3'd0;
      host_yield_q <= 1'b0;
    end else if (grant_any) begin
      if (grant_high) begin
        high_ptr_q <= (high_index == NHIGH[1:0] - 2'd1) ? 2'd0 : high_index + 2'd1;
        if (grant_port == LQ_PORT_HOST[LQ_PORT_W-1:0]) begin
          host_yield_q <= 1'b1;
        end
      end else begin
        low_ptr_q    <= low_index + 3'd1;
        host_yield_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Stage 1: granted header
  // ==========================================================================
  reg                 s1_valid_q;
  reg [LQ_PORT_W-1:0] s1_port_q;
  reg [  ENTRY_W-1:0] s1_entry_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_port_q  <= {LQ_PORT_W{1'b0}};
    end else begin
      s1_valid_q <= grant_any;
      if (grant_any) begin
        s1_port_q <= grant_port;
      end
    end
  end

  // granted head, a mux over the eleven ports
  reg     [ENTRY_W-1:0] grant_entry;
  integer               grant_index;
  always @(*) begin
    grant_entry = {ENTRY_W{1'b0}};
    for (grant_index = 0; grant_index < LQ_NPORT; grant_index = grant_index + 1) begin
      if (grant_port == grant_index[LQ_PORT_W-1:0]) begin
        grant_entry = head_entry[grant_index];
      end
    end
  end

  always @(posedge clk) begin
    if (grant_any) begin
      s1_entry_q <= grant_entry;
    end
  end

  // ==========================================================================
  // Stage 2: tags, VLAN, class and PTP fields
  // ==========================================================================
  function [7:0] header_byte;
    input [ENTRY_W-1:0] entry;
    input integer index;
    begin
      header_byte = entry[ENTRY_HEADER_LSB+index*8+:8];
    end
  endfunction

  wire [ENTRY_COUNT_W-1:0] seen = s1_entry_q[ENTRY_COUNT_LSB+:ENTRY_COUNT_W];
  wire [15:0] tpid_outer = {header_byte(s1_entry_q, 12), header_byte(s1_entry_q, 13)};
  wire [15:0] tpid_inner = {header_byte(s1_entry_q, 16), header_byte(s1_entry_q, 17)};
  wire [15:0] tci = {header_byte(s1_entry_q, 14), header_byte(s1_entry_q, 15)};
  wire [15:0] type_far = {header_byte(s1_entry_q, 20), header_byte(s1_entry_q, 21)};
  reg [14:0] port_cfg;
  reg [23:0] port_map;
  integer cfg_index;
  always @(*) begin
    port_cfg = CFG_RESET;
    port_map = MAP_RESET;
    for (cfg_index = 0; cfg_index < LQ_NPORT; cfg_index = cfg_index + 1) begin
      if (s1_port_q == cfg_index[LQ_PORT_W-1:0]) begin
        port_cfg = cfg_q[cfg_index];
        port_map = map_q[cfg_index];
      end
    end
  end
  wire [LQ_META_W-1:0] meta = s1_entry_q[ENTRY_META_LSB+:LQ_META_W];

  wire outer_tag = (seen >= 6'd14) && (tpid_outer == CTAG_TPID || tpid_outer == stag_tpid_q);
  wire inner_tag = outer_tag && (seen >= 6'd18) && (tpid_inner == CTAG_TPID);
  wire [1:0] ntags = {1'b0, outer_tag} + {1'b0, inner_tag};
  wire [15:0] etype = !outer_tag ? tpid_outer : !inner_tag ? tpid_inner : type_far;
  wire [5:0] etype_end = 6'd14 + {2'd0, ntags, 2'd0};
  wire header_short = (seen < etype_end);
  wire ptp_type = !header_short && (etype == ptp_etype_q);
  wire ptp_short = ptp_type && (seen < etype_end + 6'd32);
  wire [ 3:0] ptp_first = !outer_tag ? s1_entry_q[14*8+:4] :
                          !inner_tag ? s1_entry_q[18*8+:4] : s1_entry_q[22*8+:4];
  wire [11:0] tag_vid = tci[11:0];
  wire [11:0] vid = (!outer_tag || tag_vid == 12'd0) ? port_cfg[11:0] : tag_vid;
  wire [2:0] pcp = outer_tag ? tci[15:13] : port_cfg[14:12];
  wire dei = outer_tag && tci[12];
  wire direct = (s1_port_q == LQ_PORT_HOST[LQ_PORT_W-1:0]) && meta[LQ_META_DIRECT_BIT];
  wire [2:0] mapped_class = port_map[pcp*3+:3];
  wire [2:0] frame_class = direct ? meta[LQ_META_CLASS_LSB+:LQ_CLASS_W] : mapped_class;
  // The host's tuser carries a 10-bit mask, ports 0 to 9.
  wire [LQ_PMASK_W-1:0] direct_mask = direct ? {1'b0, meta[LQ_META_MASK_LSB+:LQ_NETH]} : {LQ_PMASK_W{1'b0}};

  reg [LQ_PREC_W-1:0] s2_record_q;
  reg s2_valid_q;

  wire [47:0] s1_da = {
    header_byte(s1_entry_q, 0),
    header_byte(s1_entry_q, 1),
    header_byte(s1_entry_q, 2),
    header_byte(s1_entry_q, 3),
    header_byte(s1_entry_q, 4),
    header_byte(s1_entry_q, 5)
  };
  wire [47:0] s1_sa = {
    header_byte(s1_entry_q, 6),
    header_byte(s1_entry_q, 7),
    header_byte(s1_entry_q, 8),
    header_byte(s1_entry_q, 9),
    header_byte(s1_entry_q, 10),
    header_byte(s1_entry_q, 11)
  };

  reg [LQ_PREC_W-1:0] s1_record;
  always @(*) begin
    s1_record                                       = {LQ_PREC_W{1'b0}};
    s1_record[LQ_PREC_PORT_LSB+:LQ_PREC_PORT_W]     = s1_port_q;
    s1_record[LQ_PREC_DA_LSB+:LQ_PREC_DA_W]         = s1_da;
    s1_record[LQ_PREC_SA_LSB+:LQ_PREC_SA_W]         = s1_sa;
    s1_record[LQ_PREC_VID_LSB+:LQ_PREC_VID_W]       = vid;
    s1_record[LQ_PREC_PCP_LSB+:LQ_PREC_PCP_W]       = pcp;
    s1_record[LQ_PREC_DEI_BIT]                      = dei;
    s1_record[LQ_PREC_CLASS_LSB+:LQ_PREC_CLASS_W]   = frame_class;
    s1_record[LQ_PREC_NTAGS_LSB+:LQ_PREC_NTAGS_W]   = ntags;
    s1_record[LQ_PREC_ETYPE_LSB+:LQ_PREC_ETYPE_W]   = etype;
    s1_record[LQ_PREC_PTP_BIT]                      = ptp_type && !ptp_short;
    s1_record[LQ_PREC_PTPMSG_LSB+:LQ_PREC_PTPMSG_W] = ptp_first[3:0];
    s1_record[LQ_PREC_PTPSEQ_LSB+:LQ_PREC_PTPSEQ_W] = s1_entry_q[ENTRY_SEQ_LSB+:16];
    s1_record[LQ_PREC_SHORT_BIT]                    = header_short || ptp_short;
    s1_record[LQ_PREC_STAMP_LSB+:LQ_PREC_STAMP_W]   = s1_entry_q[ENTRY_STAMP_LSB+:LQ_STAMP_W];
    s1_record[LQ_PREC_DIRECT_BIT]                   = direct;
    s1_record[LQ_PREC_DMASK_LSB+:LQ_PREC_DMASK_W]   = direct_mask;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else if (phase_q == PHASE_DECODE) begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always @(posedge clk) begin
    if (phase_q == PHASE_DECODE && s1_valid_q) begin
      s2_record_q <= s1_record;
    end
  end

  // ==========================================================================
  // Stages 3 to 5: stream identification
  // ==========================================================================
  wire        stream_hit;
  wire [ 7:0] stream_handle;
  wire        stream_busy;
  wire        stream_done;
  wire        stream_ok;
  wire        stream_fail;
  wire [ 9:0] stream_result_index;
  wire [47:0] stream_result_mac;
  wire [11:0] stream_result_vid;
  wire        stream_result_source;
  wire [ 7:0] stream_result_data;
  wire        stream_start;
  wire        stream_init_done;

  generate
    if (LQ_HAS_PSFP != 0) begin : g_stream
      lq_parse_str u_stream (
          .clk             (clk),
          .rst_n           (rst_n),
          .phase           (phase_q),
          .lookup_valid    (s2_valid_q),
          .lookup_da       (s2_record_q[LQ_PREC_DA_LSB+:LQ_PREC_DA_W]),
          .lookup_sa       (s2_record_q[LQ_PREC_SA_LSB+:LQ_PREC_SA_W]),
          .lookup_vid      (s2_record_q[LQ_PREC_VID_LSB+:LQ_PREC_VID_W]),
          .lookup_hit      (stream_hit),
          .lookup_handle   (stream_handle),
          .op_start        (stream_start),
          .op_code         (rb_wdata[2:0]),
          .op_index        (rb_wdata[25:16]),
          .op_mac          ({stream_key1_q[15:0], stream_key0_q}),
          .op_vid          (stream_key1_q[27:16]),
          .op_source       (stream_key1_q[28]),
          .op_data         (stream_data_q),
          .op_busy         (stream_busy),
          .op_done         (stream_done),
          .op_ok           (stream_ok),
          .op_fail         (stream_fail),
          .op_result_index (stream_result_index),
          .op_result_mac   (stream_result_mac),
          .op_result_vid   (stream_result_vid),
          .op_result_source(stream_result_source),
          .op_result_data  (stream_result_data),
          .init_done       (stream_init_done)
      );
    end else begin : g_no_stream
      assign stream_hit           = 1'b0;
      assign stream_handle        = 8'd0;
      assign stream_busy          = 1'b0;
      assign stream_done          = 1'b0;
      assign stream_ok            = 1'b0;
      assign stream_fail          = 1'b0;
      assign stream_result_index  = 10'd0;
      assign stream_result_mac    = 48'd0;
      assign stream_result_vid    = 12'd0;
      assign stream_result_source = 1'b0;
      assign stream_result_data   = 8'd0;
      // no table to sweep: ready from the first cycle after reset
      reg ready_q;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ready_q <= 1'b0;
        end else begin
          ready_q <= 1'b1;
        end
      end
      assign stream_init_done = ready_q;
    end
  endgenerate

  // output, phase 1 of the following slot, before stage 2 is reloaded
  wire out_load = s2_valid_q && (phase_q == PHASE_DECODE);

  reg [LQ_PREC_W-1:0] out_rec;
  always @(*) begin
    out_rec = s2_record_q;
    out_rec[LQ_PREC_STRV_BIT] = stream_hit;
    out_rec[LQ_PREC_STRH_LSB+:LQ_PREC_STRH_W] = stream_hit ? stream_handle : 8'd0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_valid <= 1'b0;
      ts_valid  <= 1'b0;
      ts_port   <= 4'd0;
      ts_msg    <= 4'd0;
      ts_seq    <= 16'd0;
    end else begin
      hdr_valid <= out_load;
      ts_valid  <= out_load && s2_record_q[LQ_PREC_PTP_BIT] &&
                   (s2_record_q[LQ_PREC_PORT_LSB+:LQ_PREC_PORT_W] < LQ_NETH[LQ_PORT_W-1:0]);
      if (out_load) begin
        ts_port <= s2_record_q[LQ_PREC_PORT_LSB+:LQ_PREC_PORT_W];
        ts_msg  <= s2_record_q[LQ_PREC_PTPMSG_LSB+:LQ_PREC_PTPMSG_W];
        ts_seq  <= s2_record_q[LQ_PREC_PTPSEQ_LSB+:LQ_PREC_PTPSEQ_W];
      end
    end
  end

  always @(posedge clk) begin
    if (out_load) begin
      hdr_rec  <= out_rec;
      ts_stamp <= s2_record_q[LQ_PREC_STAMP_LSB+:LQ_PREC_STAMP_W];
    end
  end

  // ==========================================================================
  // Register window
  // ==========================================================================
  localparam [11:0] PORT_SPAN = 12'h0B0;

  wire        in_port_window = (rb_addr < PORT_SPAN) && (rb_addr[3:0] == LQ_PARSE_CFG[3:0] ||
                                                         rb_addr[3:0] == LQ_PARSE_PCP_MAP[3:0]);
  wire [3:0] reg_port = rb_addr[7:4];
  wire        is_stream = (rb_addr == LQ_STR_KEY0[11:0]) || (rb_addr == LQ_STR_KEY1[11:0]) ||
                       (rb_addr == LQ_STR_DATA[11:0]) || (rb_addr == LQ_STR_CMD[11:0]) ||
                       (rb_addr == LQ_STR_STATUS[11:0]);
  wire stream_present = (LQ_HAS_PSFP != 0);
  wire        mapped = in_port_window || rb_addr == LQ_PARSE_PTP_ETYPE[11:0] ||
                       rb_addr == LQ_PARSE_STAG_TPID[11:0] || (is_stream && stream_present);

  assign stream_start = rb_req && rb_wr && stream_present && (rb_addr == LQ_STR_CMD[11:0]) && !stream_busy;

  reg            stream_status_ok_q;
  reg            stream_status_fail_q;
  reg     [ 9:0] stream_status_index_q;
  reg     [ 2:0] stream_op_q;

  reg     [14:0] reg_cfg;
  reg     [23:0] reg_map;
  integer        reg_index;
  always @(*) begin
    reg_cfg = 15'd0;
    reg_map = 24'd0;
    for (reg_index = 0; reg_index < LQ_NPORT; reg_index = reg_index + 1) begin
      if (reg_port == reg_index[3:0]) begin
        reg_cfg = cfg_q[reg_index];
        reg_map = map_q[reg_index];
      end
    end
  end

  reg [31:0] read_value;
  always @(*) begin
    read_value = 32'd0;
    if (in_port_window) begin
      if (rb_addr[3:0] == LQ_PARSE_CFG[3:0]) begin
        read_value = {17'd0, reg_cfg};
      end else begin
        read_value = {8'd0, reg_map};
      end
    end else begin
      case (rb_addr)
        LQ_PARSE_PTP_ETYPE[11:0]: read_value = {16'd0, ptp_etype_q};
        LQ_PARSE_STAG_TPID[11:0]: read_value = {16'd0, stag_tpid_q};
        LQ_STR_KEY0[11:0]: read_value = stream_key0_q;
        LQ_STR_KEY1[11:0]: read_value = {3'd0, stream_key1_q};
        LQ_STR_DATA[11:0]: read_value = {24'd0, stream_data_q};
        LQ_STR_STATUS[11:0]:
        read_value = {
          6'd0,
          stream_status_index_q,
          13'd0,
          stream_status_fail_q,
          stream_status_ok_q,
          stream_busy || stream_done
        };
        default: read_value = 32'd0;
      endcase
    end
  end

  integer cfg_port;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (cfg_port = 0; cfg_port < LQ_NPORT; cfg_port = cfg_port + 1) begin
        cfg_q[cfg_port] <= CFG_RESET;
        map_q[cfg_port] <= MAP_RESET;
      end
      ptp_etype_q           <= PTP_RESET;
      stag_tpid_q           <= STAG_RESET;
      stream_key0_q         <= 32'd0;
      stream_key1_q         <= 29'd0;
      stream_data_q         <= 8'd0;
      stream_status_ok_q    <= 1'b0;
      stream_status_fail_q  <= 1'b0;
      stream_status_index_q <= 10'd0;
      stream_op_q           <= 3'd0;
      rb_ack                <= 1'b0;
      rb_err                <= 1'b0;
      rb_rdata              <= 32'd0;
    end else begin
      rb_ack <= rb_req;
      if (rb_req) begin
        rb_err   <= !mapped;
        rb_rdata <= (mapped && !rb_wr) ? read_value : 32'd0;
      end
      if (rb_req && rb_wr && mapped) begin
        if (in_port_window) begin
          if (rb_addr[3:0] == LQ_PARSE_CFG[3:0]) begin
            cfg_q[reg_port] <= rb_wdata[14:0];
          end else begin
            map_q[reg_port] <= rb_wdata[23:0];
          end
        end
        case (rb_addr)
          LQ_PARSE_PTP_ETYPE[11:0]: ptp_etype_q <= rb_wdata[15:0];
          LQ_PARSE_STAG_TPID[11:0]: stag_tpid_q <= rb_wdata[15:0];
          LQ_STR_KEY0[11:0]:        stream_key0_q <= rb_wdata;
          LQ_STR_KEY1[11:0]:        stream_key1_q <= rb_wdata[28:0];
          LQ_STR_DATA[11:0]:        stream_data_q <= rb_wdata[7:0];
          default:                  ;
        endcase
      end
      if (stream_start) begin
        stream_status_ok_q   <= 1'b0;
        stream_status_fail_q <= 1'b0;
        stream_op_q          <= rb_wdata[2:0];
      end
      if (stream_done) begin
        stream_status_ok_q    <= stream_ok;
        stream_status_fail_q  <= stream_fail;
        stream_status_index_q <= stream_result_index;
        if (stream_ok && stream_op_q == LQ_TBL_OP_LOOKUP[2:0]) begin
          stream_data_q <= stream_result_data;
        end
        if (stream_op_q == LQ_TBL_OP_READ[2:0]) begin
          stream_key0_q <= stream_result_mac[31:0];
          stream_key1_q <= {stream_result_source, stream_result_vid, stream_result_mac[47:32]};
          stream_data_q <= stream_result_data;
        end
      end
    end
  end

  assign init_done = stream_init_done;

endmodule
