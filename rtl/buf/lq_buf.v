// ============================================================================
// lq_buf.v : shared packet buffer on the calendar bus
// ============================================================================

module lq_buf (
    clk,
    rst_n,
    rx_valid,
    rx_ready,
    rx_data,
    rx_sof,
    rx_eof,
    rx_nbytes,
    rx_status,
    rx_stamp,
    hdr_valid,
    hdr_rec,
    learn_valid,
    learn_mac,
    learn_vid,
    learn_port,
    pcm_valid,
    pcm_filtv,
    pcm_filter,
    pcm_metv,
    pcm_meter,
    pcm_len,
    pcm_drop,
    pcm_dei,
    pcm_late,
    pcm_rsp_valid,
    pcm_rsp_drop,
    pcm_rsp_de,
    pcm_hold,
    enq_valid,
    enq_mask,
    enq_rec,
    free_valid,
    free_class,
    disc_valid,
    disc_ready,
    disc_rec,
    rreq_valid,
    rreq_ready,
    rreq_rec,
    rd_valid,
    rd_port,
    rd_data,
    rd_last,
    rd_credit,
    mark_held_valid,
    mark_held_chunk,
    mark_open_valid,
    mark_open_first,
    rb_req,
    rb_wr,
    rb_addr,
    rb_wdata,
    rb_ack,
    rb_err,
    rb_rdata,
    irq_evt,
    init_done
);

  `include "lq_defs.vh"
  `include "lq_buf_info.vh"

  localparam integer NP = LQ_NPORT;
  localparam integer NQ = LQ_NQUEUE;
  localparam integer T_W = 23;
  localparam integer CDQ_W = 4;

  input wire clk;
  input wire rst_n;

  input wire [NP-1:0] rx_valid;
  output wire [NP-1:0] rx_ready;
  input wire [NP*LQ_WORD_W-1:0] rx_data;
  input wire [NP-1:0] rx_sof;
  input wire [NP-1:0] rx_eof;
  input wire [NP*LQ_NBYTES_W-1:0] rx_nbytes;
  input wire [NP*LQ_RXST_W-1:0] rx_status;
  // The stamp also travels in the header record, which is the copy used here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NP*LQ_STAMP_W-1:0] rx_stamp;
  /* verilator lint_on UNUSEDSIGNAL */

  input wire hdr_valid;
  input wire [LQ_PREC_W-1:0] hdr_rec;

  output wire learn_valid;
  output wire [47:0] learn_mac;
  output wire [LQ_VID_W-1:0] learn_vid;
  output wire [LQ_PORT_W-1:0] learn_port;

  output wire pcm_valid;
  output wire pcm_filtv;
  output wire [LQ_FILTER_W-1:0] pcm_filter;
  output wire pcm_metv;
  output wire [LQ_METER_W-1:0] pcm_meter;
  output wire [LQ_LEN_W-1:0] pcm_len;
  output wire [LQ_DROP_W-1:0] pcm_drop;
  output wire pcm_dei;
  output wire pcm_late;
  input wire pcm_rsp_valid;
  input wire pcm_rsp_drop;
  input wire pcm_rsp_de;
  input wire pcm_hold;

  output wire enq_valid;
  output wire [LQ_PMASK_W-1:0] enq_mask;
  output wire [LQ_EREC_W-1:0] enq_rec;

  input wire [NP-1:0] free_valid;
  input wire [NP*LQ_CLASS_W-1:0] free_class;
  input wire [NP-1:0] disc_valid;
  output wire [NP-1:0] disc_ready;
  input wire [NP*LQ_DISC_W-1:0] disc_rec;

  input wire [NP-1:0] rreq_valid;
  output wire [NP-1:0] rreq_ready;
  input wire [NP*LQ_RREQ_W-1:0] rreq_rec;
  output reg rd_valid;
  output reg [LQ_PORT_W-1:0] rd_port;
  output wire [LQ_CHUNK_DW-1:0] rd_data;
  output reg rd_last;
  input wire [NP-1:0] rd_credit;
  // written-up-to marks of the write engines, for transmission selection
  output wire [2*NP-1:0] mark_held_valid;
  output wire [2*NP*LQ_CHUNK_W-1:0] mark_held_chunk;
  output wire [2*NP-1:0] mark_open_valid;
  output wire [2*NP*LQ_CHUNK_W-1:0] mark_open_first;

  input wire rb_req;
  input wire rb_wr;
  input wire [LQ_RB_ADDR_W-1:0] rb_addr;
  input wire [LQ_RB_DATA_W-1:0] rb_wdata;
  output wire rb_ack;
  output wire rb_err;
  output wire [LQ_RB_DATA_W-1:0] rb_rdata;

  output wire [LQ_IRQ_W-1:0] irq_evt;
  output wire init_done;

  // ==========================================================================
  // Initialization
  // ==========================================================================
  wire free_ready;
  wire counters_ready;
  wire run = free_ready && counters_ready;
  assign init_done = run;

  // ==========================================================================
  // Calendar
  // ==========================================================================
  wire [ LQ_PORT_W-1:0] cal_a_port;
  wire                  cal_a_write;
  wire [ LQ_PORT_W-1:0] cal_b_port;
  wire                  cal_b_write;
  // The access-stage slot and the release and overflow flags below are
  // observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ LQ_PORT_W-1:0] cal_c_port;
  wire                  cal_c_write;
  wire                  cal_c_run;
  wire                  push_valid;
  wire [LQ_CHUNK_W-1:0] push_chunk;
  wire                  count_overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  lq_buf_cal u_cal (
      .clk        (clk),
      .rst_n      (rst_n),
      .run        (run),
      .cal_a_port (cal_a_port),
      .cal_a_write(cal_a_write),
      .cal_b_port (cal_b_port),
      .cal_b_write(cal_b_write),
      .cal_c_port (cal_c_port),
      .cal_c_write(cal_c_write),
      .cal_c_run  (cal_c_run)
  );

  // ==========================================================================
  // Admission and charging
  // ==========================================================================
  wire [  NQ*LQ_CNT_W-1:0] room_flat;
  wire [  NQ*LQ_CNT_W-1:0] shared_flat;
  wire [  NQ*LQ_CNT_W-1:0] res_flat;
  wire [ NQ*LQ_DESC_W-1:0] res_desc_flat;
  wire [          T_W-1:0] threshold;
  wire [     LQ_CNT_W-1:0] shared_used;
  wire [              3:0] dt_shift;
  wire                     chunk_cfg_valid;
  wire                     desc_cfg_valid;
  wire [   LQ_QUEUE_W-1:0] cfg_queue;
  wire [     LQ_CNT_W-1:0] cfg_value;

  wire                     dec_valid;
  wire [    LQ_PORT_W-1:0] dec_port;
  wire [   LQ_PMASK_W-1:0] dec_mask;
  wire [    LQ_DROP_W-1:0] dec_drop;
  wire [   LQ_CLASS_W-1:0] dec_class;
  wire [   LQ_BINFO_W-1:0] dec_info;
  wire [           NP-1:0] copy_thresh;
  wire [           NP-1:0] copy_desc;
  wire [           NP-1:0] copy_ppd;
  wire [           NP-1:0] copy_queue_sdu;
  wire [  NQ*LQ_LEN_W-1:0] max_sdu_flat;

  wire                     desc_rel_valid;
  wire [   LQ_PMASK_W-1:0] desc_rel_mask;
  wire [   LQ_CLASS_W-1:0] desc_rel_class;

  wire [           NP-1:0] chg_req;
  wire [ NP*LQ_CCNT_W-1:0] chg_count;
  wire [           NP-1:0] chg_final;
  wire [           NP-1:0] chg_pool;
  wire [NP*LQ_PMASK_W-1:0] chg_mask;
  wire [NP*LQ_CLASS_W-1:0] chg_class;
  wire [           NP-1:0] chg_ack;
  wire                     chg_ppd;

  reg                      unc_valid_q;
  reg  [   LQ_PMASK_W-1:0] unc_mask_q;
  reg  [   LQ_CLASS_W-1:0] unc_class_q;

  lq_buf_admit u_admit (
      .clk          (clk),
      .rst_n        (rst_n),
      .hdr_valid    (hdr_valid),
      .hdr_rec      (hdr_rec),
      .room_flat    (room_flat),
      .shared_flat  (shared_flat),
      .threshold    (threshold),
      .free_valid   (free_valid),
      .free_class   (free_class),
      .rel_valid    (desc_rel_valid),
      .rel_mask     (desc_rel_mask),
      .rel_class    (desc_rel_class),
      .cfg_valid    (desc_cfg_valid),
      .cfg_queue    (cfg_queue),
      .cfg_value    (cfg_value[LQ_DESC_W-1:0]),
      .res_desc_flat(res_desc_flat),
      .dec_valid    (dec_valid),
      .dec_port     (dec_port),
      .dec_mask     (dec_mask),
      .dec_drop     (dec_drop),
      .dec_class    (dec_class),
      .dec_info     (dec_info),
      .copy_thresh  (copy_thresh),
      .copy_desc    (copy_desc)
  );

  lq_buf_charge u_charge (
      .clk        (clk),
      .rst_n      (rst_n),
      .dt_shift   (dt_shift),
      .chg_req    (chg_req),
      .chg_count  (chg_count),
      .chg_final  (chg_final),
      .chg_pool   (chg_pool),
      .chg_mask   (chg_mask),
      .chg_class  (chg_class),
      .chg_ack    (chg_ack),
      .chg_ppd    (chg_ppd),
      .unc_valid  (unc_valid_q),
      .unc_mask   (unc_mask_q),
      .unc_class  (unc_class_q),
      .cfg_valid  (chunk_cfg_valid),
      .cfg_queue  (cfg_queue),
      .cfg_value  (cfg_value),
      .room_flat  (room_flat),
      .shared_flat(shared_flat),
      .res_flat   (res_flat),
      .threshold  (threshold),
      .shared_used(shared_used)
  );

  // ==========================================================================
  // Write engines
  // ==========================================================================
  wire [             NP-1:0] wr_req;
  wire [  NP*LQ_CHUNK_W-1:0] wr_chunk;
  wire [  NP*LQ_CHUNK_W-1:0] wr_link;
  wire [ NP*LQ_CHUNK_DW-1:0] wr_data;
  wire [             NP-1:0] wr_grant;
  wire [             NP-1:0] pop_req;
  wire [             NP-1:0] pop_grant;
  wire                       pop_valid;
  wire                       pop_ok;
  wire [     LQ_CHUNK_W-1:0] pop_chunk;
  reg  [             NP-1:0] pop_owner_c_q;
  reg  [             NP-1:0] pop_owner_d_q;
  wire [           2*NP-1:0] hold_valid;
  wire [2*NP*LQ_CHUNK_W-1:0] hold_chunk;
  wire [           2*NP-1:0] open_valid;
  wire [2*NP*LQ_CHUNK_W-1:0] open_first;

  wire [             NP-1:0] cm_ready;
  wire [  NP*LQ_CHUNK_W-1:0] cm_first;
  wire [   NP*LQ_CCNT_W-1:0] cm_ccnt;
  wire [    NP*LQ_LEN_W-1:0] cm_len;
  wire [   NP*LQ_RXST_W-1:0] cm_status;
  wire [             NP-1:0] cm_trunc;
  wire [             NP-1:0] cm_ppd;
  wire [  NP*LQ_PMASK_W-1:0] cm_mask;
  wire [   NP*LQ_DROP_W-1:0] cm_drop;
  wire [  NP*LQ_CLASS_W-1:0] cm_class;
  wire [   NP*LQ_CCNT_W-1:0] cm_charged;
  wire [  NP*LQ_BINFO_W-1:0] cm_info;
  wire [             NP-1:0] cm_pop;

  genvar gp;
  generate
    for (gp = 0; gp < NP; gp = gp + 1) begin : g_wr
      lq_buf_wreng #(
          .FQ_DEPTH((gp == LQ_PORT_10G0 || gp == LQ_PORT_10G1) ? 4 : 2),
          .DINFO_W (LQ_BINFO_W)
      ) u_wreng (
          .clk       (clk),
          .rst_n     (rst_n),
          .run       (run),
          .rx_valid  (rx_valid[gp]),
          .rx_ready  (rx_ready[gp]),
          .rx_data   (rx_data[gp*LQ_WORD_W+:LQ_WORD_W]),
          .rx_sof    (rx_sof[gp]),
          .rx_eof    (rx_eof[gp]),
          .rx_nbytes (rx_nbytes[gp*LQ_NBYTES_W+:LQ_NBYTES_W]),
          .rx_status (rx_status[gp*LQ_RXST_W+:LQ_RXST_W]),
          .dec_valid (dec_valid && (dec_port == gp)),
          .dec_mask  (dec_mask),
          .dec_drop  (dec_drop),
          .dec_class (dec_class),
          .dec_info  (dec_info),
          .chg_req   (chg_req[gp]),
          .chg_count (chg_count[gp*LQ_CCNT_W+:LQ_CCNT_W]),
          .chg_final (chg_final[gp]),
          .chg_pool  (chg_pool[gp]),
          .chg_mask  (chg_mask[gp*LQ_PMASK_W+:LQ_PMASK_W]),
          .chg_class (chg_class[gp*LQ_CLASS_W+:LQ_CLASS_W]),
          .chg_ack   (chg_ack[gp]),
          .chg_ppd   (chg_ppd),
          .wr_req    (wr_req[gp]),
          .wr_chunk  (wr_chunk[gp*LQ_CHUNK_W+:LQ_CHUNK_W]),
          .wr_link   (wr_link[gp*LQ_CHUNK_W+:LQ_CHUNK_W]),
          .wr_data   (wr_data[gp*LQ_CHUNK_DW+:LQ_CHUNK_DW]),
          .wr_grant  (wr_grant[gp]),
          .pop_req   (pop_req[gp]),
          .pop_grant (pop_grant[gp]),
          .pop_valid (pop_valid && pop_owner_d_q[gp]),
          .pop_ok    (pop_ok),
          .pop_chunk (pop_chunk),
          .hold_valid(hold_valid[2*gp+:2]),
          .hold_chunk(hold_chunk[2*gp*LQ_CHUNK_W+:2*LQ_CHUNK_W]),
          .open_valid(open_valid[2*gp+:2]),
          .open_first(open_first[2*gp*LQ_CHUNK_W+:2*LQ_CHUNK_W]),
          .cm_ready  (cm_ready[gp]),
          .cm_first  (cm_first[gp*LQ_CHUNK_W+:LQ_CHUNK_W]),
          .cm_ccnt   (cm_ccnt[gp*LQ_CCNT_W+:LQ_CCNT_W]),
          .cm_len    (cm_len[gp*LQ_LEN_W+:LQ_LEN_W]),
          .cm_status (cm_status[gp*LQ_RXST_W+:LQ_RXST_W]),
          .cm_trunc  (cm_trunc[gp]),
          .cm_ppd    (cm_ppd[gp]),
          .cm_mask   (cm_mask[gp*LQ_PMASK_W+:LQ_PMASK_W]),
          .cm_drop   (cm_drop[gp*LQ_DROP_W+:LQ_DROP_W]),
          .cm_class  (cm_class[gp*LQ_CLASS_W+:LQ_CLASS_W]),
          .cm_charged(cm_charged[gp*LQ_CCNT_W+:LQ_CCNT_W]),
          .cm_info   (cm_info[gp*LQ_BINFO_W+:LQ_BINFO_W]),
          .cm_pop    (cm_pop[gp])
      );
    end
  endgenerate

  // ==========================================================================
  // Read engines
  // ==========================================================================
  wire [            NP-1:0] rd_cand_valid;
  wire [ NP*LQ_CHUNK_W-1:0] rd_cand_chunk;
  wire [            NP-1:0] rd_cand_start;
  wire [            NP-1:0] rd_cand_last;
  wire [NP*LQ_COPIES_W-1:0] rd_cand_copies;
  wire [ NP*LQ_CLASS_W-1:0] rd_cand_class;
  wire [            NP-1:0] rd_grant;
  reg  [            NP-1:0] rd_link_c_q;
  reg  [            NP-1:0] rd_link_d_q;
  wire [    LQ_CHUNK_W-1:0] link_rdata;

  generate
    for (gp = 0; gp < NP; gp = gp + 1) begin : g_rd
      lq_buf_rdeng u_rdeng (
          .clk        (clk),
          .rst_n      (rst_n),
          .rreq_valid (rreq_valid[gp]),
          .rreq_ready (rreq_ready[gp]),
          .rreq_rec   (rreq_rec[gp*LQ_RREQ_W+:LQ_RREQ_W]),
          .rd_credit  (rd_credit[gp]),
          .cand_valid (rd_cand_valid[gp]),
          .cand_chunk (rd_cand_chunk[gp*LQ_CHUNK_W+:LQ_CHUNK_W]),
          .cand_start (rd_cand_start[gp]),
          .cand_last  (rd_cand_last[gp]),
          .cand_copies(rd_cand_copies[gp*LQ_COPIES_W+:LQ_COPIES_W]),
          .cand_class (rd_cand_class[gp*LQ_CLASS_W+:LQ_CLASS_W]),
          .grant      (rd_grant[gp]),
          .link_valid (rd_link_d_q[gp]),
          .link_chunk (link_rdata)
      );
    end
  endgenerate

  // ==========================================================================
  // Discard walker
  // ==========================================================================
  wire                   cd_valid;
  wire [ LQ_CHUNK_W-1:0] cd_first;
  wire [  LQ_CCNT_W-1:0] cd_ccnt;
  wire [ LQ_PMASK_W-1:0] cd_mask;
  wire [ LQ_CLASS_W-1:0] cd_class;
  wire [  LQ_CCNT_W-1:0] cd_charged;
  wire [LQ_COPIES_W-1:0] cd_copies;
  wire [LQ_COPIES_W-1:0] cd_count;
  wire [        CDQ_W:0] cd_free;
  wire [ LQ_CHUNK_W-1:0] wk_job_first;
  reg                    wk_job_complete_q;
  wire                   wk_cand_valid;
  wire [ LQ_CHUNK_W-1:0] wk_cand_chunk;
  wire [LQ_COPIES_W-1:0] wk_cand_copies;
  wire [LQ_COPIES_W-1:0] wk_cand_count;
  wire                   wk_cand_last;
  wire [ LQ_PMASK_W-1:0] wk_cand_unc_mask;
  wire [ LQ_CLASS_W-1:0] wk_cand_unc_class;
  wire                   wk_grant;
  reg                    wk_link_c_q;
  reg                    wk_link_d_q;

  lq_buf_walker u_walker (
      .clk           (clk),
      .rst_n         (rst_n),
      .cd_valid      (cd_valid),
      .cd_first      (cd_first),
      .cd_ccnt       (cd_ccnt),
      .cd_mask       (cd_mask),
      .cd_class      (cd_class),
      .cd_charged    (cd_charged),
      .cd_copies     (cd_copies),
      .cd_count      (cd_count),
      .cd_free       (cd_free),
      .disc_valid    (disc_valid),
      .disc_ready    (disc_ready),
      .disc_rec      (disc_rec),
      .job_first     (wk_job_first),
      .job_complete  (wk_job_complete_q),
      .cand_valid    (wk_cand_valid),
      .cand_chunk    (wk_cand_chunk),
      .cand_copies   (wk_cand_copies),
      .cand_count    (wk_cand_count),
      .cand_last     (wk_cand_last),
      .cand_unc_mask (wk_cand_unc_mask),
      .cand_unc_class(wk_cand_unc_class),
      .grant         (wk_grant),
      .link_valid    (wk_link_d_q),
      .link_chunk    (link_rdata)
  );

  // ==========================================================================
  // Check stage: written-up-to marks, two cycles before the slot
  // ==========================================================================
  assign mark_held_valid = hold_valid;
  assign mark_held_chunk = hold_chunk;
  assign mark_open_valid = open_valid;
  assign mark_open_first = open_first;

  // Every unwritten chunk of a frame is one of its engine's two held
  // numbers, and a frame with an unwritten chunk has its first chunk among
  // the engines' open marks. Both sets only shrink for chunks in frames, so a
  // check made early can only leave a slot unused.
  // slot owners are picked by AND-OR over the ports, so no index passes port 10
  reg                      a_valid;
  reg                      a_start;
  reg     [LQ_CHUNK_W-1:0] a_chunk;
  integer                  n;
  always @(*) begin
    a_valid = 1'b0;
    a_start = 1'b0;
    a_chunk = {LQ_CHUNK_W{1'b0}};
    for (n = 0; n < NP; n = n + 1) begin
      if (cal_a_port == n[LQ_PORT_W-1:0]) begin
        a_valid = rd_cand_valid[n];
        a_start = rd_cand_start[n];
        a_chunk = rd_cand_chunk[n*LQ_CHUNK_W+:LQ_CHUNK_W];
      end
    end
  end
  wire a_fast = (cal_a_port == LQ_PORT_10G0[LQ_PORT_W-1:0]) ||
      (cal_a_port == LQ_PORT_10G1[LQ_PORT_W-1:0]);

  reg a_held_hit;
  reg a_open_hit;
  reg wk_open_hit;
  integer m;
  always @(*) begin
    a_held_hit  = 1'b0;
    a_open_hit  = 1'b0;
    wk_open_hit = 1'b0;
    for (m = 0; m < 2 * NP; m = m + 1) begin
      if (hold_valid[m] && (hold_chunk[m*LQ_CHUNK_W+:LQ_CHUNK_W] == a_chunk)) begin
        a_held_hit = 1'b1;
      end
      if (open_valid[m] && (open_first[m*LQ_CHUNK_W+:LQ_CHUNK_W] == a_chunk)) begin
        a_open_hit = 1'b1;
      end
      if (open_valid[m] && (open_first[m*LQ_CHUNK_W+:LQ_CHUNK_W] == wk_job_first)) begin
        wk_open_hit = 1'b1;
      end
    end
  end

  reg b_rd_ok_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_rd_ok_q         <= 1'b0;
      wk_job_complete_q <= 1'b0;
    end else begin
      b_rd_ok_q <= !cal_a_write && a_valid && !a_held_hit && !(a_fast && a_start && a_open_hit);
      wk_job_complete_q <= !wk_open_hit;
    end
  end

  // ==========================================================================
  // Grant stage, one cycle before the slot
  // ==========================================================================
  wire                   push_room;
  wire                   wb_room;
  wire                   walk_room;
  wire [         NP-1:0] b_port_hot = {{(NP - 1) {1'b0}}, 1'b1} << cal_b_port;

  reg                    b_wr_req;
  reg                    b_pop_req;
  reg  [ LQ_CHUNK_W-1:0] b_wr_chunk;
  reg  [ LQ_CHUNK_W-1:0] b_wr_link;
  reg  [LQ_CHUNK_DW-1:0] b_wr_data;
  reg                    b_rd_valid;
  reg                    b_rd_last;
  reg  [ LQ_CHUNK_W-1:0] b_rd_chunk;
  reg  [LQ_COPIES_W-1:0] b_rd_copies;
  reg  [ LQ_CLASS_W-1:0] b_rd_class;
  always @(*) begin
    b_wr_req    = 1'b0;
    b_pop_req   = 1'b0;
    b_wr_chunk  = {LQ_CHUNK_W{1'b0}};
    b_wr_link   = {LQ_CHUNK_W{1'b0}};
    b_wr_data   = {LQ_CHUNK_DW{1'b0}};
    b_rd_valid  = 1'b0;
    b_rd_last   = 1'b0;
    b_rd_chunk  = {LQ_CHUNK_W{1'b0}};
    b_rd_copies = {LQ_COPIES_W{1'b0}};
    b_rd_class  = {LQ_CLASS_W{1'b0}};
    for (n = 0; n < NP; n = n + 1) begin
      if (b_port_hot[n]) begin
        b_wr_req    = wr_req[n];
        b_pop_req   = pop_req[n];
        b_wr_chunk  = wr_chunk[n*LQ_CHUNK_W+:LQ_CHUNK_W];
        b_wr_link   = wr_link[n*LQ_CHUNK_W+:LQ_CHUNK_W];
        b_wr_data   = wr_data[n*LQ_CHUNK_DW+:LQ_CHUNK_DW];
        b_rd_valid  = rd_cand_valid[n];
        b_rd_last   = rd_cand_last[n];
        b_rd_chunk  = rd_cand_chunk[n*LQ_CHUNK_W+:LQ_CHUNK_W];
        b_rd_copies = rd_cand_copies[n*LQ_COPIES_W+:LQ_COPIES_W];
        b_rd_class  = rd_cand_class[n*LQ_CLASS_W+:LQ_CLASS_W];
      end
    end
  end

  wire b_write = run && cal_b_write && b_wr_req;
  wire b_rd_multi = (b_rd_copies > 4'd1);
  wire b_read = run && !cal_b_write && b_rd_ok_q && b_rd_valid &&
      push_room && (wb_room || !b_rd_multi);
  wire b_wk_multi = (wk_cand_copies > wk_cand_count);
  wire b_walk = run && !b_write && !b_read && wk_cand_valid && push_room &&
      (walk_room || !b_wk_multi);
  assign wr_grant  = b_write ? b_port_hot : {NP{1'b0}};
  assign pop_grant = (run && cal_b_write && b_pop_req) ? b_port_hot : {NP{1'b0}};
  assign rd_grant  = b_read ? b_port_hot : {NP{1'b0}};
  assign wk_grant  = b_walk;


  // access-stage commands
  reg                   c_pkt_en_q;
  reg                   c_pkt_we_q;
  reg [ LQ_CHUNK_W-1:0] c_pkt_addr_q;
  reg [LQ_CHUNK_DW-1:0] c_pkt_wdata_q;
  reg                   c_link_en_q;
  reg                   c_link_we_q;
  reg [ LQ_CHUNK_W-1:0] c_link_wdata_q;
  reg                   c_pop_q;
  reg                   c_rel_q;
  reg [LQ_COPIES_W-1:0] c_rel_copies_q;
  reg [LQ_COPIES_W-1:0] c_rel_count_q;
  reg                   c_read_q;
  reg                   c_last_q;
  reg [  LQ_PORT_W-1:0] c_port_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_pkt_en_q     <= 1'b0;
      c_pkt_we_q     <= 1'b0;
      c_link_en_q    <= 1'b0;
      c_link_we_q    <= 1'b0;
      c_pop_q        <= 1'b0;
      c_rel_q        <= 1'b0;
      c_read_q       <= 1'b0;
      c_last_q       <= 1'b0;
      c_port_q       <= {LQ_PORT_W{1'b0}};
      pop_owner_c_q  <= {NP{1'b0}};
      pop_owner_d_q  <= {NP{1'b0}};
      rd_link_c_q    <= {NP{1'b0}};
      rd_link_d_q    <= {NP{1'b0}};
      wk_link_c_q    <= 1'b0;
      wk_link_d_q    <= 1'b0;
      unc_valid_q    <= 1'b0;
      unc_mask_q     <= {LQ_PMASK_W{1'b0}};
      unc_class_q    <= {LQ_CLASS_W{1'b0}};
      c_rel_copies_q <= {LQ_COPIES_W{1'b0}};
      c_rel_count_q  <= {LQ_COPIES_W{1'b0}};
    end else begin
      c_pkt_en_q    <= b_write || b_read;
      c_pkt_we_q    <= b_write;
      c_link_en_q   <= b_write || b_read || b_walk;
      c_link_we_q   <= b_write;
      c_pop_q       <= pop_grant != {NP{1'b0}};
      pop_owner_c_q <= pop_grant;
      pop_owner_d_q <= pop_owner_c_q;
      c_rel_q       <= b_read || b_walk;
      c_read_q      <= b_read;
      c_last_q      <= b_read && b_rd_last;
      c_port_q      <= cal_b_port;
      rd_link_c_q   <= (b_read && !b_rd_last) ? b_port_hot : {NP{1'b0}};
      rd_link_d_q   <= rd_link_c_q;
      wk_link_c_q   <= b_walk && !wk_cand_last;
      wk_link_d_q   <= wk_link_c_q;
      if (b_read) begin
        c_rel_copies_q <= b_rd_copies;
        c_rel_count_q  <= {{(LQ_COPIES_W - 1) {1'b0}}, 1'b1};
      end else begin
        c_rel_copies_q <= wk_cand_copies;
        c_rel_count_q  <= wk_cand_count;
      end
      unc_valid_q <= b_read || b_walk;
      unc_mask_q  <= b_read ? b_port_hot : wk_cand_unc_mask;
      unc_class_q <= b_read ? b_rd_class : wk_cand_unc_class;
    end
  end

  always @(posedge clk) begin
    c_pkt_addr_q   <= b_write ? b_wr_chunk : (b_read ? b_rd_chunk : wk_cand_chunk);
    c_pkt_wdata_q  <= b_wr_data;
    c_link_wdata_q <= b_wr_link;
  end

  // ==========================================================================
  // Access stage: packet and link RAMs
  // ==========================================================================
  lq_ram_1p #(
      .DEPTH(LQ_NCHUNK),
      .WIDTH(LQ_CHUNK_DW)
  ) u_packet_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (c_pkt_en_q),
      .we   (c_pkt_we_q),
      .addr (c_pkt_addr_q),
      .wdata(c_pkt_wdata_q),
      .rdata(rd_data)
  );

  lq_ram_1p #(
      .DEPTH(LQ_NCHUNK),
      .WIDTH(LQ_CHUNK_W)
  ) u_link_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (c_link_en_q),
      .we   (c_link_we_q),
      .addr (c_pkt_addr_q),
      .wdata(c_link_wdata_q),
      .rdata(link_rdata)
  );

  // ==========================================================================
  // Free FIFO, done counts and release
  // ==========================================================================
  wire [LQ_CNT_W-1:0] free_count;

  lq_buf_free u_free (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_done   (free_ready),
      .pop_c       (c_pop_q),
      .pop_valid   (pop_valid),
      .pop_ok      (pop_ok),
      .pop_chunk   (pop_chunk),
      .rel_c       (c_rel_q),
      .rel_chunk_c (c_pkt_addr_q),
      .rel_copies_c(c_rel_copies_q),
      .rel_count_c (c_rel_count_q),
      .push_room   (push_room),
      .wb_room     (wb_room),
      .walk_room   (walk_room),
      .push_valid  (push_valid),
      .push_chunk  (push_chunk),
      .free_count  (free_count)
  );

  // ==========================================================================
  // Read return bus
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid <= 1'b0;
      rd_port  <= {LQ_PORT_W{1'b0}};
      rd_last  <= 1'b0;
    end else begin
      rd_valid <= c_read_q;
      rd_port  <= c_port_q;
      rd_last  <= c_last_q;
    end
  end

  // ==========================================================================
  // Commit
  // ==========================================================================
  wire                 drop_valid;
  wire [LQ_PORT_W-1:0] drop_port;
  wire [LQ_DROP_W-1:0] drop_reason;

  lq_buf_commit u_commit (
      .clk           (clk),
      .rst_n         (rst_n),
      .cm_ready      (cm_ready),
      .cm_first      (cm_first),
      .cm_ccnt       (cm_ccnt),
      .cm_len        (cm_len),
      .cm_status     (cm_status),
      .cm_trunc      (cm_trunc),
      .cm_ppd        (cm_ppd),
      .cm_mask       (cm_mask),
      .cm_drop       (cm_drop),
      .cm_class      (cm_class),
      .cm_charged    (cm_charged),
      .cm_info       (cm_info),
      .cm_pop        (cm_pop),
      .cd_free       (cd_free),
      .max_sdu_flat  (max_sdu_flat),
      .learn_valid   (learn_valid),
      .learn_mac     (learn_mac),
      .learn_vid     (learn_vid),
      .learn_port    (learn_port),
      .pcm_valid     (pcm_valid),
      .pcm_filtv     (pcm_filtv),
      .pcm_filter    (pcm_filter),
      .pcm_metv      (pcm_metv),
      .pcm_meter     (pcm_meter),
      .pcm_len       (pcm_len),
      .pcm_drop      (pcm_drop),
      .pcm_dei       (pcm_dei),
      .pcm_late      (pcm_late),
      .pcm_rsp_valid (pcm_rsp_valid),
      .pcm_rsp_drop  (pcm_rsp_drop),
      .pcm_rsp_de    (pcm_rsp_de),
      .pcm_hold      (pcm_hold),
      .enq_valid     (enq_valid),
      .enq_mask      (enq_mask),
      .enq_rec       (enq_rec),
      .drop_valid    (drop_valid),
      .drop_port     (drop_port),
      .drop_reason   (drop_reason),
      .copy_ppd      (copy_ppd),
      .copy_queue_sdu(copy_queue_sdu),
      .cd_valid      (cd_valid),
      .cd_first      (cd_first),
      .cd_ccnt       (cd_ccnt),
      .cd_mask       (cd_mask),
      .cd_class      (cd_class),
      .cd_charged    (cd_charged),
      .cd_copies     (cd_copies),
      .cd_count      (cd_count),
      .desc_rel_valid(desc_rel_valid),
      .desc_rel_mask (desc_rel_mask),
      .desc_rel_class(desc_rel_class)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================
  lq_buf_regs u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .run            (run),
      .rb_req         (rb_req),
      .rb_wr          (rb_wr),
      .rb_addr        (rb_addr),
      .rb_wdata       (rb_wdata),
      .rb_ack         (rb_ack),
      .rb_err         (rb_err),
      .rb_rdata       (rb_rdata),
      .free_count     (free_count),
      .shared_used    (shared_used),
      .res_flat       (res_flat),
      .room_flat      (room_flat),
      .shared_flat    (shared_flat),
      .res_desc_flat  (res_desc_flat),
      .dt_shift       (dt_shift),
      .chunk_cfg_valid(chunk_cfg_valid),
      .desc_cfg_valid (desc_cfg_valid),
      .cfg_queue      (cfg_queue),
      .cfg_value      (cfg_value),
      .max_sdu_flat   (max_sdu_flat),
      .drop_valid     (drop_valid),
      .drop_port      (drop_port),
      .drop_reason    (drop_reason),
      .copy_thresh    (copy_thresh),
      .copy_desc      (copy_desc),
      .copy_ppd       (copy_ppd),
      .copy_queue_sdu (copy_queue_sdu),
      .counters_ready (counters_ready),
      .count_overflow (count_overflow),
      .irq_evt        (irq_evt)
  );

endmodule
