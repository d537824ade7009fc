// ============================================================================
// lq_calendar.vh : the 42-slot buffer bus calendar
// ============================================================================
// verilator lint_off UNUSEDPARAM
// Entry = {write, port}. A 10G port has a write and a read slot every 7
// slots. A 1G or host port has one write and one read slot, 21 slots apart.

localparam integer LQ_CAL_WRITE_BIT = 4;

localparam [LQ_CAL_SLOTS*LQ_CAL_W-1:0] LQ_CAL_TABLE = {
  {1'b0, 4'd10},  // slot 41  read  port 10
  {1'b0, 4'd7 },  // slot 40  read  port 7
  {1'b0, 4'd9 },  // slot 39  read  port 9
  {1'b0, 4'd8 },  // slot 38  read  port 8
  {1'b0, 4'd6 },  // slot 37  read  port 6
  {1'b1, 4'd9 },  // slot 36  write port 9
  {1'b1, 4'd8 },  // slot 35  write port 8
  {1'b0, 4'd5 },  // slot 34  read  port 5
  {1'b0, 4'd4 },  // slot 33  read  port 4
  {1'b0, 4'd9 },  // slot 32  read  port 9
  {1'b0, 4'd8 },  // slot 31  read  port 8
  {1'b0, 4'd3 },  // slot 30  read  port 3
  {1'b1, 4'd9 },  // slot 29  write port 9
  {1'b1, 4'd8 },  // slot 28  write port 8
  {1'b0, 4'd2 },  // slot 27  read  port 2
  {1'b0, 4'd1 },  // slot 26  read  port 1
  {1'b0, 4'd9 },  // slot 25  read  port 9
  {1'b0, 4'd8 },  // slot 24  read  port 8
  {1'b0, 4'd0 },  // slot 23  read  port 0
  {1'b1, 4'd9 },  // slot 22  write port 9
  {1'b1, 4'd8 },  // slot 21  write port 8
  {1'b1, 4'd10},  // slot 20  write port 10
  {1'b1, 4'd7 },  // slot 19  write port 7
  {1'b0, 4'd9 },  // slot 18  read  port 9
  {1'b0, 4'd8 },  // slot 17  read  port 8
  {1'b1, 4'd6 },  // slot 16  write port 6
  {1'b1, 4'd9 },  // slot 15  write port 9
  {1'b1, 4'd8 },  // slot 14  write port 8
  {1'b1, 4'd5 },  // slot 13  write port 5
  {1'b1, 4'd4 },  // slot 12  write port 4
  {1'b0, 4'd9 },  // slot 11  read  port 9
  {1'b0, 4'd8 },  // slot 10  read  port 8
  {1'b1, 4'd3 },  // slot  9  write port 3
  {1'b1, 4'd9 },  // slot  8  write port 9
  {1'b1, 4'd8 },  // slot  7  write port 8
  {1'b1, 4'd2 },  // slot  6  write port 2
  {1'b1, 4'd1 },  // slot  5  write port 1
  {1'b0, 4'd9 },  // slot  4  read  port 9
  {1'b0, 4'd8 },  // slot  3  read  port 8
  {1'b1, 4'd0 },  // slot  2  write port 0
  {1'b1, 4'd9 },  // slot  1  write port 9
  {1'b1, 4'd8 }  // slot  0  write port 8
};

// verilator lint_on UNUSEDPARAM
