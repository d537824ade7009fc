// ============================================================================
// lq_psfp_meter_chk.sv : bound assertions for the flow meters
// ============================================================================

module lq_psfp_meter_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        req_valid,
    input logic        req_metered,
    input logic [ 7:0] req_meter,
    input logic        rsp_valid,
    input logic        rsp_drop,
    input logic        rsp_de,
    input logic [ 1:0] rsp_colour,
    input logic        hold,
    input logic        init_done,
    input logic        valid_m1,
    input logic        metered_m1,
    input logic        exp_c_m1,
    input logic [47:0] tatc_m1,
    input logic [31:0] time_m1,
    input logic        full_pos_m1,
    input logic        full_sat_m1,
    input logic [29:0] full_ns_m1,
    input logic        enabled_m2,
    input logic        coupled_m2,
    input logic        green_m2,
    input logic        yellow_m2,
    input logic        red_m2,
    input logic        write_c_m2,
    input logic        write_e_m2,
    input logic        exp_c_m2,
    input logic        exp_e_m2,
    input logic [47:0] tatc_old_m2,
    input logic [47:0] tate_old_m2,
    input logic [47:0] tatc_new_m2,
    input logic [47:0] tate_new_m2,
    input logic [31:0] green_old_m2,
    input logic [31:0] yellow_old_m2,
    input logic [31:0] red_old_m2,
    input logic [31:0] next_green_m2,
    input logic [31:0] next_yellow_m2,
    input logic [31:0] next_red_m2
);

  `include "lq_defs.vh"
  `include "lq_meter.vh"

  // requests
  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_valid && req_metered |=>
                   !(req_valid && req_metered && req_meter == $past(req_meter)));
  a_hold_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) hold |=> !req_valid);
  a_ready :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> init_done);

  // answers
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ##LQ_PSFP_CM_LAT rsp_valid == $past(req_valid, LQ_PSFP_CM_LAT));
  a_drop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (rsp_drop || rsp_de) |-> rsp_valid);
  a_de_yellow :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_de |-> !rsp_drop && rsp_colour == LQ_COLOUR_YELLOW);
  a_red_drops :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid && rsp_colour == LQ_COLOUR_RED |-> rsp_drop);
  a_one_colour :
  assert property (@(posedge clk) disable iff (!rst_n)
                   enabled_m2 |-> $onehot({green_m2, yellow_m2, red_m2}));
  a_no_colour :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !enabled_m2 |-> !green_m2 && !yellow_m2 && !red_m2);

  // The committed bucket's full time built two stages ahead, with the write
  // of the frame in between folded in, equals the one read now.
  wire [47:0] now_m1 = {time_m1, 16'd0};
  wire [47:0] full_fresh = now_m1 - tatc_m1;
  wire pos_fresh = !full_fresh[47] && (full_fresh != 48'd0);
  wire exp_pos = exp_c_m1 || pos_fresh;
  wire exp_sat = exp_c_m1 || (pos_fresh && full_fresh[46]);
  a_full_time :
  assert property (@(posedge clk) disable iff (!rst_n)
                   valid_m1 && metered_m1 |->
                   full_pos_m1 == exp_pos && full_sat_m1 == exp_sat &&
                   (!exp_pos || exp_sat || full_ns_m1 == full_fresh[45:16]));

  // TATs never move backward except by a write or expiry, and the excess
  // TAT also by coupling credit
  wire [47:0] step_c = tatc_new_m2 - tatc_old_m2;
  wire [47:0] step_e = tate_new_m2 - tate_old_m2;
  a_tatc_forward :
  assert property (@(posedge clk) disable iff (!rst_n) write_c_m2 && !exp_c_m2 |-> !step_c[47]);
  a_tate_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_e_m2 && !exp_e_m2 && !coupled_m2 |-> !step_e[47]);
  a_red_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) red_m2 |-> !write_c_m2 && !write_e_m2);

  // every metered frame adds one to the counter of its colour, read fresh
  a_count_green :
  assert property (@(posedge clk) disable iff (!rst_n)
                   green_m2 |-> next_green_m2 == green_old_m2 + 32'd1);
  a_count_yellow :
  assert property (@(posedge clk) disable iff (!rst_n)
                   yellow_m2 |-> next_yellow_m2 == yellow_old_m2 + 32'd1);
  a_count_red :
  assert property (@(posedge clk) disable iff (!rst_n)
                   red_m2 |-> next_red_m2 == red_old_m2 + 32'd1);

endmodule

bind lq_psfp_meter lq_psfp_meter_chk u_lq_psfp_meter_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .req_valid     (req_valid),
    .req_metered   (req_metered),
    .req_meter     (req_meter),
    .rsp_valid     (rsp_valid),
    .rsp_drop      (rsp_drop),
    .rsp_de        (rsp_de),
    .rsp_colour    (rsp_colour),
    .hold          (hold),
    .init_done     (init_done),
    .valid_m1      (valid_m1),
    .metered_m1    (metered_m1),
    .exp_c_m1      (expc_q[meter_m1]),
    .tatc_m1       (tatc_q[meter_m1]),
    .time_m1       (time_m1),
    .full_pos_m1   (full_pos_m1),
    .full_sat_m1   (full_sat_m1),
    .full_ns_m1    (full_ns_m1),
    .enabled_m2    (enabled_m2),
    .coupled_m2    (coupled_m2),
    .green_m2      (green_m2),
    .yellow_m2     (yellow_m2),
    .red_m2        (red_m2),
    .write_c_m2    (write_c_m2),
    .write_e_m2    (write_e_m2),
    .exp_c_m2      (expc_q[meter_m2]),
    .exp_e_m2      (expe_q[meter_m2]),
    .tatc_old_m2   (tatc_q[meter_m2]),
    .tate_old_m2   (tate_q[meter_m2]),
    .tatc_new_m2   (tatc_new_m2),
    .tate_new_m2   (tate_new_m2),
    .green_old_m2  (cnt_green_q[meter_m2]),
    .yellow_old_m2 (cnt_yellow_q[meter_m2]),
    .red_old_m2    (cnt_red_q[meter_m2]),
    .next_green_m2 (next_green_m2),
    .next_yellow_m2(next_yellow_m2),
    .next_red_m2   (next_red_m2)
);
