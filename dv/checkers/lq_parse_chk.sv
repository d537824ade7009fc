// ============================================================================
// lq_parse_chk.sv : bound assertions for the parser
// ============================================================================

module lq_parse_chk #(
    parameter int HAS_PSFP = 1
) (
    input logic         clk,
    input logic         rst_n,
    input logic [ 10:0] rx_fire,
    input logic [ 10:0] rx_sof,
    input logic [ 10:0] rx_eof,
    input logic [ 43:0] rx_nbytes,
    input logic         hdr_valid,
    input logic [335:0] hdr_rec,
    input logic         ts_valid,
    input logic [  3:0] ts_port,
    input logic         rb_req,
    input logic         rb_ack,
    input logic         init_done,
    input logic [ 10:0] overflow,
    input logic [  1:0] phase
);

  `include "lq_defs.vh"

  wire  [ 3:0] rec_port = hdr_rec[LQ_PREC_PORT_LSB+:LQ_PREC_PORT_W];

  // receive stream rules, per port
  logic [10:0] in_frame;
  int          frames                                               [11];
  int          records                                              [11];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame <= '0;
      for (int p = 0; p < 11; p++) begin
        frames[p]  <= 0;
        records[p] <= 0;
      end
    end else begin
      for (int p = 0; p < 11; p++) begin
        if (rx_fire[p]) begin
          in_frame[p] <= !rx_eof[p];
          if (rx_sof[p]) frames[p] <= frames[p] + 1;
        end
      end
      if (hdr_valid && rec_port < 4'd11) records[rec_port] <= records[rec_port] + 1;
    end
  end

  for (genvar p = 0; p < 11; p++) begin : g_port
    a_sof_first :
    assert property (@(posedge clk) disable iff (!rst_n) rx_fire[p] && !in_frame[p] |-> rx_sof[p]);
    a_no_sof_inside :
    assert property (@(posedge clk) disable iff (!rst_n) rx_fire[p] && in_frame[p] |-> !rx_sof[p]);
    a_nbytes :
    assert property (@(posedge clk) disable iff (!rst_n)
                                rx_fire[p] |-> (rx_eof[p] ? (rx_nbytes[p*4+:4] >= 4'd1 && rx_nbytes[p*4+:4] <= 4'd8)
                                                          : rx_nbytes[p*4+:4] == 4'd8));
    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) !overflow[p]);
    // one record per frame: never more records than frames
    a_records :
    assert property (@(posedge clk) disable iff (!rst_n) records[p] <= frames[p]);
  end

  a_fire_ready :
  assert property (@(posedge clk) disable iff (!rst_n) |rx_fire |-> init_done);

  // header records
  a_hdr_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_valid |=> !hdr_valid [* 3]);
  a_hdr_port :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_valid |-> rec_port < 4'd11);
  a_hdr_phase :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_valid |-> phase == 2'd2);
  a_hdr_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
                                 hdr_valid |-> hdr_rec[LQ_PREC_W-1:LQ_PREC_UNTAG_LSB] == '0);
  a_ptp_not_short :
  assert property (@(posedge clk) disable iff (!rst_n)
                                     hdr_valid && hdr_rec[LQ_PREC_PTP_BIT] |-> !hdr_rec[LQ_PREC_SHORT_BIT]);
  a_direct_host :
  assert property (@(posedge clk) disable iff (!rst_n)
                                   hdr_valid && hdr_rec[LQ_PREC_DIRECT_BIT] |-> rec_port == 4'd10);
  a_no_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
                                 hdr_valid && HAS_PSFP == 0 |-> !hdr_rec[LQ_PREC_STRV_BIT]);
  a_ts_with_hdr :
  assert property (@(posedge clk) disable iff (!rst_n)
                                   ts_valid |-> hdr_valid && hdr_rec[LQ_PREC_PTP_BIT] && ts_port == rec_port &&
                                                ts_port < 4'd10);

  // register bus
  a_rb_ack :
  assert property (@(posedge clk) disable iff (!rst_n) rb_req |=> rb_ack);
  a_rb_no_stray_ack :
  assert property (@(posedge clk) disable iff (!rst_n) rb_ack |-> $past(rb_req));
  a_init_stays :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done);

endmodule

bind lq_parse lq_parse_chk #(
    .HAS_PSFP(LQ_HAS_PSFP)
) u_lq_parse_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .rx_fire  (rx_fire),
    .rx_sof   (rx_sof),
    .rx_eof   (rx_eof),
    .rx_nbytes(rx_nbytes),
    .hdr_valid(hdr_valid),
    .hdr_rec  (hdr_rec),
    .ts_valid (ts_valid),
    .ts_port  (ts_port),
    .rb_req   (rb_req),
    .rb_ack   (rb_ack),
    .init_done(init_done),
    .overflow (overflow),
    .phase    (phase_q)
);

// Stream table: header lookups read in phases 2 and 3, operations write in
// phase 0 only.
module lq_parse_str_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] phase,
    input logic       ram_en,
    input logic       ram_we,
    input logic       init_done,
    input logic       op_start,
    input logic       op_busy
);
  a_write_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
                                   ram_en && ram_we && init_done |-> phase == 2'd0);
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) op_start |-> !op_busy);
  a_busy_bound :
  assert property (@(posedge clk) disable iff (!rst_n) op_start |-> ##[1:12] !op_busy);
endmodule

bind lq_parse_str lq_parse_str_chk u_lq_parse_str_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .phase    (phase),
    .ram_en   (ram_en),
    .ram_we   (ram_we),
    .init_done(init_done),
    .op_start (op_start),
    .op_busy  (op_busy)
);
