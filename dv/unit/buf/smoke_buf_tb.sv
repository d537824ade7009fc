// ============================================================================
// smoke_buf_tb.sv : bring-up test of lq_buf, unicast and multicast
// ============================================================================

`timescale 1ns / 1ps

module smoke_buf_tb;

  `include "lq_defs.vh"
  `include "lq_regs.vh"

  localparam int NP = LQ_NPORT;
  // every write engine keeps two chunk numbers once the buffer runs
  localparam int IDLE_FREE = LQ_NCHUNK - 2 * NP;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = ~clk;

  // ==========================================================================
  // DUT connections
  // ==========================================================================
  logic [            NP-1:0] rx_valid;
  logic [            NP-1:0] rx_ready;
  logic [  NP*LQ_WORD_W-1:0] rx_data;
  logic [            NP-1:0] rx_sof;
  logic [            NP-1:0] rx_eof;
  logic [NP*LQ_NBYTES_W-1:0] rx_nbytes;
  logic [  NP*LQ_RXST_W-1:0] rx_status;
  logic [ NP*LQ_STAMP_W-1:0] rx_stamp;
  logic                      hdr_valid;
  logic [     LQ_PREC_W-1:0] hdr_rec;
  logic                      learn_valid;
  logic [              47:0] learn_mac;
  logic [      LQ_VID_W-1:0] learn_vid;
  logic [     LQ_PORT_W-1:0] learn_port;
  logic                      pcm_valid;
  logic                      pcm_filtv;
  logic [   LQ_FILTER_W-1:0] pcm_filter;
  logic                      pcm_metv;
  logic [    LQ_METER_W-1:0] pcm_meter;
  logic [      LQ_LEN_W-1:0] pcm_len;
  logic [     LQ_DROP_W-1:0] pcm_drop;
  logic                      pcm_rsp_valid;
  logic                      pcm_rsp_drop;
  logic                      enq_valid;
  logic [    LQ_PMASK_W-1:0] enq_mask;
  logic [     LQ_EREC_W-1:0] enq_rec;
  logic [            NP-1:0] free_valid;
  logic [ NP*LQ_CLASS_W-1:0] free_class;
  logic [            NP-1:0] disc_valid;
  logic [            NP-1:0] disc_ready;
  logic [  NP*LQ_DISC_W-1:0] disc_rec;
  logic [            NP-1:0] rreq_valid;
  logic [            NP-1:0] rreq_ready;
  logic [  NP*LQ_RREQ_W-1:0] rreq_rec;
  logic                      rd_valid;
  logic [     LQ_PORT_W-1:0] rd_port;
  logic [   LQ_CHUNK_DW-1:0] rd_data;
  logic                      rd_last;
  logic [            NP-1:0] rd_credit;
  logic                      rb_req;
  logic                      rb_wr;
  logic [  LQ_RB_ADDR_W-1:0] rb_addr;
  logic [  LQ_RB_DATA_W-1:0] rb_wdata;
  logic                      rb_ack;
  logic                      rb_err;
  logic [  LQ_RB_DATA_W-1:0] rb_rdata;
  logic [      LQ_IRQ_W-1:0] irq_evt;
  logic                      init_done;

  lq_buf dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .rx_valid     (rx_valid),
      .rx_ready     (rx_ready),
      .rx_data      (rx_data),
      .rx_sof       (rx_sof),
      .rx_eof       (rx_eof),
      .rx_nbytes    (rx_nbytes),
      .rx_status    (rx_status),
      .rx_stamp     (rx_stamp),
      .hdr_valid    (hdr_valid),
      .hdr_rec      (hdr_rec),
      .learn_valid  (learn_valid),
      .learn_mac    (learn_mac),
      .learn_vid    (learn_vid),
      .learn_port   (learn_port),
      .pcm_valid    (pcm_valid),
      .pcm_filtv    (pcm_filtv),
      .pcm_filter   (pcm_filter),
      .pcm_metv     (pcm_metv),
      .pcm_meter    (pcm_meter),
      .pcm_len      (pcm_len),
      .pcm_drop     (pcm_drop),
      .pcm_rsp_valid(pcm_rsp_valid),
      .pcm_rsp_drop (pcm_rsp_drop),
      .pcm_rsp_de   (1'b0),
      .pcm_hold     (1'b0),
      .enq_valid    (enq_valid),
      .enq_mask     (enq_mask),
      .enq_rec      (enq_rec),
      .free_valid   (free_valid),
      .free_class   (free_class),
      .disc_valid   (disc_valid),
      .disc_ready   (disc_ready),
      .disc_rec     (disc_rec),
      .rreq_valid   (rreq_valid),
      .rreq_ready   (rreq_ready),
      .rreq_rec     (rreq_rec),
      .rd_valid     (rd_valid),
      .rd_port      (rd_port),
      .rd_data      (rd_data),
      .rd_last      (rd_last),
      .rd_credit    (rd_credit),
      .rb_req       (rb_req),
      .rb_wr        (rb_wr),
      .rb_addr      (rb_addr),
      .rb_wdata     (rb_wdata),
      .rb_ack       (rb_ack),
      .rb_err       (rb_err),
      .rb_rdata     (rb_rdata),
      .irq_evt      (irq_evt),
      .init_done    (init_done)
  );

  // Each port is driven through its own variables, because processes of
  // different ports must not write bits of one shared vector
  logic                   rx_valid_a  [NP];
  logic [  LQ_WORD_W-1:0] rx_data_a   [NP];
  logic                   rx_sof_a    [NP];
  logic                   rx_eof_a    [NP];
  logic [LQ_NBYTES_W-1:0] rx_nbytes_a [NP];
  logic [  LQ_RXST_W-1:0] rx_status_a [NP];
  logic                   free_valid_a[NP];
  logic [ LQ_CLASS_W-1:0] free_class_a[NP];
  logic                   disc_valid_a[NP];
  logic [  LQ_DISC_W-1:0] disc_rec_a  [NP];
  logic                   rreq_valid_a[NP];
  logic [  LQ_RREQ_W-1:0] rreq_rec_a  [NP];

  always_comb begin
    for (int p = 0; p < NP; p++) begin
      rx_valid[p]                           = rx_valid_a[p];
      rx_data[p*LQ_WORD_W+:LQ_WORD_W]       = rx_data_a[p];
      rx_sof[p]                             = rx_sof_a[p];
      rx_eof[p]                             = rx_eof_a[p];
      rx_nbytes[p*LQ_NBYTES_W+:LQ_NBYTES_W] = rx_nbytes_a[p];
      rx_status[p*LQ_RXST_W+:LQ_RXST_W]     = rx_status_a[p];
      free_valid[p]                         = free_valid_a[p];
      free_class[p*LQ_CLASS_W+:LQ_CLASS_W]  = free_class_a[p];
      disc_valid[p]                         = disc_valid_a[p];
      disc_rec[p*LQ_DISC_W+:LQ_DISC_W]      = disc_rec_a[p];
      rreq_valid[p]                         = rreq_valid_a[p];
      rreq_rec[p*LQ_RREQ_W+:LQ_RREQ_W]      = rreq_rec_a[p];
    end
  end

  int errors = 0;

  task automatic fail(input string what);
    errors++;
    $display("ERROR: %s", what);
  endtask

  // ==========================================================================
  // psfp answer model: no meter drops
  // ==========================================================================
  // meter 5 drops every frame, any other meter passes it
  localparam logic [LQ_METER_W-1:0] RED_METER = 8'd5;
  logic [LQ_PSFP_CM_LAT-1:0] pcm_pipe;
  logic [LQ_PSFP_CM_LAT-1:0] pcm_red_pipe;
  int                        pcm_count = 0;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pcm_pipe     <= '0;
      pcm_red_pipe <= '0;
    end else begin
      pcm_pipe <= {pcm_pipe[LQ_PSFP_CM_LAT-2:0], pcm_valid};
      pcm_red_pipe <= {
        pcm_red_pipe[LQ_PSFP_CM_LAT-2:0], pcm_valid && pcm_metv && pcm_meter == RED_METER
      };
      if (pcm_valid) pcm_count++;
    end
  end
  assign pcm_rsp_valid = pcm_pipe[LQ_PSFP_CM_LAT-1];
  assign pcm_rsp_drop  = pcm_red_pipe[LQ_PSFP_CM_LAT-1];

  // ==========================================================================
  // Enqueue and learn capture
  // ==========================================================================
  logic   [ LQ_EREC_W-1:0] enq_seen_rec        [$];
  logic   [LQ_PMASK_W-1:0] enq_seen_mask       [$];
  int                      learn_count = 0;
  longint                  cycle = 0;
  longint                  last_word_cycle = 0;
  longint                  enq_latency         [$];
  always @(posedge clk) begin
    cycle++;
    if ((rx_valid & rx_ready & rx_eof) != '0) last_word_cycle = cycle;
    if (rst_n && enq_valid && !$test$plusargs("load")) begin
      $display("enqueue %0d cycles after the last word", cycle - last_word_cycle);
      enq_latency.push_back(cycle - last_word_cycle);
    end
    if (rst_n && enq_valid) begin
      enq_seen_rec.push_back(enq_rec);
      enq_seen_mask.push_back(enq_mask);
    end
    if (rst_n && learn_valid) learn_count++;
  end

  // ==========================================================================
  // Read return capture and credit
  // ==========================================================================
  logic [   7:0] got_bytes  [NP] [$];
  int            got_chunks [NP];
  int            got_lasts  [NP];
  logic [NP-1:0] credit_pipe[ 4];
  always @(posedge clk) begin
    logic [NP-1:0] now;
    now = '0;
    if (rd_valid && rst_n) begin
      for (int b = 0; b < LQ_CHUNK_BYTES; b++) got_bytes[rd_port].push_back(rd_data[8*b+:8]);
      got_chunks[rd_port]++;
      if (rd_last) got_lasts[rd_port]++;
      now[rd_port] = 1'b1;
    end
    // places in flight are lost with a reset, as in lq_egr
    credit_pipe[0] <= rst_n ? now : '0;
    for (int i = 1; i < 4; i++) credit_pipe[i] <= rst_n ? credit_pipe[i-1] : '0;
  end
  assign rd_credit = rst_n ? credit_pipe[3] : '0;

  // ==========================================================================
  // Register access
  // ==========================================================================
  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    @(posedge clk);
    rb_req  <= 1'b1;
    rb_wr   <= 1'b0;
    rb_addr <= addr;
    @(posedge clk);
    rb_req <= 1'b0;
    while (!rb_ack) @(posedge clk);
    data = rb_rdata;
    if (rb_err) fail($sformatf("register 0x%03h answered an error", addr));
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    @(posedge clk);
    rb_req   <= 1'b1;
    rb_wr    <= 1'b1;
    rb_addr  <= addr;
    rb_wdata <= data;
    @(posedge clk);
    rb_req <= 1'b0;
    while (!rb_ack) @(posedge clk);
    if (rb_err) fail($sformatf("register 0x%03h answered an error", addr));
  endtask

  // ==========================================================================
  // Frame sources
  // ==========================================================================
  task automatic send_frame(input int port, input logic [7:0] bytes[$],
                            input logic [LQ_RXST_W-1:0] status);
    int n = bytes.size();
    int words = (n + 7) / 8;
    for (int w = 0; w < words; w++) begin
      logic [63:0] word = '0;
      int nb = (w == words - 1) ? n - 8 * w : 8;
      for (int b = 0; b < nb; b++) word[8*b+:8] = bytes[8*w+b];
      @(posedge clk);
      rx_valid_a[port]  <= 1'b1;
      rx_data_a[port]   <= word;
      rx_sof_a[port]    <= (w == 0);
      rx_eof_a[port]    <= (w == words - 1);
      rx_nbytes_a[port] <= nb[3:0];
      rx_status_a[port] <= (w == words - 1) ? status : LQ_RXST_OK;
      do @(posedge clk); while (!rx_ready[port]);
      rx_valid_a[port] <= 1'b0;
    end
  endtask

  // header record as the header pipeline would issue it
  task automatic send_header(input int port, input logic [LQ_PMASK_W-1:0] dmask, input int cls,
                             input logic [47:0] sa);
    logic [LQ_PREC_W-1:0] r = '0;
    r[LQ_PREC_PORT_LSB+:LQ_PREC_PORT_W]   = port[3:0];
    r[LQ_PREC_SA_LSB+:LQ_PREC_SA_W]       = sa;
    r[LQ_PREC_VID_LSB+:LQ_PREC_VID_W]     = 12'd5;
    r[LQ_PREC_CLASS_LSB+:LQ_PREC_CLASS_W] = cls[2:0];
    r[LQ_PREC_DMASK_LSB+:LQ_PREC_DMASK_W] = dmask;
    r[LQ_PREC_LEARN_BIT]                  = 1'b1;
    @(posedge clk);
    hdr_valid <= 1'b1;
    hdr_rec   <= r;
    @(posedge clk);
    hdr_valid <= 1'b0;
  endtask

  task automatic send_header_meter(input int port, input logic [LQ_PMASK_W-1:0] dmask,
                                   input logic [LQ_METER_W-1:0] meter);
    logic [LQ_PREC_W-1:0] r = '0;
    r[LQ_PREC_PORT_LSB+:LQ_PREC_PORT_W]     = port[3:0];
    r[LQ_PREC_DMASK_LSB+:LQ_PREC_DMASK_W]   = dmask;
    r[LQ_PREC_METV_BIT]                     = 1'b1;
    r[LQ_PREC_METER_LSB+:LQ_PREC_METER_W]   = meter;
    r[LQ_PREC_FILTV_BIT]                    = 1'b1;
    r[LQ_PREC_FILTER_LSB+:LQ_PREC_FILTER_W] = 8'd3;
    @(posedge clk);
    hdr_valid <= 1'b1;
    hdr_rec   <= r;
    @(posedge clk);
    hdr_valid <= 1'b0;
  endtask

  task automatic send_header_drop(input int port, input logic [LQ_PMASK_W-1:0] dmask, input int cls,
                                  input logic [LQ_DROP_W-1:0] drop);
    logic [LQ_PREC_W-1:0] r = '0;
    r[LQ_PREC_PORT_LSB+:LQ_PREC_PORT_W]   = port[3:0];
    r[LQ_PREC_CLASS_LSB+:LQ_PREC_CLASS_W] = cls[2:0];
    r[LQ_PREC_DMASK_LSB+:LQ_PREC_DMASK_W] = dmask;
    r[LQ_PREC_DROP_LSB+:LQ_PREC_DROP_W]   = drop;
    @(posedge clk);
    hdr_valid <= 1'b1;
    hdr_rec   <= r;
    @(posedge clk);
    hdr_valid <= 1'b0;
  endtask

  // a copy handed to the discard walker as lq_oq does after a residence drop
  task automatic discard_copy(input int port, input logic [LQ_EREC_W-1:0] rec);
    logic [LQ_DISC_W-1:0] d = '0;
    d[LQ_DISC_FIRST_LSB+:LQ_CHUNK_W]   = rec[LQ_EREC_FIRST_LSB+:LQ_CHUNK_W];
    d[LQ_DISC_CCNT_LSB+:LQ_CCNT_W]     = rec[LQ_EREC_CCNT_LSB+:LQ_CCNT_W];
    d[LQ_DISC_COPIES_LSB+:LQ_COPIES_W] = rec[LQ_EREC_COPIES_LSB+:LQ_COPIES_W];
    d[LQ_DISC_CLASS_LSB+:LQ_CLASS_W]   = rec[LQ_EREC_CLASS_LSB+:LQ_CLASS_W];
    @(posedge clk);
    disc_valid_a[port] <= 1'b1;
    disc_rec_a[port]   <= d;
    do @(posedge clk); while (!disc_ready[port]);
    disc_valid_a[port] <= 1'b0;
    free_valid_a[port] <= 1'b1;
    free_class_a[port] <= rec[LQ_EREC_CLASS_LSB+:LQ_CLASS_W];
    @(posedge clk);
    free_valid_a[port] <= 1'b0;
  endtask

  function automatic void make_frame(output logic [7:0] bytes[$], input int len, input int seed);
    bytes = {};
    for (int i = 0; i < len; i++) bytes.push_back(8'((i * 7 + seed * 31 + (i >> 3)) & 8'hff));
  endfunction

  // ==========================================================================
  // Read one copy through a read engine and release its descriptor
  // ==========================================================================
  task automatic read_copy(input int port, input logic [LQ_EREC_W-1:0] rec,
                           input logic [7:0] expect_bytes[$]);
    logic [LQ_RREQ_W-1:0] rr = '0;
    int start_chunks = got_chunks[port];
    int ccnt = rec[LQ_EREC_CCNT_LSB+:LQ_CCNT_W];
    int cls = rec[LQ_EREC_CLASS_LSB+:LQ_CLASS_W];
    int timeout = 0;
    got_bytes[port]                     = {};
    rr[LQ_RREQ_FIRST_LSB+:LQ_CHUNK_W]   = rec[LQ_EREC_FIRST_LSB+:LQ_CHUNK_W];
    rr[LQ_RREQ_CCNT_LSB+:LQ_CCNT_W]     = rec[LQ_EREC_CCNT_LSB+:LQ_CCNT_W];
    rr[LQ_RREQ_COPIES_LSB+:LQ_COPIES_W] = rec[LQ_EREC_COPIES_LSB+:LQ_COPIES_W];
    rr[LQ_RREQ_CLASS_LSB+:LQ_CLASS_W]   = rec[LQ_EREC_CLASS_LSB+:LQ_CLASS_W];
    rr[LQ_RREQ_LEN_LSB+:LQ_LEN_W]       = rec[LQ_EREC_LEN_LSB+:LQ_LEN_W];
    @(posedge clk);
    rreq_valid_a[port] <= 1'b1;
    rreq_rec_a[port]   <= rr;
    do @(posedge clk); while (!rreq_ready[port]);
    rreq_valid_a[port] <= 1'b0;

    // descriptor goes back once the copy is dequeued
    free_valid_a[port] <= 1'b1;
    free_class_a[port] <= cls[2:0];
    @(posedge clk);
    free_valid_a[port] <= 1'b0;

    while (got_chunks[port] - start_chunks < ccnt && timeout < 5000) begin
      @(posedge clk);
      timeout++;
    end
    if (got_chunks[port] - start_chunks != ccnt)
      fail($sformatf("port %0d read %0d of %0d chunks", port, got_chunks[port] - start_chunks, ccnt
           ));
    for (int i = 0; i < expect_bytes.size(); i++) begin
      if (i >= got_bytes[port].size() || got_bytes[port][i] !== expect_bytes[i]) begin
        fail($sformatf("port %0d byte %0d differs", port, i));
        break;
      end
    end
  endtask

  task automatic wait_enq(input int count);
    int timeout = 0;
    while (enq_seen_rec.size() < count && timeout < 5000) begin
      @(posedge clk);
      timeout++;
    end
    if (enq_seen_rec.size() < count) fail("no enqueue");
  endtask

  task automatic check_idle(input string when);
    logic [31:0] value;
    repeat (200) @(posedge clk);
    reg_read(LQ_BUF_FREE[11:0], value);
    if (value != IDLE_FREE)
      fail($sformatf("%s: free count %0d, expected %0d", when, value, IDLE_FREE));
    reg_read(LQ_BUF_SHARED_USED[11:0], value);
    if (value != 0) fail($sformatf("%s: shared use %0d, expected 0", when, value));
  endtask

  // ==========================================================================
  // Load: every port sends, random copies, discards and bad frames
  // ==========================================================================
  typedef struct {
    logic [7:0]            bytes[$];
    logic [LQ_PMASK_W-1:0] mask;
    int                    cls;
    logic                  bad;
  } frame_t;

  typedef struct {
    logic [LQ_EREC_W-1:0] rec;
    int                   src;
    int                   index;
  } copy_t;

  frame_t                 sent              [NP] [$];
  copy_t                  egress_q          [NP] [$];
  logic   [LQ_PREC_W-1:0] hdr_q             [ $];
  int                     enq_index         [NP];
  int                     bad_count         [NP];
  int                     sources_done = 0;
  int                     copies_done = 0;
  int                     copies_total = 0;
  int                     load_maxlen = 260;
  int                     load_gap = 40;
  int                     load_pool = 0;
  int                     sink_delay = 0;
  int                     sink_hold = 0;

  // header pipeline stand-in: one record every four cycles, in arrival order
  task automatic header_feeder();
    forever begin
      @(posedge clk);
      if (hdr_q.size() != 0) begin
        hdr_valid <= 1'b1;
        hdr_rec   <= hdr_q[0];
        if ($test$plusargs("trace"))
          $display(
              "%0t hdr port %0d mask %b",
              $time,
              hdr_q[0][LQ_PREC_PORT_LSB+:4],
              hdr_q[0][LQ_PREC_DMASK_LSB+:11]
          );
        void'(hdr_q.pop_front());
        @(posedge clk);
        hdr_valid <= 1'b0;
        repeat (2) @(posedge clk);
      end
    end
  endtask

  task automatic load_source(input int port, input int frames);
    for (int f = 0; f < frames; f++) begin
      frame_t fr;
      logic [LQ_PREC_W-1:0] r = '0;
      int len = $urandom_range(60, load_maxlen);
      int words = (len + 7) / 8;
      int copies = $urandom_range(1, 3);
      fr.bytes = {};
      for (int i = 0; i < len; i++) fr.bytes.push_back(8'($urandom));
      fr.mask = '0;
      while ($countones(
          fr.mask
      ) < copies) begin
        int d = $urandom_range(0, NP - 1);
        if (d != port) fr.mask[d] = 1'b1;
      end
      fr.cls = $urandom_range(0, 7);
      fr.bad = ($urandom_range(0, 7) == 0);
      if (fr.bad) bad_count[port]++;
      sent[port].push_back(fr);
      if ($test$plusargs("trace"))
        $display("%0t send port %0d len %0d mask %b bad %0d", $time, port, len, fr.mask, fr.bad);
      r[LQ_PREC_PORT_LSB+:LQ_PREC_PORT_W]   = port[3:0];
      r[LQ_PREC_CLASS_LSB+:LQ_PREC_CLASS_W] = fr.cls[2:0];
      r[LQ_PREC_DMASK_LSB+:LQ_PREC_DMASK_W] = fr.mask;
      for (int w = 0; w < words; w++) begin
        logic [63:0] word = '0;
        int nb = (w == words - 1) ? len - 8 * w : 8;
        for (int b = 0; b < nb; b++) word[8*b+:8] = fr.bytes[8*w+b];
        @(posedge clk);
        rx_valid_a[port]  <= 1'b1;
        rx_data_a[port]   <= word;
        rx_sof_a[port]    <= (w == 0);
        rx_eof_a[port]    <= (w == words - 1);
        rx_nbytes_a[port] <= nb[3:0];
        rx_status_a[port] <= (w == words - 1 && fr.bad) ? LQ_RXST_FCS : LQ_RXST_OK;
        do @(posedge clk); while (!rx_ready[port]);
        rx_valid_a[port] <= 1'b0;
        if (w == 2) hdr_q.push_back(r);
      end
      repeat ($urandom_range(0, load_gap)) @(posedge clk);
    end
    sources_done++;
  endtask

  // enqueue check against the frames each port sent, in order
  always @(posedge clk) begin
    if (rst_n && enq_valid && $test$plusargs("load")) begin
      int src;
      frame_t fr;
      src = enq_rec[LQ_EREC_INPORT_LSB+:LQ_PORT_W];
      if ($test$plusargs("trace"))
        $display(
            "%0t enq port %0d mask %b len %0d",
            $time,
            src,
            enq_mask,
            enq_rec[LQ_EREC_LEN_LSB+:LQ_LEN_W]
        );
      // Under pool pressure frames and copies can be refused, so a frame is
      // matched by its length and the copies must be a subset of its ports
      while (enq_index[src] < sent[src].size() && (sent[src][enq_index[src]].bad ||
             (load_pool && sent[src][enq_index[src]].bytes.size() !=
              enq_rec[LQ_EREC_LEN_LSB+:LQ_LEN_W])))
      enq_index[src]++;
      if (enq_index[src] >= sent[src].size()) begin
        fail($sformatf("enqueue from port %0d with no frame sent", src));
      end else begin
        fr = sent[src][enq_index[src]];
        if (load_pool ? ((enq_mask & ~fr.mask) != '0) : (enq_mask != fr.mask))
          fail($sformatf(
               "port %0d frame %0d mask %b, expected %b", src, enq_index[src], enq_mask, fr.mask));
        if (enq_rec[LQ_EREC_LEN_LSB+:LQ_LEN_W] != fr.bytes.size())
          fail($sformatf("port %0d frame %0d length", src, enq_index[src]));
        if (enq_rec[LQ_EREC_COPIES_LSB+:LQ_COPIES_W] != $countones(enq_mask))
          fail($sformatf("port %0d frame %0d copies", src, enq_index[src]));
        for (int p = 0; p < NP; p++) begin
          if (enq_mask[p]) begin
            copy_t c;
            c.rec   = enq_rec;
            c.src   = src;
            c.index = enq_index[src];
            egress_q[p].push_back(c);
            copies_total++;
          end
        end
        enq_index[src]++;
      end
    end
  end

  task automatic load_sink(input int port);
    repeat (sink_hold) @(posedge clk);
    forever begin
      while (egress_q[port].size() == 0) @(posedge clk);
      begin
        automatic copy_t c = egress_q[port].pop_front();
        repeat (sink_delay) @(posedge clk);
        if ($urandom_range(0, 5) == 0) discard_copy(port, c.rec);
        else read_copy(port, c.rec, sent[c.src][c.index].bytes);
        copies_done++;
      end
    end
  endtask

  task automatic run_load(input int frames);
    logic [31:0] value;
    int timeout = 0;
    fork
      header_feeder();
    join_none
    for (int p = 0; p < NP; p++) begin
      automatic int port = p;
      automatic int only = -1;
      void'($value$plusargs("only=%d", only));
      fork
        load_sink(port);
        load_source(port, (only < 0 || only == port) ? frames : 0);
      join_none
    end
    while ((sources_done < NP || copies_done < copies_total || hdr_q.size() != 0) &&
           timeout < 400000 + sink_hold) begin
      @(posedge clk);
      timeout++;
    end
    if (sources_done < NP || copies_done < copies_total) fail("load did not finish");
    repeat (500) @(posedge clk);
    if (copies_done != copies_total) fail("copies enqueued after the end");
    $display("load: %0d copies handled", copies_done);
    for (int p = 0; p < NP; p++) begin
      reg_read(LQ_BUF_DROP_BASE[11:0] + 12'(p * 'h80 + 4 * 1), value);
      if (value != bad_count[p])
        fail($sformatf("port %0d FCS drops %0d, expected %0d", p, value, bad_count[p]));
    end
    for (int q = 0; q < LQ_NQUEUE; q++) begin
      reg_read(LQ_BUF_Q_CHUNKS_BASE[11:0] + 12'(4 * q), value);
      if (value != 0) fail($sformatf("queue %0d still charged %0d", q, value));
    end
    if (load_pool) begin
      int ppd = 0;
      int thresh = 0;
      int copy_ppd = 0;
      for (int p = 0; p < NP; p++) begin
        reg_read(LQ_BUF_DROP_BASE[11:0] + 12'(p * 'h80 + 4 * 15), value);
        ppd += value;
        reg_read(LQ_BUF_DROP_BASE[11:0] + 12'(p * 'h80 + 4 * 13), value);
        thresh += value;
        reg_read(LQ_BUF_COPY_DROP_BASE[11:0] + 12'(p * 'h10 + 4 * 2), value);
        copy_ppd += value;
      end
      $display("load: %0d partial discards, %0d threshold drops, %0d copies lost to PPD", ppd,
               thresh, copy_ppd);
    end
    check_idle("after load");
  endtask

  // ==========================================================================
  // Core reset in mid-traffic
  // ==========================================================================
  task automatic run_reset_test(input int frames);
    logic [31:0] value;
    reg_write(LQ_BUF_DT_SHIFT[11:0], 32'd5);
    reg_write(LQ_BUF_RES_CHUNK_BASE[11:0] + 12'd12, 32'd100);
    reg_write(LQ_BUF_LOW_MARK[11:0], 32'd1000);
    fork
      run_load(frames);
    join_none
    repeat (3000) @(posedge clk);
    disable fork;

    // everything in flight is forgotten
    for (int p = 0; p < NP; p++) begin
      rx_valid_a[p]   = 1'b0;
      rreq_valid_a[p] = 1'b0;
      free_valid_a[p] = 1'b0;
      disc_valid_a[p] = 1'b0;
      egress_q[p].delete();
      sent[p].delete();
      enq_index[p] = 0;
      bad_count[p] = 0;
    end
    hdr_valid = 1'b0;
    rb_req = 1'b0;
    hdr_q.delete();
    sources_done = 0;
    copies_done  = 0;
    copies_total = 0;
    $display("reset: %0d enqueues before the reset", enq_seen_rec.size());

    rst_n = 1'b0;
    repeat (4) @(posedge clk);

    // a register read in the first cycle after the reset
    @(negedge clk);
    rst_n   = 1'b1;
    rb_req  = 1'b1;
    rb_wr   = 1'b0;
    rb_addr = LQ_BUF_LOW_MARK[11:0];
    @(posedge clk);
    rb_req <= 1'b0;
    while (!rb_ack) @(posedge clk);
    if (rb_rdata != 32'd256) fail($sformatf("low mark %0d after reset, expected 256", rb_rdata));
    reg_read(LQ_BUF_DT_SHIFT[11:0], value);
    if (value != 0) fail("threshold shift kept over reset");
    reg_read(LQ_BUF_RES_CHUNK_BASE[11:0] + 12'd12, value);
    if (value != 0) fail("reserve kept over reset");

    wait (init_done);
    repeat (100) @(posedge clk);
    check_idle("after reset");
    for (int p = 0; p < NP; p++) begin
      reg_read(LQ_BUF_DROP_BASE[11:0] + 12'(p * 'h80 + 4 * 1), value);
      if (value != 0) fail($sformatf("port %0d FCS drops %0d after reset", p, value));
    end
    run_load(3);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    logic [7:0] frame_a[$];
    logic [7:0] frame_b[$];
    logic [LQ_EREC_W-1:0] rec;
    logic [31:0] value;
    int seed;

    for (int p = 0; p < NP; p++) begin
      rx_valid_a[p]   = 1'b0;
      rx_data_a[p]    = '0;
      rx_sof_a[p]     = 1'b0;
      rx_eof_a[p]     = 1'b0;
      rx_nbytes_a[p]  = '0;
      rx_status_a[p]  = '0;
      free_valid_a[p] = 1'b0;
      free_class_a[p] = '0;
      disc_valid_a[p] = 1'b0;
      disc_rec_a[p]   = '0;
      rreq_valid_a[p] = 1'b0;
      rreq_rec_a[p]   = '0;
    end
    rx_stamp = '0;
    hdr_valid = 1'b0;
    hdr_rec = '0;
    rb_req = 1'b0;
    rb_wr = 1'b0;
    rb_addr = '0;
    rb_wdata = '0;
    for (int i = 0; i < 4; i++) credit_pipe[i] = '0;

    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    wait (init_done);
    repeat (100) @(posedge clk);
    check_idle("after init");

    if ($test$plusargs("load")) begin
      automatic int frames = 12;
      void'($value$plusargs("frames=%d", frames));
      void'($value$plusargs("maxlen=%d", load_maxlen));
      void'($value$plusargs("gap=%d", load_gap));
      void'($value$plusargs("sinkdelay=%d", sink_delay));
      void'($value$plusargs("sinkhold=%d", sink_hold));
      if ($test$plusargs("pool")) begin
        // a large reserve on an unused queue leaves a shared pool of 320 chunks
        load_pool = 1;
        reg_write(LQ_BUF_RES_CHUNK_BASE[11:0], 32'd15776);
        reg_write(LQ_BUF_DT_SHIFT[11:0], 32'd3);
      end
      if ($test$plusargs("starve")) begin
        // Reserves far above the allowed total let queues take every chunk,
        // so write engines find the free FIFO empty and drop their frames
        load_pool = 1;
        for (int q = 0; q < LQ_NQUEUE; q++)
        reg_write(LQ_BUF_RES_CHUNK_BASE[11:0] + 12'(4 * q), 32'd1000);
      end
      if ($test$plusargs("reset")) run_reset_test(frames);
      else run_load(frames);
      $display("enqueues %0d, learns %0d", enq_seen_rec.size(), learn_count);
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    end

    // unicast: 100 bytes from 1G port 0 to port 1, class 3
    make_frame(frame_a, 100, 1);
    fork
      send_frame(0, frame_a, LQ_RXST_OK);
      begin
        repeat (30) @(posedge clk);
        send_header(0, 11'b000_0000_0010, 3, 48'h02_00_00_00_00_0a);
      end
    join
    wait_enq(1);
    rec = enq_seen_rec[0];
    if (enq_seen_mask[0] != 11'b000_0000_0010) fail("unicast enqueue mask");
    if (rec[LQ_EREC_CCNT_LSB+:LQ_CCNT_W] != 7'd4) fail("unicast chunk count");
    if (rec[LQ_EREC_LEN_LSB+:LQ_LEN_W] != 11'd100) fail("unicast length");
    if (rec[LQ_EREC_COPIES_LSB+:LQ_COPIES_W] != 4'd1) fail("unicast copy count");
    if (rec[LQ_EREC_CLASS_LSB+:LQ_CLASS_W] != 3'd3) fail("unicast class");
    if (rec[LQ_EREC_INPORT_LSB+:LQ_PORT_W] != 4'd0) fail("unicast ingress port");
    if (learn_count != 1) fail("learn request missing");
    if (enq_latency[0] > 10)
      fail($sformatf("unicast enqueued %0d cycles after its last word, budget 10", enq_latency[0]));
    reg_read(LQ_BUF_Q_CHUNKS_BASE[11:0] + 12'(4 * (1 * 8 + 3)), value);
    if (value != 4) fail($sformatf("queue charge %0d, expected 4", value));
    read_copy(1, rec, frame_a);
    if (got_lasts[1] != 1) fail("last chunk flag");
    check_idle("after unicast");
    reg_read(LQ_BUF_Q_CHUNKS_BASE[11:0] + 12'(4 * (1 * 8 + 3)), value);
    if (value != 0) fail($sformatf("queue charge %0d after read, expected 0", value));

    // multicast: 70 bytes from port 2 to ports 1 and 8, class 0
    make_frame(frame_b, 70, 2);
    fork
      send_frame(2, frame_b, LQ_RXST_OK);
      begin
        repeat (30) @(posedge clk);
        send_header(2, 11'b001_0000_0010, 0, 48'h02_00_00_00_00_0b);
      end
    join
    wait_enq(2);
    rec = enq_seen_rec[1];
    if (enq_seen_mask[1] != 11'b001_0000_0010) fail("multicast enqueue mask");
    if (rec[LQ_EREC_CCNT_LSB+:LQ_CCNT_W] != 7'd3) fail("multicast chunk count");
    if (rec[LQ_EREC_COPIES_LSB+:LQ_COPIES_W] != 4'd2) fail("multicast copy count");
    read_copy(8, rec, frame_b);
    repeat (100) @(posedge clk);
    reg_read(LQ_BUF_FREE[11:0], value);
    if (value != IDLE_FREE - 3)
      fail($sformatf("one copy read: free %0d, expected %0d", value, IDLE_FREE - 3));
    read_copy(1, rec, frame_b);
    check_idle("after multicast");

    // bad FCS: dropped at commit, counted, chunks walked back
    make_frame(frame_a, 90, 3);
    fork
      send_frame(3, frame_a, LQ_RXST_FCS);
      begin
        repeat (30) @(posedge clk);
        send_header(3, 11'b000_0000_0001, 1, 48'h02_00_00_00_00_0c);
      end
    join
    repeat (300) @(posedge clk);
    if (enq_seen_rec.size() != 2) fail("bad frame was enqueued");
    if (learn_count != 2) fail("learned from a bad frame");
    reg_read(LQ_BUF_DROP_BASE[11:0] + 12'(3 * 'h80 + 4 * 1), value);
    if (value != 1) fail($sformatf("FCS drop count %0d, expected 1", value));
    check_idle("after drop");

    // refused in the header pipeline while still arriving: stored part walked back
    make_frame(frame_a, 400, 4);
    fork
      send_frame(4, frame_a, LQ_RXST_OK);
      begin
        repeat (30) @(posedge clk);
        send_header_drop(4, 11'b000_0000_0001, 2, LQ_DROP_VLAN);
      end
    join
    repeat (300) @(posedge clk);
    if (enq_seen_rec.size() != 2) fail("refused frame was enqueued");
    reg_read(LQ_BUF_DROP_BASE[11:0] + 12'(4 * 'h80 + 4 * 8), value);
    if (value != 1) fail($sformatf("VLAN drop count %0d, expected 1", value));
    check_idle("after refused frame");

    // 10G to 10G, 300 bytes, read by the 10G engine of port 9
    make_frame(frame_a, 300, 5);
    fork
      send_frame(8, frame_a, LQ_RXST_OK);
      begin
        repeat (4) @(posedge clk);
        send_header(8, 11'b010_0000_0000, 6, 48'h02_00_00_00_00_0d);
      end
    join
    wait_enq(3);
    rec = enq_seen_rec[2];
    if (rec[LQ_EREC_CCNT_LSB+:LQ_CCNT_W] != 7'd10) fail("10G chunk count");
    read_copy(9, rec, frame_a);
    check_idle("after 10G frame");

    // multicast with one copy removed by its residence bound
    make_frame(frame_b, 130, 6);
    fork
      send_frame(5, frame_b, LQ_RXST_OK);
      begin
        repeat (30) @(posedge clk);
        send_header(5, 11'b000_0000_0110, 4, 48'h02_00_00_00_00_0e);
      end
    join
    wait_enq(4);
    rec = enq_seen_rec[3];
    if (rec[LQ_EREC_COPIES_LSB+:LQ_COPIES_W] != 4'd2) fail("second multicast copy count");
    discard_copy(2, rec);
    read_copy(1, rec, frame_b);
    check_idle("after residence discard");

    // two copies read in adjacent slots, so the second done-count read
    // comes before the first write-back reaches the RAM
    make_frame(frame_b, 64, 7);
    fork
      send_frame(6, frame_b, LQ_RXST_OK);
      begin
        repeat (30) @(posedge clk);
        send_header(6, 11'b011_0000_0000, 5, 48'h02_00_00_00_00_0f);
      end
    join
    wait_enq(5);
    rec = enq_seen_rec[4];
    // this wait puts port 8's read slot just ahead of port 9's
    repeat (201) @(posedge clk);
    fork
      read_copy(8, rec, frame_b);
      read_copy(9, rec, frame_b);
    join
    check_idle("after adjacent reads");

    // metered frames: meter 5 drops, meter 6 passes
    make_frame(frame_a, 80, 8);
    fork
      send_frame(7, frame_a, LQ_RXST_OK);
      begin
        repeat (30) @(posedge clk);
        send_header_meter(7, 11'b000_0000_0001, RED_METER);
      end
    join
    repeat (300) @(posedge clk);
    if (enq_seen_rec.size() != 5) fail("frame of a red meter was enqueued");
    reg_read(LQ_BUF_DROP_BASE[11:0] + 12'(7 * 'h80 + 4 * 12), value);
    if (value != 1) fail($sformatf("METER drop count %0d, expected 1", value));
    make_frame(frame_b, 80, 9);
    fork
      send_frame(7, frame_b, LQ_RXST_OK);
      begin
        repeat (30) @(posedge clk);
        send_header_meter(7, 11'b000_0000_0001, 8'd6);
      end
    join
    wait_enq(6);
    if (pcm_count != 2) fail($sformatf("%0d policing requests, expected 2", pcm_count));
    read_copy(0, enq_seen_rec[5], frame_b);
    check_idle("after metered frames");

    $display("enqueues %0d, chunks read port1 %0d port8 %0d, learns %0d", enq_seen_rec.size(),
             got_chunks[1], got_chunks[8], learn_count);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #20000000;
    $error("timeout");
    $display("TEST FAILED");
    $finish;
  end

endmodule
