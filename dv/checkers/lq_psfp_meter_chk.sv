// ============================================================================
// lq_psfp_meter_chk.sv : bound assertions for the flow meters
// ============================================================================

module lq_psfp_meter_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         req_valid,
    input logic         req_metered,
    input logic [  7:0] req_meter,
    input logic         rsp_valid,
    input logic         rsp_drop,
    input logic         rsp_de,
    input logic [  1:0] rsp_colour,
    input logic         hold,
    input logic         apply,
    input logic         init_done,
    input logic         state_wen,
    input logic [  7:0] state_waddr,
    input logic [191:0] state_wdata,
    input logic         valid_m1,
    input logic         valid_m2,
    input logic         metered_m2,
    input logic [ 31:0] time_m2,
    input logic         exp_c_m2,
    input logic         exp_e_m2,
    input logic [ 47:0] tatc_m2,
    input logic         full_pos_m2,
    input logic         full_sat_m2,
    input logic [ 29:0] full_ns_m2,
    input logic         valid_m3,
    input logic         metered_m3,
    input logic [  7:0] meter_m3,
    input logic         enabled_m3,
    input logic         coupled_m3,
    input logic         green_m3,
    input logic         yellow_m3,
    input logic         red_m3,
    input logic         write_c_m3,
    input logic         write_e_m3,
    input logic         exp_c_m3,
    input logic         exp_c_flag_m3,
    input logic         marked_m3,
    input logic         marked_flag_m3,
    input logic [ 47:0] tatc_m3,
    input logic [ 47:0] tate_m3,
    input logic [ 31:0] green_count_m3,
    input logic [ 31:0] yellow_count_m3,
    input logic [ 31:0] red_count_m3,
    input logic [ 47:0] tatc_new_m3,
    input logic [ 47:0] tate_new_m3,
    input logic [191:0] row_m3
);

  `include "lq_defs.vh"
  `include "lq_meter.vh"

  // requests
  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_valid && req_metered |=>
                   !(req_valid && req_metered && req_meter == $past(req_meter)));
  // Commit masks its pick with the hold of the same cycle. The meter drains
  // a request made in the first hold cycle, so only later hold cycles must
  // be quiet, and a request may follow the last hold cycle at once.
  a_hold_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) hold && $past(hold) |-> !req_valid);

  // a command is carried out with no frame in the meter
  a_apply_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
                   apply |-> hold && !req_valid && !valid_m1 && !valid_m2 && !valid_m3 && !rsp_valid);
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
                   enabled_m3 |-> $onehot({green_m3, yellow_m3, red_m3}));
  a_no_colour :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !enabled_m3 |-> !green_m3 && !yellow_m3 && !red_m3);

  // Shadow of the state RAM, written from the RAM's own write port. Every
  // earlier frame of a meter has written its row by the time a frame
  // reaches M3, so the row the bypasses gave it must equal the shadow.
  logic [191:0] shadow[256];
  logic         shadow_known[256];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int m = 0; m < 256; m++) shadow_known[m] <= 1'b0;
    end else if (state_wen) begin
      shadow[state_waddr]       <= state_wdata;
      shadow_known[state_waddr] <= 1'b1;
    end
  end

  wire [191:0] row_seen_m3 = {red_count_m3, yellow_count_m3, green_count_m3, tate_m3, tatc_m3};
  a_row_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
                   valid_m3 && metered_m3 && shadow_known[meter_m3] |->
                   row_seen_m3 == shadow[meter_m3])
  else $error("meter %0d: row %h, stored %h", meter_m3, row_seen_m3, shadow[meter_m3]);

  // The flags may only lag a sweep that expires the meter meanwhile
  a_marked_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
                   valid_m3 && metered_m3 |-> marked_m3 == marked_flag_m3);
  a_expired_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
                   valid_m3 && metered_m3 && !exp_c_flag_m3 |-> !exp_c_m3);

  // The committed bucket's full time built in M1, with the write of the
  // frame two ahead folded in, equals the one from the row seen in M2.
  wire [47:0] now_m2 = {time_m2, 16'd0};
  wire [47:0] full_fresh = now_m2 - tatc_m2;
  wire pos_fresh = !full_fresh[47] && (full_fresh != 48'd0);
  wire exp_pos = exp_c_m2 || pos_fresh;
  wire exp_sat = exp_c_m2 || (pos_fresh && full_fresh[46]);
  a_full_time :
  assert property (@(posedge clk) disable iff (!rst_n)
                   valid_m2 && metered_m2 |->
                   full_pos_m2 == exp_pos && full_sat_m2 == exp_sat &&
                   (!exp_pos || exp_sat || full_ns_m2 == full_fresh[45:16]));

  // TATs never move backward except by a write or expiry, and the excess
  // TAT also by coupling credit
  wire [47:0] step_c = tatc_new_m3 - tatc_m3;
  wire [47:0] step_e = tate_new_m3 - tate_m3;
  a_tatc_forward :
  assert property (@(posedge clk) disable iff (!rst_n) write_c_m3 && !exp_c_m3 |-> !step_c[47]);
  logic exp_e_m3;
  always @(posedge clk) exp_e_m3 <= exp_e_m2;
  a_tate_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_e_m3 && !exp_e_m3 && !coupled_m3 |-> !step_e[47]);
  a_red_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) red_m3 |-> !write_c_m3 && !write_e_m3);

  // every metered frame adds one to the counter of its colour only
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   enabled_m3 |->
                   row_m3[191:96] == {red_count_m3 + 32'(red_m3), yellow_count_m3 + 32'(yellow_m3),
                                      green_count_m3 + 32'(green_m3)});

endmodule

bind lq_psfp_meter lq_psfp_meter_chk u_lq_psfp_meter_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .req_valid      (req_valid),
    .req_metered    (req_metered),
    .req_meter      (req_meter),
    .rsp_valid      (rsp_valid),
    .rsp_drop       (rsp_drop),
    .rsp_de         (rsp_de),
    .rsp_colour     (rsp_colour),
    .hold           (hold),
    .apply          (cmd_state_q == LQ_MCMD_APPLY),
    .init_done      (init_done),
    .state_wen      (state_wen),
    .state_waddr    (state_waddr),
    .state_wdata    (state_wdata),
    .valid_m1       (valid_m1),
    .valid_m2       (valid_m2),
    .metered_m2     (metered_m2),
    .time_m2        (time_m2),
    .exp_c_m2       (exp_c_m2),
    .exp_e_m2       (exp_e_m2),
    .tatc_m2        (tatc_m2),
    .full_pos_m2    (full_pos_m2),
    .full_sat_m2    (full_sat_m2),
    .full_ns_m2     (full_ns_m2),
    .valid_m3       (valid_m3),
    .metered_m3     (metered_m3),
    .meter_m3       (meter_m3),
    .enabled_m3     (enabled_m3),
    .coupled_m3     (coupled_m3),
    .green_m3       (green_m3),
    .yellow_m3      (yellow_m3),
    .red_m3         (red_m3),
    .write_c_m3     (write_c_m3),
    .write_e_m3     (write_e_m3),
    .exp_c_m3       (exp_c_m3),
    .exp_c_flag_m3  (expc_q[meter_m3]),
    .marked_m3      (marked_m3),
    .marked_flag_m3 (marked_q[meter_m3]),
    .tatc_m3        (tatc_m3),
    .tate_m3        (tate_m3),
    .green_count_m3 (green_count_m3),
    .yellow_count_m3(yellow_count_m3),
    .red_count_m3   (red_count_m3),
    .tatc_new_m3    (tatc_new_m3),
    .tate_new_m3    (tate_new_m3),
    .row_m3         (row_m3)
);
