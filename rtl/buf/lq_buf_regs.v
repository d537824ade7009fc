// ============================================================================
// lq_buf_regs.v : buffer registers, drop counters and interrupt
// ============================================================================

module lq_buf_regs (
    clk,
    rst_n,
    run,
    rb_req,
    rb_wr,
    rb_addr,
    rb_wdata,
    rb_ack,
    rb_err,
    rb_rdata,
    free_count,
    shared_used,
    res_flat,
    room_flat,
    shared_flat,
    res_desc_flat,
    dt_shift,
    chunk_cfg_valid,
    desc_cfg_valid,
    cfg_queue,
    cfg_value,
    max_sdu_flat,
    drop_valid,
    drop_port,
    drop_reason,
    copy_thresh,
    copy_desc,
    copy_ppd,
    copy_queue_sdu,
    counters_ready,
    count_overflow,
    irq_evt
);

  `include "lq_defs.vh"
  `include "lq_regs.vh"

  localparam integer NP = LQ_NPORT;
  localparam integer NQ = LQ_NQUEUE;
  localparam integer CNT_DEPTH = NP * 32;
  localparam integer CNT_ADDR_W = 9;
  localparam integer INCQ_DEPTH = 16;
  localparam integer INCQ_W = 4;
  localparam integer NCOPY = 4;
  localparam [LQ_CNT_W-1:0] LOW_MARK_RESET = 15'd256;
  localparam [CNT_ADDR_W-1:0] CNT_LAST = CNT_DEPTH[CNT_ADDR_W-1:0] - 1'b1;

  input wire clk;
  input wire rst_n;
  input wire run;

  input wire rb_req;
  input wire rb_wr;
  input wire [LQ_RB_ADDR_W-1:0] rb_addr;
  input wire [LQ_RB_DATA_W-1:0] rb_wdata;
  output reg rb_ack;
  output reg rb_err;
  output reg [LQ_RB_DATA_W-1:0] rb_rdata;

  input wire [LQ_CNT_W-1:0] free_count;
  input wire [LQ_CNT_W-1:0] shared_used;
  input wire [NQ*LQ_CNT_W-1:0] res_flat;
  input wire [NQ*LQ_CNT_W-1:0] room_flat;
  input wire [NQ*LQ_CNT_W-1:0] shared_flat;
  input wire [NQ*LQ_DESC_W-1:0] res_desc_flat;

  output reg [3:0] dt_shift;
  output reg chunk_cfg_valid;
  output reg desc_cfg_valid;
  output reg [LQ_QUEUE_W-1:0] cfg_queue;
  output reg [LQ_CNT_W-1:0] cfg_value;
  output wire [NQ*LQ_LEN_W-1:0] max_sdu_flat;

  input wire drop_valid;
  input wire [LQ_PORT_W-1:0] drop_port;
  input wire [LQ_DROP_W-1:0] drop_reason;
  input wire [NP-1:0] copy_thresh;
  input wire [NP-1:0] copy_desc;
  input wire [NP-1:0] copy_ppd;
  input wire [NP-1:0] copy_queue_sdu;
  output reg counters_ready;
  output reg count_overflow;
  output wire [LQ_IRQ_W-1:0] irq_evt;

  // ==========================================================================
  // Decode
  // ==========================================================================
  localparam [LQ_RB_ADDR_W-1:0] A_FREE = LQ_BUF_FREE[LQ_RB_ADDR_W-1:0];
  localparam [LQ_RB_ADDR_W-1:0] A_USED = LQ_BUF_SHARED_USED[LQ_RB_ADDR_W-1:0];
  localparam [LQ_RB_ADDR_W-1:0] A_SHIFT = LQ_BUF_DT_SHIFT[LQ_RB_ADDR_W-1:0];
  localparam [LQ_RB_ADDR_W-1:0] A_LOW = LQ_BUF_LOW_MARK[LQ_RB_ADDR_W-1:0];
  localparam [LQ_RB_ADDR_W-1:0] A_RES = LQ_BUF_RES_CHUNK_BASE[LQ_RB_ADDR_W-1:0];
  localparam [LQ_RB_ADDR_W-1:0] A_RDESC = LQ_BUF_RES_DESC_BASE[LQ_RB_ADDR_W-1:0];
  localparam [LQ_RB_ADDR_W-1:0] A_QCHUNKS = LQ_BUF_Q_CHUNKS_BASE[LQ_RB_ADDR_W-1:0];
  localparam [LQ_RB_ADDR_W-1:0] A_MAXSDU = LQ_BUF_MAX_SDU_BASE[LQ_RB_ADDR_W-1:0];
  localparam [LQ_RB_ADDR_W-1:0] A_DROP = LQ_BUF_DROP_BASE[LQ_RB_ADDR_W-1:0];
  localparam [LQ_RB_ADDR_W-1:0] A_COPY = LQ_BUF_COPY_DROP_BASE[LQ_RB_ADDR_W-1:0];
  localparam integer QTABLE_BYTES = NQ * 4;
  localparam [LQ_RB_ADDR_W-1:0] QTABLE_LEN = QTABLE_BYTES[LQ_RB_ADDR_W-1:0];

  reg busy_q;
  reg wr_q;
  reg [LQ_RB_ADDR_W-1:0] addr_q;
  // only the low bits of a write are stored by any register here
  /* verilator lint_off UNUSEDSIGNAL */
  reg [LQ_RB_DATA_W-1:0] wdata_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [1:0] step_q;

  wire [LQ_RB_ADDR_W-1:0] off_res = addr_q - A_RES;
  wire [LQ_RB_ADDR_W-1:0] off_rdesc = addr_q - A_RDESC;
  wire [LQ_RB_ADDR_W-1:0] off_qch = addr_q - A_QCHUNKS;
  wire [LQ_RB_ADDR_W-1:0] off_maxsdu = addr_q - A_MAXSDU;
  wire [LQ_RB_ADDR_W-1:0] off_drop = addr_q - A_DROP;
  wire [LQ_RB_ADDR_W-1:0] off_copy = addr_q - A_COPY;

  wire aligned = (addr_q[1:0] == 2'b00);
  wire hit_free = aligned && (addr_q == A_FREE);
  wire hit_used = aligned && (addr_q == A_USED);
  wire hit_shift = aligned && (addr_q == A_SHIFT);
  wire hit_low = aligned && (addr_q == A_LOW);
  wire hit_res = aligned && (addr_q >= A_RES) && (off_res < QTABLE_LEN);
  wire hit_rdesc = aligned && (addr_q >= A_RDESC) && (off_rdesc < QTABLE_LEN);
  wire hit_qch = aligned && (addr_q >= A_QCHUNKS) && (off_qch < QTABLE_LEN);
  wire hit_maxsdu = aligned && (addr_q >= A_MAXSDU) && (off_maxsdu < QTABLE_LEN);
  wire [3:0] drop_p = off_drop[10:7];
  wire [4:0] drop_r = off_drop[6:2];
  wire hit_drop = aligned && (addr_q >= A_DROP) && (drop_p < NP[3:0]) &&
      (drop_r < LQ_NDROP[4:0]) && (off_drop < 12'h580);
  wire [3:0] copy_p = off_copy[7:4];
  wire [1:0] copy_k = off_copy[3:2];
  wire hit_copy = aligned && (addr_q >= A_COPY) && (off_copy < 12'h0B0);
  wire mapped = hit_free || hit_used || hit_shift || hit_low || hit_res || hit_rdesc ||
      hit_qch || hit_maxsdu || hit_drop || hit_copy;

  wire [LQ_QUEUE_W-1:0] q_res = off_res[LQ_QUEUE_W+1:2];
  wire [LQ_QUEUE_W-1:0] q_rdesc = off_rdesc[LQ_QUEUE_W+1:2];
  wire [LQ_QUEUE_W-1:0] q_qch = off_qch[LQ_QUEUE_W+1:2];
  wire [LQ_QUEUE_W-1:0] q_maxsdu = off_maxsdu[LQ_QUEUE_W+1:2];

  // ==========================================================================
  // Drop counter RAM, read-modify-write
  // ==========================================================================
  reg [CNT_ADDR_W-1:0] incq_q[0:INCQ_DEPTH-1];
  reg [INCQ_W-1:0] incq_head_q;
  reg [INCQ_W-1:0] incq_tail_q;
  reg [INCQ_W:0] incq_count_q;
  reg [1:0] rmw_q;
  reg [CNT_ADDR_W-1:0] rmw_addr_q;
  reg [31:0] rmw_data_q;
  reg [CNT_ADDR_W-1:0] sweep_q;
  reg csr_read_q;
  wire [31:0] cnt_rdata;

  localparam [1:0] RMW_IDLE = 2'd0;
  localparam [1:0] RMW_READ = 2'd1;
  localparam [1:0] RMW_WRITE = 2'd2;

  // a counter read waits for a write-back in progress
  wire csr_cnt_wait = busy_q && (step_q == 2'd0) && hit_drop && !wr_q && (rmw_q == RMW_WRITE);
  wire csr_cnt_read = busy_q && (step_q == 2'd0) && hit_drop && !wr_q && (rmw_q != RMW_WRITE);
  wire rmw_start = counters_ready && (rmw_q == RMW_IDLE) && !csr_cnt_read &&
      (incq_count_q != {(INCQ_W + 1) {1'b0}});
  wire [CNT_ADDR_W-1:0] csr_cnt_addr = {drop_p, drop_r};

  wire ram_access = !counters_ready || csr_cnt_read || rmw_start || (rmw_q == RMW_WRITE);
  wire ram_we = !counters_ready || (rmw_q == RMW_WRITE);
  wire [CNT_ADDR_W-1:0] ram_addr = !counters_ready ? sweep_q :
      (rmw_q == RMW_WRITE) ? rmw_addr_q : csr_cnt_read ? csr_cnt_addr : incq_q[incq_head_q];

  // The flops hold any value until the first clock edge in reset, so an
  // access past the last counter is refused to keep the RAM in range.
  wire ram_en = ram_access && (ram_addr <= CNT_LAST);
  wire [31:0] ram_wdata = !counters_ready ? 32'd0 : rmw_data_q;

  lq_ram_1p #(
      .DEPTH(CNT_DEPTH),
      .WIDTH(32)
  ) u_count_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(cnt_rdata)
  );

  wire inc_push = drop_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counters_ready <= 1'b0;
      sweep_q        <= {CNT_ADDR_W{1'b0}};
      incq_head_q    <= {INCQ_W{1'b0}};
      incq_tail_q    <= {INCQ_W{1'b0}};
      incq_count_q   <= {(INCQ_W + 1) {1'b0}};
      rmw_q          <= RMW_IDLE;
      rmw_addr_q     <= {CNT_ADDR_W{1'b0}};
      rmw_data_q     <= 32'd0;
      count_overflow <= 1'b0;
      csr_read_q     <= 1'b0;
    end else begin
      if (!counters_ready) begin
        sweep_q <= sweep_q + 1'b1;
        if (sweep_q == CNT_LAST) begin
          counters_ready <= 1'b1;
        end
      end
      csr_read_q <= csr_cnt_read;

      // increments wait in a queue; one drop per cycle at most arrives
      if (inc_push) begin
        incq_q[incq_tail_q] <= {drop_port, drop_reason};
        incq_tail_q         <= incq_tail_q + 1'b1;
      end
      count_overflow <= inc_push && (incq_count_q == INCQ_DEPTH[INCQ_W:0]) && !rmw_start;
      incq_count_q   <= incq_count_q + {{INCQ_W{1'b0}}, inc_push} - {{INCQ_W{1'b0}}, rmw_start};
      if (rmw_start) begin
        incq_head_q <= incq_head_q + 1'b1;
        rmw_addr_q  <= incq_q[incq_head_q];
      end

      case (rmw_q)
        RMW_IDLE: rmw_q <= rmw_start ? RMW_READ : RMW_IDLE;
        RMW_READ: rmw_q <= RMW_WRITE;
        default:  rmw_q <= RMW_IDLE;
      endcase
      if (rmw_q == RMW_READ) begin
        rmw_data_q <= cnt_rdata + 32'd1;
      end
    end
  end

  // ==========================================================================
  // Copy drop counters
  // ==========================================================================
  reg [31:0] copy_count_q[0:NP*NCOPY-1];
  integer i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NP * NCOPY; i = i + 1) begin
        copy_count_q[i] <= 32'd0;
      end
    end else begin
      for (i = 0; i < NP; i = i + 1) begin
        if (copy_thresh[i]) begin
          copy_count_q[i*NCOPY] <= copy_count_q[i*NCOPY] + 32'd1;
        end
        if (copy_desc[i]) begin
          copy_count_q[i*NCOPY+1] <= copy_count_q[i*NCOPY+1] + 32'd1;
        end
        if (copy_ppd[i]) begin
          copy_count_q[i*NCOPY+2] <= copy_count_q[i*NCOPY+2] + 32'd1;
        end
        if (copy_queue_sdu[i]) begin
          copy_count_q[i*NCOPY+3] <= copy_count_q[i*NCOPY+3] + 32'd1;
        end
      end
    end
  end

  // ==========================================================================
  // Queue maximum SDU table
  // ==========================================================================
  reg [LQ_LEN_W-1:0] max_sdu_q[0:NQ-1];
  wire max_sdu_write = busy_q && !csr_cnt_wait && (step_q == 2'd2) && wr_q && hit_maxsdu;

  integer q;
  genvar gq;
  generate
    for (gq = 0; gq < NQ; gq = gq + 1) begin : g_max_sdu
      assign max_sdu_flat[gq*LQ_LEN_W+:LQ_LEN_W] = max_sdu_q[gq];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (q = 0; q < NQ; q = q + 1) begin
        max_sdu_q[q] <= {LQ_LEN_W{1'b0}};
      end
    end else begin
      for (q = 0; q < NQ; q = q + 1) begin
        if (max_sdu_write && (q_maxsdu == q[LQ_QUEUE_W-1:0])) begin
          max_sdu_q[q] <= wdata_q[LQ_LEN_W-1:0];
        end
      end
    end
  end

  // ==========================================================================
  // Register access
  // ==========================================================================
  reg     [ LQ_CNT_W-1:0] low_mark_q;
  reg     [         31:0] table_q;
  // table reads as AND-OR over the entries, so no index passes the end
  reg     [ LQ_CNT_W-1:0] qch_res;
  reg     [ LQ_CNT_W-1:0] qch_room;
  reg     [ LQ_CNT_W-1:0] qch_shared;
  reg     [ LQ_CNT_W-1:0] res_value;
  reg     [LQ_DESC_W-1:0] rdesc_value;
  reg     [ LQ_LEN_W-1:0] max_sdu_value;
  reg     [         31:0] copy_value;
  integer                 e;
  integer                 k;
  always @(*) begin
    qch_res       = {LQ_CNT_W{1'b0}};
    qch_room      = {LQ_CNT_W{1'b0}};
    qch_shared    = {LQ_CNT_W{1'b0}};
    res_value     = {LQ_CNT_W{1'b0}};
    rdesc_value   = {LQ_DESC_W{1'b0}};
    max_sdu_value = {LQ_LEN_W{1'b0}};
    copy_value    = 32'd0;
    for (e = 0; e < NQ; e = e + 1) begin
      if (q_qch == e[LQ_QUEUE_W-1:0]) begin
        qch_res    = res_flat[e*LQ_CNT_W+:LQ_CNT_W];
        qch_room   = room_flat[e*LQ_CNT_W+:LQ_CNT_W];
        qch_shared = shared_flat[e*LQ_CNT_W+:LQ_CNT_W];
      end
      if (q_res == e[LQ_QUEUE_W-1:0]) begin
        res_value = res_flat[e*LQ_CNT_W+:LQ_CNT_W];
      end
      if (q_rdesc == e[LQ_QUEUE_W-1:0]) begin
        rdesc_value = res_desc_flat[e*LQ_DESC_W+:LQ_DESC_W];
      end
      if (q_maxsdu == e[LQ_QUEUE_W-1:0]) begin
        max_sdu_value = max_sdu_q[e];
      end
    end
    for (e = 0; e < NP; e = e + 1) begin
      for (k = 0; k < NCOPY; k = k + 1) begin
        if ((copy_p == e[3:0]) && (copy_k == k[1:0])) begin
          copy_value = copy_count_q[e*NCOPY+k];
        end
      end
    end
  end

  // A queue's chunk count is sampled in the table read and summed in the
  // next step, so the sum does not follow the table select.
  reg [LQ_CNT_W-1:0] qch_res_q;
  reg [LQ_CNT_W-1:0] qch_room_q;
  reg [LQ_CNT_W-1:0] qch_shared_q;
  wire [LQ_CNT_W-1:0] qch_value = qch_res_q - qch_room_q + qch_shared_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q          <= 1'b0;
      wr_q            <= 1'b0;
      addr_q          <= {LQ_RB_ADDR_W{1'b0}};
      wdata_q         <= {LQ_RB_DATA_W{1'b0}};
      step_q          <= 2'd0;
      rb_ack          <= 1'b0;
      rb_err          <= 1'b0;
      rb_rdata        <= {LQ_RB_DATA_W{1'b0}};
      dt_shift        <= 4'd0;
      low_mark_q      <= LOW_MARK_RESET;
      chunk_cfg_valid <= 1'b0;
      desc_cfg_valid  <= 1'b0;
      cfg_queue       <= {LQ_QUEUE_W{1'b0}};
      cfg_value       <= {LQ_CNT_W{1'b0}};
      table_q         <= 32'd0;
      qch_res_q       <= {LQ_CNT_W{1'b0}};
      qch_room_q      <= {LQ_CNT_W{1'b0}};
      qch_shared_q    <= {LQ_CNT_W{1'b0}};
    end else begin
      rb_ack          <= 1'b0;
      rb_err          <= 1'b0;
      chunk_cfg_valid <= 1'b0;
      desc_cfg_valid  <= 1'b0;
      if (rb_req && !busy_q) begin
        busy_q  <= 1'b1;
        wr_q    <= rb_wr;
        addr_q  <= rb_addr;
        wdata_q <= rb_wdata;
        step_q  <= 2'd0;
      end else if (busy_q && !csr_cnt_wait) begin
        step_q <= step_q + 2'd1;
        case (step_q)
          2'd0: begin
            // table read, registered before the answer
            table_q      <= 32'd0;
            qch_res_q    <= qch_res;
            qch_room_q   <= qch_room;
            qch_shared_q <= qch_shared;
            if (hit_res) begin
              table_q[LQ_CNT_W-1:0] <= res_value;
            end else if (hit_rdesc) begin
              table_q[LQ_DESC_W-1:0] <= rdesc_value;
            end else if (hit_maxsdu) begin
              table_q[LQ_LEN_W-1:0] <= max_sdu_value;
            end else if (hit_copy) begin
              table_q <= copy_value;
            end else if (hit_free) begin
              table_q[LQ_CNT_W-1:0] <= free_count;
            end else if (hit_used) begin
              table_q[LQ_CNT_W-1:0] <= shared_used;
            end else if (hit_shift) begin
              table_q[3:0] <= dt_shift;
            end else if (hit_low) begin
              table_q[LQ_CNT_W-1:0] <= low_mark_q;
            end
          end
          2'd1: begin
            if (csr_read_q) begin
              table_q <= cnt_rdata;
            end else if (hit_qch) begin
              table_q[LQ_CNT_W-1:0] <= qch_value;
            end
          end
          default: begin
            busy_q   <= 1'b0;
            rb_ack   <= 1'b1;
            rb_err   <= !mapped;
            rb_rdata <= (wr_q || !mapped) ? {LQ_RB_DATA_W{1'b0}} : table_q;
            if (wr_q && mapped) begin
              if (hit_shift) begin
                dt_shift <= wdata_q[3:0];
              end
              if (hit_low) begin
                low_mark_q <= wdata_q[LQ_CNT_W-1:0];
              end
              if (hit_res) begin
                chunk_cfg_valid <= 1'b1;
                cfg_queue       <= q_res;
                cfg_value       <= wdata_q[LQ_CNT_W-1:0];
              end
              if (hit_rdesc) begin
                desc_cfg_valid <= 1'b1;
                cfg_queue      <= q_rdesc;
                cfg_value      <= {{(LQ_CNT_W - LQ_DESC_W) {1'b0}}, wdata_q[LQ_DESC_W-1:0]};
              end
            end
          end
        endcase
      end
    end
  end

  // ==========================================================================
  // Low-buffer interrupt
  // ==========================================================================
  reg low_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q <= 1'b0;
    end else begin
      low_q <= run && (free_count < low_mark_q);
    end
  end

  wire low_now = run && (free_count < low_mark_q);
  assign irq_evt = {
    {(LQ_IRQ_W - LQ_IRQB_BUF_LOW - 1) {1'b0}}, low_now && !low_q, {LQ_IRQB_BUF_LOW{1'b0}}
  };

endmodule
