// ============================================================================
// tb_lq_parse.sv : parser testbench with hand-built frames
// ============================================================================

`timescale 1ns / 1ps

module tb_lq_parse;

  `include "lq_defs.vh"
  `include "lq_regs.vh"

  localparam int NPORT = 11;
`ifdef LQ_TB_REDUCED
  localparam bit HAS_PSFP = 1'b0;
`else
  localparam bit HAS_PSFP = 1'b1;
`endif

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic          clk = 1'b0;
  logic          rst_n = 1'b0;
  logic [  10:0] rx_fire;
  logic [ 703:0] rx_data;
  logic [  10:0] rx_sof;
  logic [  10:0] rx_eof;
  logic [  43:0] rx_nbytes;
  logic [1209:0] rx_stamp;
  logic [ 175:0] rx_meta;
  logic          hdr_valid;
  logic [ 335:0] hdr_rec;
  logic          ts_valid;
  logic [   3:0] ts_port;
  logic [   3:0] ts_msg;
  logic [  15:0] ts_seq;
  logic [ 109:0] ts_stamp;
  logic          rb_req = 1'b0;
  logic          rb_wr = 1'b0;
  logic [  11:0] rb_addr = '0;
  logic [  31:0] rb_wdata = '0;
  logic          rb_ack;
  logic          rb_err;
  logic [  31:0] rb_rdata;
  logic          init_done;

  always #1.5 clk = ~clk;

  lq_parse #(
      .LQ_HAS_PSFP(HAS_PSFP)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .rx_fire  (rx_fire),
      .rx_data  (rx_data),
      .rx_sof   (rx_sof),
      .rx_eof   (rx_eof),
      .rx_nbytes(rx_nbytes),
      .rx_stamp (rx_stamp),
      .rx_meta  (rx_meta),
      .hdr_valid(hdr_valid),
      .hdr_rec  (hdr_rec),
      .ts_valid (ts_valid),
      .ts_port  (ts_port),
      .ts_msg   (ts_msg),
      .ts_seq   (ts_seq),
      .ts_stamp (ts_stamp),
      .rb_req   (rb_req),
      .rb_wr    (rb_wr),
      .rb_addr  (rb_addr),
      .rb_wdata (rb_wdata),
      .rb_ack   (rb_ack),
      .rb_err   (rb_err),
      .rb_rdata (rb_rdata),
      .init_done(init_done)
  );

  // per-port drive signals, packed onto the buses
  logic         p_fire  [NPORT];
  logic [ 63:0] p_data  [NPORT];
  logic         p_sof   [NPORT];
  logic         p_eof   [NPORT];
  logic [  3:0] p_nbytes[NPORT];
  logic [109:0] p_stamp [NPORT];
  logic [ 15:0] p_meta  [NPORT];

  always_comb begin
    for (int p = 0; p < NPORT; p++) begin
      rx_fire[p]           = p_fire[p];
      rx_data[p*64+:64]    = p_data[p];
      rx_sof[p]            = p_sof[p];
      rx_eof[p]            = p_eof[p];
      rx_nbytes[p*4+:4]    = p_nbytes[p];
      rx_stamp[p*110+:110] = p_stamp[p];
      rx_meta[p*16+:16]    = p_meta[p];
    end
  end

  // ==========================================================================
  // Model configuration
  // ==========================================================================
  bit [11:0] pvid_m            [NPORT];
  bit [ 2:0] dpcp_m            [NPORT];
  bit [23:0] map_m             [NPORT];
  bit [15:0] stag_m = 16'h88A8;
  bit [15:0] ptp_m = 16'h88F7;
  bit [ 7:0] stream_m          [bit     [60:0]];
  int        errors = 0;
  int        checks = 0;

  task automatic check(input bit cond, input string what);
    checks++;
    if (!cond) begin
      $error("%s", what);
      errors++;
    end
  endtask

  // ==========================================================================
  // Register bus
  // ==========================================================================
  task automatic rb_write(input bit [11:0] addr, input bit [31:0] data,
                          input bit expect_err = 1'b0);
    @(posedge clk);
    rb_req   <= 1'b1;
    rb_wr    <= 1'b1;
    rb_addr  <= addr;
    rb_wdata <= data;
    @(posedge clk);
    rb_req <= 1'b0;
    while (!rb_ack) @(posedge clk);
    check(rb_err == expect_err, $sformatf("write 0x%03h: error %0b", addr, rb_err));
  endtask

  task automatic rb_read(input bit [11:0] addr, output bit [31:0] data,
                         input bit expect_err = 1'b0);
    @(posedge clk);
    rb_req  <= 1'b1;
    rb_wr   <= 1'b0;
    rb_addr <= addr;
    @(posedge clk);
    rb_req <= 1'b0;
    while (!rb_ack) @(posedge clk);
    data = rb_rdata;
    check(rb_err == expect_err, $sformatf("read 0x%03h: error %0b", addr, rb_err));
  endtask

  task automatic str_op(input bit [2:0] op, input bit [47:0] mac, input bit [11:0] vid,
                        input bit src, input bit [7:0] data, input bit [9:0] index,
                        output bit [31:0] status);
    rb_write(LQ_STR_KEY0[11:0], mac[31:0]);
    rb_write(LQ_STR_KEY1[11:0], {3'd0, src, vid, mac[47:32]});
    rb_write(LQ_STR_DATA[11:0], {24'd0, data});
    rb_write(LQ_STR_CMD[11:0], {6'd0, index, 13'd0, op});
    do rb_read(LQ_STR_STATUS[11:0], status); while (status[0]);
  endtask

  // stream set: XOR of the 64-bit key {3'b0, source, VID, MAC} in bytes
  function automatic int str_hash(bit [47:0] mac, bit [11:0] vid, bit src);
    bit [63:0] key = {3'b0, src, vid, mac};
    bit [ 7:0] h = '0;
    for (int i = 0; i < 8; i++) h ^= key[i*8+:8];
    return int'(h);
  endfunction

  // ==========================================================================
  // Frames
  // ==========================================================================
  typedef byte unsigned bytes_t[$];

  typedef struct {
    bytes_t    data;
    bit [109:0] stamp;
    bit [15:0] meta;
  } frame_t;

  frame_t port_frames   [NPORT] [$];
  int     port_word_gap [NPORT];
  // idle cycles between frames, at least the preamble and gap of a short frame
  int     port_frame_gap[NPORT];

  // tag kinds: 0 none, 1 C, 2 S, 3 S+C, 4 C+C, 5 C with VID 0, 6 S+S
  function automatic bytes_t make_frame(
      bit [47:0] da, bit [47:0] sa, int tags, bit [15:0] tci_outer, bit [15:0] tci_inner,
      bit [15:0] etype, int total, bit [3:0] msg = 0, bit [15:0] seq = 0);
    bytes_t b;
    for (int i = 5; i >= 0; i--) b.push_back(da[i*8+:8]);
    for (int i = 5; i >= 0; i--) b.push_back(sa[i*8+:8]);
    case (tags)
      1: begin
        b.push_back(8'h81);
        b.push_back(8'h00);
        b.push_back(tci_outer[15:8]);
        b.push_back(tci_outer[7:0]);
      end
      5: begin
        b.push_back(8'h81);
        b.push_back(8'h00);
        b.push_back({tci_outer[15:12], 4'h0});
        b.push_back(8'h00);
      end
      2: begin
        b.push_back(stag_m[15:8]);
        b.push_back(stag_m[7:0]);
        b.push_back(tci_outer[15:8]);
        b.push_back(tci_outer[7:0]);
      end
      3, 6: begin
        b.push_back(stag_m[15:8]);
        b.push_back(stag_m[7:0]);
        b.push_back(tci_outer[15:8]);
        b.push_back(tci_outer[7:0]);
        if (tags == 3) begin
          b.push_back(8'h81);
          b.push_back(8'h00);
        end else begin
          b.push_back(stag_m[15:8]);
          b.push_back(stag_m[7:0]);
        end
        b.push_back(tci_inner[15:8]);
        b.push_back(tci_inner[7:0]);
      end
      4: begin
        b.push_back(8'h81);
        b.push_back(8'h00);
        b.push_back(tci_outer[15:8]);
        b.push_back(tci_outer[7:0]);
        b.push_back(8'h81);
        b.push_back(8'h00);
        b.push_back(tci_inner[15:8]);
        b.push_back(tci_inner[7:0]);
      end
      default: ;
    endcase
    b.push_back(etype[15:8]);
    b.push_back(etype[7:0]);
    begin
      int ptp_start = b.size();
      while (b.size() < 14 + 8 + 64) b.push_back(8'($urandom));
      b[ptp_start][3:0] = msg;
      b[ptp_start+30]   = seq[15:8];
      b[ptp_start+31]   = seq[7:0];
    end
    while (b.size() > total) void'(b.pop_back());
    while (b.size() < total) b.push_back(8'($urandom));
    return b;
  endfunction

  // ==========================================================================
  // Expected record, written from the classification rules
  // ==========================================================================
  function automatic void expect_rec(int port, frame_t f, output bit [335:0] rec,
                                     output bit [335:0] care);
    int        len = f.data.size();
    bit [ 7:0] hb                  [64];
    bit [15:0] t1;
    bit [15:0] t2;
    int        n;
    bit [15:0] etype;
    bit [15:0] tci;
    bit        hdr_short;
    bit        ptp_type;
    bit        ptp_short;
    bit [11:0] vid;
    bit [ 2:0] pcp;
    bit        dei;
    bit        direct;
    bit [ 2:0] cls;
    bit [47:0] da;
    bit [47:0] sa;
    int        lsat;
    for (int i = 0; i < 64; i++) hb[i] = (i < len) ? f.data[i] : 8'h00;
    lsat = (len > 63) ? 63 : len;
    t1 = {hb[12], hb[13]};
    t2 = {hb[16], hb[17]};
    n = 0;
    if (lsat >= 14 && (t1 == 16'h8100 || t1 == stag_m)) begin
      n = 1;
      if (lsat >= 18 && t2 == 16'h8100) n = 2;
    end
    etype                       = {hb[12+4*n], hb[13+4*n]};
    tci                         = {hb[14], hb[15]};
    hdr_short                   = lsat < 14 + 4 * n;
    ptp_type                    = !hdr_short && etype == ptp_m;
    ptp_short                   = ptp_type && lsat < 14 + 4 * n + 32;
    vid                         = (n == 0 || tci[11:0] == 0) ? pvid_m[port] : tci[11:0];
    pcp                         = (n == 0) ? dpcp_m[port] : tci[15:13];
    dei                         = (n != 0) && tci[12];
    direct                      = (port == 10) && f.meta[15];
    cls                         = direct ? f.meta[12:10] : map_m[port][pcp*3+:3];
    da                          = {hb[0], hb[1], hb[2], hb[3], hb[4], hb[5]};
    sa                          = {hb[6], hb[7], hb[8], hb[9], hb[10], hb[11]};
    rec                         = '0;
    rec[LQ_PREC_PORT_LSB+:4]    = 4'(port);
    rec[LQ_PREC_DA_LSB+:48]     = da;
    rec[LQ_PREC_SA_LSB+:48]     = sa;
    rec[LQ_PREC_VID_LSB+:12]    = vid;
    rec[LQ_PREC_PCP_LSB+:3]     = pcp;
    rec[LQ_PREC_DEI_BIT]        = dei;
    rec[LQ_PREC_CLASS_LSB+:3]   = cls;
    rec[LQ_PREC_NTAGS_LSB+:2]   = 2'(n);
    rec[LQ_PREC_ETYPE_LSB+:16]  = etype;
    rec[LQ_PREC_PTP_BIT]        = ptp_type && !ptp_short;
    rec[LQ_PREC_PTPMSG_LSB+:4]  = hb[14+4*n][3:0];
    rec[LQ_PREC_PTPSEQ_LSB+:16] = {hb[14+4*n+30], hb[14+4*n+31]};
    rec[LQ_PREC_SHORT_BIT]      = hdr_short || ptp_short;
    rec[LQ_PREC_STAMP_LSB+:110] = f.stamp;
    rec[LQ_PREC_DIRECT_BIT]     = direct;
    rec[LQ_PREC_DMASK_LSB+:11]  = direct ? {1'b0, f.meta[9:0]} : 11'd0;
    if (stream_m.exists({1'b0, vid, da})) begin
      rec[LQ_PREC_STRV_BIT] = 1'b1;
      rec[LQ_PREC_STRH_LSB+:8] = stream_m[{1'b0, vid, da}];
    end else if (stream_m.exists({1'b1, vid, sa})) begin
      rec[LQ_PREC_STRV_BIT] = 1'b1;
      rec[LQ_PREC_STRH_LSB+:8] = stream_m[{1'b1, vid, sa}];
    end
    care = '1;
    if (!rec[LQ_PREC_PTP_BIT]) begin
      care[LQ_PREC_PTPMSG_LSB+:4]  = '0;
      care[LQ_PREC_PTPSEQ_LSB+:16] = '0;
    end
  endfunction

  // ==========================================================================
  // Drivers and monitor
  // ==========================================================================
  bit [335:0] exp_rec_q       [NPORT] [$];
  bit [335:0] exp_care_q      [NPORT] [$];
  int         sent            [NPORT];
  int         received        [NPORT];
  int         ts_seen = 0;
  int         ts_expected = 0;

  task automatic queue_frame(int port, bytes_t data, bit [15:0] meta = 16'h0);
    frame_t f;
    f.data  = data;
    f.stamp = {14'($urandom), 32'($urandom), 32'($urandom), 32'($urandom)};
    f.meta  = meta;
    port_frames[port].push_back(f);
  endtask

  for (genvar gp = 0; gp < NPORT; gp++) begin : g_drv
    initial begin
      p_fire[gp]   = 1'b0;
      p_data[gp]   = '0;
      p_sof[gp]    = 1'b0;
      p_eof[gp]    = 1'b0;
      p_nbytes[gp] = '0;
      p_stamp[gp]  = '0;
      p_meta[gp]   = '0;
      forever begin
        @(posedge clk);
        if (port_frames[gp].size() != 0 && init_done && rst_n) begin
          frame_t f;
          bit [335:0] rec;
          bit [335:0] care;
          int nwords;
          f = port_frames[gp].pop_front();
          // the expected record is taken with the configuration at the frame start
          expect_rec(gp, f, rec, care);
          exp_rec_q[gp].push_back(rec);
          exp_care_q[gp].push_back(care);
          if (rec[LQ_PREC_PTP_BIT] && gp < 10) ts_expected++;
          sent[gp]++;
          nwords = (f.data.size() + 7) / 8;
          frame_gen[gp] = reset_gen;
          for (int w = 0; w < nwords; w++) begin
            automatic bit [63:0] word = '0;
            automatic int nb = 0;
            // a core reset abandons the frame
            if (reset_gen != frame_gen[gp]) break;
            for (int k = 0; k < 8; k++) begin
              if (w * 8 + k < f.data.size()) begin
                word[k*8+:8] = f.data[w*8+k];
                nb++;
              end else begin
                word[k*8+:8] = 8'($urandom);
              end
            end
            p_fire[gp]   <= 1'b1;
            p_data[gp]   <= word;
            p_sof[gp]    <= (w == 0);
            p_eof[gp]    <= (w == nwords - 1);
            p_nbytes[gp] <= 4'(nb);
            p_stamp[gp]  <= (w == 0) ? f.stamp : 110'($urandom);
            p_meta[gp]   <= (w == 0) ? f.meta : 16'($urandom);
            @(posedge clk);
            p_fire[gp] <= 1'b0;
            repeat (port_word_gap[gp] - 1) @(posedge clk);
          end
          repeat (port_frame_gap[gp]) @(posedge clk);
        end
      end
    end
  end

  int         reset_gen = 0;
  int         frame_gen       [NPORT];
  bit [335:0] last_rec;
  int         cycle = 0;
  int         last_hdr = -100;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && hdr_valid) begin
      int port;
      bit [335:0] exp;
      bit [335:0] care;
      port = int'(hdr_rec[LQ_PREC_PORT_LSB+:4]);
      check(cycle - last_hdr >= 4, "header records closer than 4 cycles");
      last_hdr = cycle;
      if (port >= NPORT || exp_rec_q[port].size() == 0) begin
        $error("unexpected record for port %0d", port);
        errors++;
      end else begin
        exp  = exp_rec_q[port].pop_front();
        care = exp_care_q[port].pop_front();
        received[port]++;
        checks++;
        if ((hdr_rec & care) !== (exp & care)) begin
          $error(
              "port %0d record %0d: got/expected vid %03h/%03h pcp %0d/%0d dei %0b/%0b class %0d/%0d ntags %0d/%0d etype %04h/%04h ptp %0b/%0b msg %0h/%0h seq %04h/%04h short %0b/%0b strv %0b/%0b strh %02h/%02h direct %0b/%0b dmask %03h/%03h stamp %0b da %012h/%012h",
              port, received[port], hdr_rec[LQ_PREC_VID_LSB+:12], exp[LQ_PREC_VID_LSB+:12],
              hdr_rec[LQ_PREC_PCP_LSB+:3], exp[LQ_PREC_PCP_LSB+:3], hdr_rec[LQ_PREC_DEI_BIT],
              exp[LQ_PREC_DEI_BIT], hdr_rec[LQ_PREC_CLASS_LSB+:3], exp[LQ_PREC_CLASS_LSB+:3],
              hdr_rec[LQ_PREC_NTAGS_LSB+:2], exp[LQ_PREC_NTAGS_LSB+:2],
              hdr_rec[LQ_PREC_ETYPE_LSB+:16], exp[LQ_PREC_ETYPE_LSB+:16], hdr_rec[LQ_PREC_PTP_BIT],
              exp[LQ_PREC_PTP_BIT], hdr_rec[LQ_PREC_PTPMSG_LSB+:4], exp[LQ_PREC_PTPMSG_LSB+:4],
              hdr_rec[LQ_PREC_PTPSEQ_LSB+:16], exp[LQ_PREC_PTPSEQ_LSB+:16],
              hdr_rec[LQ_PREC_SHORT_BIT], exp[LQ_PREC_SHORT_BIT], hdr_rec[LQ_PREC_STRV_BIT],
              exp[LQ_PREC_STRV_BIT], hdr_rec[LQ_PREC_STRH_LSB+:8], exp[LQ_PREC_STRH_LSB+:8],
              hdr_rec[LQ_PREC_DIRECT_BIT], exp[LQ_PREC_DIRECT_BIT], hdr_rec[LQ_PREC_DMASK_LSB+:11],
              exp[LQ_PREC_DMASK_LSB+:11],
              hdr_rec[LQ_PREC_STAMP_LSB+:110] == exp[LQ_PREC_STAMP_LSB+:110],
              hdr_rec[LQ_PREC_DA_LSB+:48], exp[LQ_PREC_DA_LSB+:48]);
          errors++;
        end
        // the receive timestamp record goes out with the header
        checks++;
        if (ts_valid !== (exp[LQ_PREC_PTP_BIT] && port < 10) ||
            (ts_valid && (ts_port != 4'(port) || ts_msg != exp[LQ_PREC_PTPMSG_LSB+:4] ||
                          ts_seq != exp[LQ_PREC_PTPSEQ_LSB+:16] ||
                          ts_stamp != exp[LQ_PREC_STAMP_LSB+:110]))) begin
          $error("port %0d: timestamp record valid %0b msg %0h seq %04h", port, ts_valid, ts_msg,
                 ts_seq);
          errors++;
        end
        if (ts_valid) ts_seen++;
      end
    end else if (rst_n) begin
      check(!ts_valid, "timestamp record without a header");
    end
  end

  task automatic drain();
    int busy;
    do begin
      repeat (50) @(posedge clk);
      busy = 0;
      for (int p = 0; p < NPORT; p++) busy += port_frames[p].size() + exp_rec_q[p].size();
    end while (busy != 0);
  endtask

  // ==========================================================================
  // Frame mixes
  // ==========================================================================
  function automatic bit [47:0] rand_mac();
    return {8'($urandom) & 8'hFE, 8'($urandom), 32'($urandom)};
  endfunction

  task automatic random_frame(int port, bit allow_short = 1'b1);
    int tags = $urandom_range(0, 6);
    int kind = $urandom_range(0, 9);
    bit [15:0] etype = (kind < 3) ? ptp_m : (kind == 3) ? 16'h0800 : 16'($urandom);
    int len;
    bit [15:0] meta = '0;
    if (allow_short && kind == 9) len = $urandom_range(1, 60);
    else len = $urandom_range(60, 120);
    if (port == 10) meta = 16'($urandom) & 16'h9FFF;
    queue_frame(port, make_frame(
                rand_mac(),
                rand_mac(),
                tags,
                16'($urandom),
                16'($urandom),
                etype,
                len,
                4'($urandom),
                16'($urandom)
                ), meta);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  bit [31:0] value;
  bit [31:0] status;
  bit [47:0] stream_da = 48'h01_1B_19_00_00_00;
  bit [47:0] stream_sa = 48'h02_00_00_00_00_5A;

  initial begin
    for (int p = 0; p < NPORT; p++) begin
      pvid_m[p] = 12'd1;
      dpcp_m[p] = 3'd0;
      map_m[p] = 24'hFAC688;
      port_word_gap[p] = 1;
      port_frame_gap[p] = (p < 8) ? 40 : (p < 10) ? 6 : 4;
      sent[p] = 0;
      received[p] = 0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait (init_done);
    repeat (4) @(posedge clk);

    // reset values and unmapped offsets
    rb_read(LQ_PARSE_CFG[11:0], value);
    check(value == 32'h1, $sformatf("CFG reset %08h", value));
    rb_read(12'h0A4, value);
    check(value == 32'hFAC688, $sformatf("PCP map reset %08h", value));
    rb_read(LQ_PARSE_PTP_ETYPE[11:0], value);
    check(value == 32'h88F7, "PTP EtherType reset");
    rb_read(LQ_PARSE_STAG_TPID[11:0], value);
    check(value == 32'h88A8, "S-tag TPID reset");
    rb_read(12'h0B0, value, 1'b1);
    rb_read(12'h008, value, 1'b1);
    rb_read(12'h214, value, 1'b1);

    // ------------------------------------------------------------------------
    // tag variants, one port at a time, one word per cycle
    // ------------------------------------------------------------------------
    for (int tags = 0; tags <= 6; tags++) begin
      queue_frame(
          0, make_frame(
          48'h01_02_03_04_05_06, 48'h0A_0B_0C_0D_0E_0F, tags, 16'hA00B, 16'h6123, 16'h0800, 64));
      queue_frame(8, make_frame(
                  48'h01_02_03_04_05_06,
                  48'h0A_0B_0C_0D_0E_0F,
                  tags,
                  16'h2FFF,
                  16'h4005,
                  16'h88F7,
                  90,
                  4'h3,
                  16'hBEEF
                  ));
    end
    // priority tag with PCP 5 and DEI
    queue_frame(1, make_frame(rand_mac(), rand_mac(), 1, 16'hB000, 0, 16'h0800, 64));
    // PTP on every tag count, and PTP cut before the sequence id
    for (int tags = 0; tags <= 4; tags++) begin
      queue_frame(9, make_frame(
                  rand_mac(),
                  rand_mac(),
                  tags,
                  16'h6010,
                  16'h2020,
                  16'h88F7,
                  64,
                  4'(tags + 8),
                  16'h1000 + 16'(tags)
                  ));
      queue_frame(2, make_frame(
                  rand_mac(),
                  rand_mac(),
                  tags,
                  16'h6010,
                  16'h2020,
                  16'h88F7,
                  14 + 4 * ((tags > 3) ? 2 : (tags == 0) ? 0 : (tags == 1 || tags == 2) ? 1 : 2) + 31,
                  4'h1,
                  16'h2222
                  ));
    end
    // short frames: inside the addresses, the tag and the EtherType
    for (int len = 1; len <= 23; len++) begin
      queue_frame(3, make_frame(
                  rand_mac(), rand_mac(), (len % 2) ? 3 : 1, 16'h0123, 16'h0456, 16'h0800, len));
    end
    // host frames, direct and not
    queue_frame(10, make_frame(rand_mac(), rand_mac(), 0, 0, 0, 16'h0800, 64),
                16'h8000 | (16'd5 << 10) | 16'h0203);
    queue_frame(10, make_frame(rand_mac(), rand_mac(), 1, 16'hE005, 0, 16'h0800, 64), 16'h0000);
    queue_frame(10, make_frame(rand_mac(), rand_mac(), 0, 0, 0, 16'h88F7, 64, 4'h2, 16'h0042),
                16'h83FF);
    drain();

    // ------------------------------------------------------------------------
    // configuration: PVID, default PCP, PCP map, S-tag TPID, PTP EtherType
    // ------------------------------------------------------------------------
    for (int p = 0; p < NPORT; p++) begin
      pvid_m[p] = 12'(100 + p);
      dpcp_m[p] = 3'(p);
      map_m[p]  = 24'($urandom);
      rb_write(12'(16 * p), {17'd0, dpcp_m[p], pvid_m[p]});
      rb_write(12'(16 * p + 4), {8'd0, map_m[p]});
      rb_read(12'(16 * p + 4), value);
      check(value == {8'd0, map_m[p]}, "PCP map read back");
    end
    stag_m = 16'h9100;
    ptp_m  = 16'h88B5;
    rb_write(LQ_PARSE_STAG_TPID[11:0], 32'h9100);
    rb_write(LQ_PARSE_PTP_ETYPE[11:0], 32'h88B5);
    for (int n = 0; n < 60; n++) random_frame($urandom_range(0, 10));
    drain();

    // ------------------------------------------------------------------------
    // stream identification
    // ------------------------------------------------------------------------
    if (!HAS_PSFP) begin
      // without the table every stream register answers with an error
      rb_read(LQ_STR_STATUS[11:0], value, 1'b1);
      rb_read(LQ_STR_KEY0[11:0], value, 1'b1);
      rb_write(LQ_STR_CMD[11:0], 32'd1, 1'b1);
    end else begin
      str_op(LQ_TBL_OP_INSERT[2:0], stream_da, 12'd20, 1'b0, 8'h11, '0, status);
      check(status[1] && !status[2], $sformatf("stream insert DA: %08h", status));
      stream_m[{1'b0, 12'd20, stream_da}] = 8'h11;
      str_op(LQ_TBL_OP_INSERT[2:0], stream_sa, 12'd20, 1'b1, 8'h22, '0, status);
      check(status[1], "stream insert SA");
      stream_m[{1'b1, 12'd20, stream_sa}] = 8'h22;
      begin
        automatic int used = 0;
        foreach (stream_m[key])
        if (str_hash(key[47:0], key[59:48], key[60]) == str_hash(stream_sa, 12'd21, 1'b1)) used++;
        str_op(LQ_TBL_OP_INSERT[2:0], stream_sa, 12'd21, 1'b1, 8'h33, '0, status);
        stream_m[{1'b1, 12'd21, stream_sa}] = 8'h33;
        check(status[25:16] == 10'(str_hash(stream_sa, 12'd21, 1'b1) * 4 + used), $sformatf(
              "stream index %08h", status));
      end
      // update in place
      str_op(LQ_TBL_OP_INSERT[2:0], stream_sa, 12'd21, 1'b1, 8'h34, '0, status);
      stream_m[{1'b1, 12'd21, stream_sa}] = 8'h34;
      str_op(LQ_TBL_OP_LOOKUP[2:0], stream_sa, 12'd21, 1'b1, 8'h00, '0, status);
      rb_read(LQ_STR_DATA[11:0], value);
      check(status[1] && value == 32'h34, $sformatf("stream lookup %08h %08h", status, value));
      str_op(LQ_TBL_OP_READ[2:0], '0, '0, 1'b0, 8'h00, 10'(str_hash(stream_da, 12'd20, 1'b0) * 4),
             status);
      begin
        bit [31:0] k0;
        bit [31:0] k1;
        rb_read(LQ_STR_KEY0[11:0], k0);
        rb_read(LQ_STR_KEY1[11:0], k1);
        rb_read(LQ_STR_DATA[11:0], value);
        check(
            status[1] && {k1[15:0], k0} == stream_da && k1[27:16] == 12'd20 && !k1[28] && value == 32'h11,
            $sformatf("stream read by index %08h %08h %08h", k1, k0, value));
      end
      // full set, then delete
      begin
        bit [47:0] same[5];
        int target;
        bit [47:0] m;
        int found;
        target = str_hash(stream_da, 12'd20, 1'b0);
        m = stream_da;
        found = 0;
        while (found < 5) begin
          m++;
          if (str_hash(m, 12'd20, 1'b0) == target) begin
            same[found] = m;
            found++;
          end
        end
        for (int n = 0; n < 3; n++) begin
          str_op(LQ_TBL_OP_INSERT[2:0], same[n], 12'd20, 1'b0, 8'(8'h40 + n), '0, status);
          check(status[1], "stream insert into the set");
          stream_m[{1'b0, 12'd20, same[n]}] = 8'(8'h40 + n);
        end
        str_op(LQ_TBL_OP_INSERT[2:0], same[3], 12'd20, 1'b0, 8'h50, '0, status);
        check(!status[1] && status[2], $sformatf("stream insert into a full set %08h", status));
        str_op(LQ_TBL_OP_DELETE[2:0], same[1], 12'd20, 1'b0, 8'h00, '0, status);
        check(status[1], "stream delete");
        stream_m.delete({1'b0, 12'd20, same[1]});
        str_op(LQ_TBL_OP_DELETE[2:0], same[1], 12'd20, 1'b0, 8'h00, '0, status);
        check(!status[1] && !status[2], "stream delete of a missing key");
        str_op(3'd6, same[1], 12'd20, 1'b0, 8'h00, '0, status);
        check(status[2], "unknown stream operation fails");
        for (int n = 0; n < 3; n++) begin
          queue_frame(4, make_frame(same[n], rand_mac(), 1, 16'h0014, 0, 16'h0800, 64));
        end
      end
    end
    // DA hit wins over SA hit, SA hit alone, VID must match, untagged on PVID
    pvid_m[5] = 12'd20;
    dpcp_m[5] = 3'd0;
    rb_write(12'h050, {17'd0, 3'd0, 12'd20});
    queue_frame(5, make_frame(stream_da, stream_sa, 1, 16'h0014, 0, 16'h0800, 64));
    queue_frame(5, make_frame(rand_mac(), stream_sa, 1, 16'h0014, 0, 16'h0800, 64));
    queue_frame(5, make_frame(rand_mac(), stream_sa, 1, 16'h0015, 0, 16'h0800, 64));
    queue_frame(5, make_frame(stream_da, stream_sa, 0, 0, 0, 16'h0800, 64));
    queue_frame(5, make_frame(stream_da, stream_sa, 1, 16'h0016, 0, 16'h0800, 64));
    drain();

    // ------------------------------------------------------------------------
    // every port at once near line rate, with table operations alongside
    // ------------------------------------------------------------------------
    for (int p = 0; p < 8; p++) port_word_gap[p] = 21;
    port_word_gap[8]  = 2;
    port_word_gap[9]  = 2;
    port_word_gap[10] = 4;
    for (int n = 0; n < 24; n++) begin
      for (int p = 0; p < NPORT; p++) begin
        if (p >= 8 || n < 6) random_frame(p, 1'b0);
      end
    end
    for (int n = 0; n < (HAS_PSFP ? 6 : 0); n++) begin
      bit [47:0] m;
      m = rand_mac();
      // the frames in flight do not use these keys, so the order is free
      str_op(LQ_TBL_OP_INSERT[2:0], m, 12'd7, 1'b0, 8'(n), '0, status);
      stream_m[{1'b0, 12'd7, m}] = 8'(n);
    end
    drain();

    // one word per cycle on a 10G port with minimum frames back to back
    port_word_gap[8] = 1;
    for (int n = 0; n < 40; n++) random_frame(8, 1'b0);
    drain();

    // ------------------------------------------------------------------------
    // core reset in mid-traffic, a register access in the first cycle after it
    // ------------------------------------------------------------------------
    for (int n = 0; n < 8; n++) for (int p = 0; p < NPORT; p++) random_frame(p, 1'b0);
    repeat (300) @(posedge clk);
    rst_n <= 1'b0;
    reset_gen++;
    repeat (3) @(posedge clk);
    for (int p = 0; p < NPORT; p++) begin
      port_frames[p].delete();
      exp_rec_q[p].delete();
      exp_care_q[p].delete();
      sent[p] = received[p];
    end
    ts_expected = ts_seen;
    rst_n   <= 1'b1;
    rb_req  <= 1'b1;
    rb_wr   <= 1'b0;
    rb_addr <= 12'h050;
    @(posedge clk);
    rb_req <= 1'b0;
    @(posedge clk);
    check(rb_ack && !rb_err && rb_rdata == 32'h1, $sformatf(
          "access after reset: ack %0b data %08h", rb_ack, rb_rdata));
    for (int p = 0; p < NPORT; p++) begin
      pvid_m[p] = 12'd1;
      dpcp_m[p] = 3'd0;
      map_m[p]  = 24'hFAC688;
    end
    stag_m = 16'h88A8;
    ptp_m  = 16'h88F7;
    stream_m.delete();
    wait (init_done);
    queue_frame(5, make_frame(stream_da, stream_sa, 1, 16'h0014, 0, 16'h0800, 64));
    for (int n = 0; n < 3; n++) for (int p = 0; p < NPORT; p++) random_frame(p);
    drain();

    repeat (20) @(posedge clk);
    for (int p = 0; p < NPORT; p++) begin
      check(sent[p] == received[p], $sformatf(
            "port %0d: %0d frames, %0d records", p, sent[p], received[p]));
    end
    check(ts_seen == ts_expected && ts_seen > 10, $sformatf(
          "timestamp records %0d of %0d", ts_seen, ts_expected));
    $display("tb_lq_parse: %0d checks, %0d timestamp records, %0d errors", checks, ts_seen, errors);
    if (errors != 0) begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #2ms;
    $display("TEST FAILED");
    $fatal(1, "timeout");
  end

endmodule
