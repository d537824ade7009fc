// ============================================================================
// tb_lq_psfp.sv : stream filter stage and filter counter testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_lq_psfp;

`ifdef LQ_TB_REDUCED
  localparam bit HAS_PSFP = 1'b0;
`else
  localparam bit HAS_PSFP = 1'b1;
`endif

  `include "lq_defs.vh"
  `include "lq_regs.vh"

  logic         clk = 1'b0;
  logic         rst_n;

  // Reset falls before the first clock edge, so the design is in reset
  // from that edge on rather than only after it
  initial begin
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
  end
  logic         in_valid = 1'b0;
  logic [335:0] in_rec = '0;
  logic         out_valid;
  logic [335:0] out_rec;
  logic         cm_valid = 1'b0;
  logic         cm_filtv = 1'b0;
  logic [  7:0] cm_filter = '0;
  logic         cm_metv = 1'b0;
  logic [  7:0] cm_meter = '0;
  logic [ 10:0] cm_len = '0;
  logic [  4:0] cm_drop = '0;
  logic         cm_rsp_valid;
  logic         cm_rsp_drop;
  logic         rb_req = 1'b0;
  logic         rb_wr = 1'b0;
  logic [ 11:0] rb_addr = '0;
  logic [ 31:0] rb_wdata = '0;
  logic         rb_ack;
  logic         rb_err;
  logic [ 31:0] rb_rdata;
  logic [ 15:0] irq_evt;
  logic         init_done;

  always #1.5 clk = ~clk;

  lq_psfp #(
      .LQ_HAS_PSFP(HAS_PSFP)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .time_sched  (64'd0),
      .time_mono   (32'd0),
      .time_step   (1'b0),
      .in_valid    (in_valid),
      .in_rec      (in_rec),
      .out_valid   (out_valid),
      .out_rec     (out_rec),
      .cm_valid    (cm_valid),
      .cm_filtv    (cm_filtv),
      .cm_filter   (cm_filter),
      .cm_metv     (cm_metv),
      .cm_meter    (cm_meter),
      .cm_len      (cm_len),
      .cm_drop     (cm_drop),
      .cm_dei      (1'b0),
      .cm_late     (1'b0),
      .cm_rsp_valid(cm_rsp_valid),
      .cm_rsp_drop (cm_rsp_drop),
      .rb_req      (rb_req),
      .rb_wr       (rb_wr),
      .rb_addr     (rb_addr),
      .rb_wdata    (rb_wdata),
      .rb_ack      (rb_ack),
      .rb_err      (rb_err),
      .rb_rdata    (rb_rdata),
      .irq_evt     (irq_evt),
      .init_done   (init_done)
  );

  // ==========================================================================
  // Model
  // ==========================================================================
  bit          [10:0] sdu_m      [256];
  bit                 metv_m     [256];
  bit          [ 7:0] meter_m    [256];
  bit          [ 6:0] gate_m     [256];
  bit                 gatev_m    [256];
  bit                 block_m    [256];
  bit                 blocked_m  [256];
  int unsigned        count_m    [256] [5];
  int                 errors = 0;
  int                 checks = 0;

  task automatic check(input bit cond, input string what);
    checks++;
    if (!cond) begin
      $error("%s", what);
      errors++;
    end
  endtask

  task automatic rb_write(input bit [11:0] addr, input bit [31:0] data);
    @(posedge clk);
    rb_req   <= 1'b1;
    rb_wr    <= 1'b1;
    rb_addr  <= addr;
    rb_wdata <= data;
    @(posedge clk);
    rb_req <= 1'b0;
    while (!rb_ack) @(posedge clk);
    check(!rb_err, $sformatf("write 0x%03h refused", addr));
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

  task automatic wait_idle();
    bit [31:0] status;
    do rb_read(LQ_FLT_STATUS[11:0], status); while (status[0]);
  endtask

  task automatic set_filter(int f, bit [10:0] sdu, bit metv, bit [7:0] meter, bit [6:0] gate,
                            bit gatev, bit block, bit blocked);
    sdu_m[f] = sdu;
    metv_m[f] = metv;
    meter_m[f] = meter;
    gate_m[f] = gate;
    gatev_m[f] = gatev;
    block_m[f] = block;
    blocked_m[f] = blocked;
    rb_write(LQ_FLT_ADDR[11:0], 32'(f));
    rb_write(LQ_FLT_DATA0[11:0], {meter, 7'd0, metv, 5'd0, sdu});
    rb_write(LQ_FLT_DATA1[11:0], {21'd0, blocked, block, gatev, 1'b0, gate});
    rb_write(LQ_FLT_CMD[11:0], 32'd1);
    wait_idle();
  endtask

  task automatic check_filter(int f);
    bit [31:0] d0;
    bit [31:0] d1;
    rb_write(LQ_FLT_ADDR[11:0], 32'(f));
    rb_write(LQ_FLT_CMD[11:0], 32'd0);
    wait_idle();
    rb_read(LQ_FLT_DATA0[11:0], d0);
    rb_read(LQ_FLT_DATA1[11:0], d1);
    check(
        d0 == {meter_m[f], 7'd0, metv_m[f], 5'd0, sdu_m[f]} &&
          d1 == {21'd0, blocked_m[f], block_m[f], gatev_m[f], 1'b0, gate_m[f]},
        $sformatf("filter %0d read back %08h %08h", f, d0, d1));
  endtask

  task automatic check_count(int f, int c);
    bit [31:0] value;
    rb_write(LQ_FLT_CNT_ADDR[11:0], {21'd0, 3'(c), 8'(f)});
    wait_idle();
    rb_read(LQ_FLT_CNT_DATA[11:0], value);
    check(value == count_m[f][c], $sformatf(
          "filter %0d counter %0d: %0d, model %0d", f, c, value, count_m[f][c]));
  endtask

  // ==========================================================================
  // Header stage checker: exactly three cycles, fields from the model
  // ==========================================================================
  bit [335:0] exp_q[$];
  int headers = 0;

  function automatic bit [335:0] model_filter(bit [335:0] rec);
    bit [335:0] out = rec;
    bit strv = rec[LQ_PREC_STRV_BIT];
    bit [7:0] f = rec[LQ_PREC_STRH_LSB+:8];
    if (!HAS_PSFP) return rec;
    out[LQ_PREC_FILTV_BIT] = strv;
    out[LQ_PREC_FILTER_LSB+:8] = strv ? f : 8'd0;
    out[LQ_PREC_MAXSDU_LSB+:11] = strv ? sdu_m[f] : 11'd0;
    out[LQ_PREC_METV_BIT] = strv && metv_m[f];
    out[LQ_PREC_METER_LSB+:8] = strv ? meter_m[f] : 8'd0;
    if (strv && blocked_m[f] && rec[LQ_PREC_DROP_LSB+:5] == 0) begin
      out[LQ_PREC_DROP_LSB+:5]   = LQ_DROP_SDU;
      out[LQ_PREC_DMASK_LSB+:11] = '0;
    end
    return out;
  endfunction

  logic [2:0] in_pipe;
  always @(posedge clk) begin
    in_pipe <= {in_pipe[1:0], in_valid};
    if (in_valid) exp_q.push_back(model_filter(in_rec));
    if (rst_n) check(out_valid == in_pipe[2], "header latency");
    if (rst_n && out_valid) begin
      bit [335:0] exp;
      exp = exp_q.pop_front();
      headers++;
      check(out_rec == exp, $sformatf(
            "header %0d: filtv %0b/%0b sdu %0d/%0d metv %0b/%0b drop %0d/%0d",
            headers,
            out_rec[LQ_PREC_FILTV_BIT],
            exp[LQ_PREC_FILTV_BIT],
            out_rec[LQ_PREC_MAXSDU_LSB+:11],
            exp[LQ_PREC_MAXSDU_LSB+:11],
            out_rec[LQ_PREC_METV_BIT],
            exp[LQ_PREC_METV_BIT],
            out_rec[LQ_PREC_DROP_LSB+:5],
            exp[LQ_PREC_DROP_LSB+:5]
            ));
    end
  end

  // commit answers: exactly LQ_PSFP_CM_LAT cycles, never a drop
  logic [LQ_PSFP_CM_LAT-1:0] cm_pipe;
  always @(posedge clk) begin
    cm_pipe <= {cm_pipe[LQ_PSFP_CM_LAT-2:0], cm_valid};
    if (rst_n) check(cm_rsp_valid == cm_pipe[LQ_PSFP_CM_LAT-1] && !cm_rsp_drop, "commit answer");
  end

  task automatic send_header(bit strv, bit [7:0] handle, bit [4:0] drop);
    bit [335:0] rec;
    rec = {
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    };
    rec[LQ_PREC_W-1:LQ_PREC_MAXSDU_LSB] = '0;
    rec[LQ_PREC_STRV_BIT] = strv;
    rec[LQ_PREC_STRH_LSB+:8] = strv ? handle : 8'd0;
    rec[LQ_PREC_DROP_LSB+:5] = drop;
    @(posedge clk);
    in_valid <= 1'b1;
    in_rec   <= rec;
    @(posedge clk);
    in_valid <= 1'b0;
    repeat (2) @(posedge clk);
  endtask

  task automatic commit(bit filtv, bit [7:0] f, bit [4:0] drop);
    if (filtv) begin
      count_m[f][0]++;
      case (drop)
        LQ_DROP_NONE: count_m[f][1]++;
        LQ_DROP_SDU: count_m[f][2]++;
        LQ_DROP_SGATE: count_m[f][3]++;
        default: ;
      endcase
      if (drop == LQ_DROP_SDU && block_m[f]) blocked_m[f] = 1'b1;
    end
    @(posedge clk);
    cm_valid  <= 1'b1;
    cm_filtv  <= filtv;
    cm_filter <= f;
    cm_metv   <= $urandom_range(0, 1);
    cm_meter  <= 8'($urandom);
    cm_len    <= 11'($urandom);
    cm_drop   <= drop;
    @(posedge clk);
    cm_valid <= 1'b0;
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  bit [31:0] value;
  int used[8] = '{0, 1, 7, 64, 128, 200, 254, 255};

  initial begin
    for (int f = 0; f < 256; f++) begin
      sdu_m[f] = 0;
      metv_m[f] = 0;
      meter_m[f] = 0;
      gate_m[f] = 0;
      gatev_m[f] = 0;
      block_m[f] = 0;
      blocked_m[f] = 0;
      for (int c = 0; c < 5; c++) count_m[f][c] = 0;
    end
    in_pipe = '0;
    cm_pipe = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait (init_done);
    repeat (4) @(posedge clk);

    // without per-stream filtering: records pass, answers say no drop, and
    // every register answers with an error
    if (!HAS_PSFP) begin
      rb_read(LQ_FLT_ADDR[11:0], value, 1'b1);
      rb_read(LQ_FLT_CNT_DATA[11:0], value, 1'b1);
      rb_read(LQ_SG_CTRL[11:0], value, 1'b1);
      rb_read(LQ_SGP_DATA0[11:0], value, 1'b1);
      for (int n = 0; n < 100; n++) begin
        send_header($urandom_range(0, 1), 8'($urandom), 5'($urandom_range(0, 2)));
        commit(1'b1, 8'($urandom), 5'd0);
      end
      repeat (20) @(posedge clk);
      check(exp_q.size() == 0 && headers == 100, "headers missing");
      check(irq_evt == 16'd0, "no interrupt");
      $display("tb_lq_psfp: %0d checks, %0d headers, %0d errors", checks, headers, errors);
      if (errors != 0) begin
        $display("TEST FAILED");
        $fatal(1, "%0d errors", errors);
      end
      $display("TEST PASSED");
      $finish;
    end

    // meters and gates answer, unused offsets of their windows do not
    rb_read(LQ_MTR_CIR[11:0], value);
    check(value == 32'd0, "meter register after reset");
    rb_read(12'h228, value, 1'b1);
    rb_read(LQ_SG_CTRL[11:0], value);
    check(value == 32'h2, "stream gate control after reset");
    rb_read(LQ_SG_STATUS[11:0], value);
    check(value == 32'h0, "stream gate status after reset");
    rb_read(12'h32C, value, 1'b1);
    rb_read(12'h394, value, 1'b1);
    rb_read(12'h000, value, 1'b1);

    // filters
    foreach (used[i]) begin
      set_filter(used[i], 11'($urandom), 1'($urandom), 8'($urandom), 7'($urandom), 1'($urandom),
                 1'b0, 1'b0);
    end
    foreach (used[i]) check_filter(used[i]);

    // headers and commits together
    fork
      for (int n = 0; n < 300; n++) begin
        automatic int pick = $urandom_range(0, 7);
        send_header($urandom_range(0, 3) != 0, 8'(used[pick]), ($urandom_range(0, 5
                    ) == 0) ? 5'(LQ_DROP_VLAN) : 5'd0);
      end
      for (int n = 0; n < 300; n++) begin
        automatic int pick = $urandom_range(0, 7);
        automatic int kind = $urandom_range(0, 5);
        commit($urandom_range(0, 5) != 0, 8'(used[pick]),
               (kind == 0) ? 5'(LQ_DROP_SDU) : (kind == 1) ? 5'(LQ_DROP_SGATE) :
               (kind == 2) ? 5'(LQ_DROP_FCS) : 5'd0);
        repeat ($urandom_range(2, 6)) @(posedge clk);
      end
    join
    repeat (100) @(posedge clk);
    foreach (used[i]) for (int c = 0; c < 5; c++) check_count(used[i], c);
    foreach (used[i]) check_filter(used[i]);

    // block on oversize, then clear the flag and frames of the filter pass again
    set_filter(used[0], 11'd100, 1'b0, 8'd0, 7'd0, 1'b0, 1'b1, 1'b0);
    send_header(1'b1, 8'(used[0]), 5'd0);
    commit(1'b1, 8'(used[0]), 5'(LQ_DROP_SDU));
    repeat (4) @(posedge clk);
    send_header(1'b1, 8'(used[0]), 5'd0);
    check_filter(used[0]);
    set_filter(used[0], 11'd100, 1'b0, 8'd0, 7'd0, 1'b0, 1'b1, 1'b0);
    send_header(1'b1, 8'(used[0]), 5'd0);
    repeat (20) @(posedge clk);
    check(irq_evt == 16'd0, "no stray interrupt");

    // core reset in mid-traffic, a register access in the first cycle after it
    fork
      begin : g_traffic
        for (int n = 0; n < 20; n++) begin
          send_header(1'b1, 8'(used[n%8]), 5'd0);
          commit(1'b1, 8'(used[n%8]), 5'd0);
        end
      end
    join_none
    repeat (25) @(posedge clk);
    rst_n <= 1'b0;
    disable g_traffic;
    in_valid <= 1'b0;
    cm_valid <= 1'b0;
    repeat (3) @(posedge clk);
    exp_q.delete();
    in_pipe = '0;
    cm_pipe = '0;
    rst_n   <= 1'b1;
    rb_req  <= 1'b1;
    rb_wr   <= 1'b0;
    rb_addr <= LQ_FLT_STATUS[11:0];
    @(posedge clk);
    rb_req <= 1'b0;
    @(posedge clk);
    check(rb_ack && !rb_err && rb_rdata == 32'd0, $sformatf(
          "access after reset: %0b %08h", rb_ack, rb_rdata));
    wait (init_done);
    for (int f = 0; f < 256; f++) begin
      sdu_m[f] = 0;
      metv_m[f] = 0;
      meter_m[f] = 0;
      gate_m[f] = 0;
      gatev_m[f] = 0;
      block_m[f] = 0;
      blocked_m[f] = 0;
      for (int c = 0; c < 5; c++) count_m[f][c] = 0;
    end
    foreach (used[i]) check_filter(used[i]);
    foreach (used[i]) check_count(used[i], 0);
    send_header(1'b1, 8'(used[3]), 5'd0);
    commit(1'b1, 8'(used[3]), 5'd0);
    repeat (20) @(posedge clk);
    check_count(used[3], 0);
    check_count(used[3], 1);
    check(exp_q.size() == 0, "headers missing");

    $display("tb_lq_psfp: %0d checks, %0d headers, %0d errors", checks, headers, errors);
    if (errors != 0) begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #1ms;
    $display("TEST FAILED");
    $fatal(1, "timeout");
  end

endmodule
