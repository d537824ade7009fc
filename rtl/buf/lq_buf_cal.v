// ============================================================================
// lq_buf_cal.v : calendar slot sequencer with two-slot look-ahead
// ============================================================================

module lq_buf_cal (
    clk,
    rst_n,
    run,
    cal_a_port,
    cal_a_write,
    cal_b_port,
    cal_b_write,
    cal_c_port,
    cal_c_write,
    cal_c_run
);

  `include "lq_defs.vh"
  `include "lq_calendar.vh"

  // Each entry is {write, port}, slot 0 in the lowest bits
  parameter integer SLOTS = LQ_CAL_SLOTS;
  parameter integer SLOT_W = LQ_CAL_SLOT_W;
  parameter [SLOTS*LQ_CAL_W-1:0] TABLE = LQ_CAL_TABLE;

  input wire clk;
  input wire rst_n;
  input wire run;

  // slot two cycles ahead (check stage)
  output reg [LQ_PORT_W-1:0] cal_a_port;
  output reg cal_a_write;

  // slot of the next cycle (grant stage)
  output reg [LQ_PORT_W-1:0] cal_b_port;
  output reg cal_b_write;

  // slot of this cycle (access stage)
  output reg [LQ_PORT_W-1:0] cal_c_port;
  output reg cal_c_write;
  output reg cal_c_run;

  localparam [SLOT_W-1:0] LAST_SLOT = SLOTS[SLOT_W-1:0] - 1'b1;

  reg [SLOT_W-1:0] ahead_slot_q;
  reg              run_a_q;
  reg              run_b_q;

  // The table is padded to a power of two so that no counter value reads
  // past it
  localparam integer PAD_SLOTS = 1 << SLOT_W;
  localparam [PAD_SLOTS*LQ_CAL_W-1:0] CAL_PADDED = {
    {((PAD_SLOTS - SLOTS) * LQ_CAL_W) {1'b0}}, TABLE
  };
  wire [LQ_CAL_W-1:0] ahead_entry = CAL_PADDED[ahead_slot_q*LQ_CAL_W+:LQ_CAL_W];

  // Slot counter, running two slots ahead of the bus
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_slot_q <= {SLOT_W{1'b0}};
    end else if (run) begin
      if (ahead_slot_q == LAST_SLOT) begin
        ahead_slot_q <= {SLOT_W{1'b0}};
      end else begin
        ahead_slot_q <= ahead_slot_q + 1'b1;
      end
    end
  end

  // Decode pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_a_port  <= {LQ_PORT_W{1'b0}};
      cal_a_write <= 1'b0;
      cal_b_port  <= {LQ_PORT_W{1'b0}};
      cal_b_write <= 1'b0;
      cal_c_port  <= {LQ_PORT_W{1'b0}};
      cal_c_write <= 1'b0;
      run_a_q     <= 1'b0;
      run_b_q     <= 1'b0;
      cal_c_run   <= 1'b0;
    end else begin
      cal_a_port  <= ahead_entry[LQ_PORT_W-1:0];
      cal_a_write <= ahead_entry[LQ_CAL_WRITE_BIT];
      run_a_q     <= run;
      cal_b_port  <= cal_a_port;
      cal_b_write <= cal_a_write;
      run_b_q     <= run_a_q;
      cal_c_port  <= cal_b_port;
      cal_c_write <= cal_b_write;
      cal_c_run   <= run_b_q;
    end
  end

endmodule
