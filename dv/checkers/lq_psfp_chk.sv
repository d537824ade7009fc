// ============================================================================
// lq_psfp_chk.sv : bound assertions for the stream filter stage
// ============================================================================

module lq_psfp_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         in_valid,
    input logic [335:0] in_rec,
    input logic         out_valid,
    input logic [335:0] out_rec,
    input logic         cm_valid,
    input logic         cm_rsp_valid,
    input logic         cm_rsp_drop,
    input logic         rb_req,
    input logic         rb_ack,
    input logic         init_done
);

  `include "lq_defs.vh"

  wire [4:0] in_drop = in_rec[LQ_PREC_DROP_LSB+:LQ_PREC_DROP_W];
  wire [4:0] out_drop = out_rec[LQ_PREC_DROP_LSB+:LQ_PREC_DROP_W];

  // fixed latencies
  a_hdr_latency :
  assert property (@(posedge clk) disable iff (!rst_n) ##3 out_valid == $past(in_valid, 3));
  a_cm_latency :
  assert property (@(posedge clk) disable iff (!rst_n) ##LQ_PSFP_CM_LAT cm_rsp_valid == $past(
      cm_valid, LQ_PSFP_CM_LAT
  ));

  // record rules
  a_drop_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                                 in_valid && in_drop != LQ_DROP_NONE |-> ##3 out_drop == $past(
      in_drop, 3
  ));
  // upstream fields pass, except the class an IPV replaces and the
  // destinations a filter or gate drop clears
  wire [LQ_PREC_LEARN_BIT:0] class_mask = ~({LQ_PREC_CLASS_W{1'b1}} << LQ_PREC_CLASS_LSB);
  a_upstream_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                                     in_valid |-> ##3 (out_rec[LQ_PREC_LEARN_BIT:0] & class_mask) ==
                                                      ($past(
      in_rec[LQ_PREC_LEARN_BIT:0], 3
  ) & class_mask) || out_drop == LQ_DROP_SDU || out_drop == LQ_DROP_SGATE);
  a_unidentified :
  assert property (@(posedge clk) disable iff (!rst_n)
                                    out_valid && !out_rec[LQ_PREC_STRV_BIT] |->
                                    !out_rec[LQ_PREC_FILTV_BIT] && !out_rec[LQ_PREC_METV_BIT]);
  a_cm_drop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) cm_rsp_drop |-> cm_rsp_valid);
  a_in_ready :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> init_done);

  // register bus
  a_rb_ack :
  assert property (@(posedge clk) disable iff (!rst_n) rb_req |=> rb_ack);
  a_rb_no_stray_ack :
  assert property (@(posedge clk) disable iff (!rst_n) rb_ack |-> $past(rb_req));

endmodule

bind lq_psfp lq_psfp_chk u_lq_psfp_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in_valid),
    .in_rec      (in_rec),
    .out_valid   (out_valid),
    .out_rec     (out_rec),
    .cm_valid    (cm_valid),
    .cm_rsp_valid(cm_rsp_valid),
    .cm_rsp_drop (cm_rsp_drop),
    .rb_req      (rb_req),
    .rb_ack      (rb_ack),
    .init_done   (init_done)
);

// The counter request queue never refuses a request.
module lq_psfp_count_chk (
    input logic clk,
    input logic rst_n,
    input logic req_lost
);
  a_no_lost_count :
  assert property (@(posedge clk) disable iff (!rst_n) !req_lost);
endmodule

bind lq_psfp_count lq_psfp_count_chk u_lq_psfp_count_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .req_lost(req_lost)
);
