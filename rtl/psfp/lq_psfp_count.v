// ============================================================================
// lq_psfp_count.v : stream filter counters in a single-port RAM
// ============================================================================

module lq_psfp_count (
    input  wire        clk,
    input  wire        rst_n,
    // one count request: match plus the counter named by kind (0 = none)
    input  wire        req_valid,
    input  wire [ 7:0] req_filter,
    input  wire [ 2:0] req_kind,
    output wire        req_lost,
    // register read of one counter
    input  wire        rd_start,
    input  wire [ 7:0] rd_filter,
    input  wire [ 2:0] rd_counter,
    output reg         rd_busy,
    output reg  [31:0] rd_value,
    output reg         init_done
);

  `include "lq_defs.vh"

  localparam integer NCOUNT = 5;
  localparam integer CNT_W = 32;
  localparam integer ROW_W = NCOUNT * CNT_W;
  localparam integer DEPTH = 32;
  localparam integer PTR_W = 5;
  localparam integer ENTRY_W = LQ_FILTER_W + 3;

  // ==========================================================================
  // Request queue
  // ==========================================================================
  reg  [ENTRY_W-1:0] fifo_q                                   [0:DEPTH-1];
  reg  [  PTR_W-1:0] wr_q;
  reg  [  PTR_W-1:0] rd_q;
  reg  [    PTR_W:0] fill_q;
  wire               empty = (fill_q == {(PTR_W + 1) {1'b0}});
  wire               full = (fill_q == DEPTH[PTR_W:0]);
  wire               push = req_valid && !full;
  wire               pop;
  wire [ENTRY_W-1:0] head = fifo_q[rd_q];

  assign req_lost = req_valid && full;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_q   <= {PTR_W{1'b0}};
      rd_q   <= {PTR_W{1'b0}};
      fill_q <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (push) begin
        wr_q <= wr_q + 1'b1;
      end
      if (pop) begin
        rd_q <= rd_q + 1'b1;
      end
      if (push && !pop) begin
        fill_q <= fill_q + 1'b1;
      end else if (pop && !push) begin
        fill_q <= fill_q - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      fifo_q[wr_q] <= {req_kind, req_filter};
    end
  end

  // ==========================================================================
  // Read-modify-write, one count every two cycles
  // ==========================================================================
  // A row is read in one cycle and written back in the next, so a following
  // read of the same filter already sees the new value.
  reg                    write_q;
  reg  [LQ_FILTER_W-1:0] filter_q;
  reg  [            2:0] kind_q;
  reg                    rd_issued_q;
  reg                    rd_result_q;
  reg  [LQ_FILTER_W-1:0] sweep_q;
  reg  [            2:0] rd_counter_q;
  reg  [LQ_FILTER_W-1:0] rd_filter_q;

  wire                   idle_read = init_done && !write_q && rd_busy && !rd_issued_q;
  wire                   idle_update = init_done && !write_q && !idle_read && !empty;
  assign pop = idle_update;

  reg                       ram_en;
  reg                       ram_we;
  reg     [LQ_FILTER_W-1:0] ram_addr;
  reg     [      ROW_W-1:0] ram_wdata;
  wire    [      ROW_W-1:0] ram_rdata;

  reg     [      ROW_W-1:0] new_row;
  integer                   counter;
  always @(*) begin
    new_row = ram_rdata;
    for (counter = 0; counter < NCOUNT; counter = counter + 1) begin
      if (counter == 0 || counter == {29'd0, kind_q}) begin
        new_row[counter*CNT_W+:CNT_W] = ram_rdata[counter*CNT_W+:CNT_W] + 32'd1;
      end
    end
  end

  always @(*) begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = head[LQ_FILTER_W-1:0];
    ram_wdata = new_row;
    if (!init_done) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = sweep_q;
      ram_wdata = {ROW_W{1'b0}};
    end else if (write_q) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = filter_q;
    end else if (idle_read) begin
      ram_en   = 1'b1;
      ram_addr = rd_filter_q;
    end else if (idle_update) begin
      ram_en = 1'b1;
    end
  end

  lq_ram_1p #(
      .DEPTH(LQ_NFILTER),
      .WIDTH(ROW_W)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // selected counter, zero for the unused codes 5 to 7
  reg     [CNT_W-1:0] rd_field;
  integer             field_index;
  always @(*) begin
    rd_field = {CNT_W{1'b0}};
    for (field_index = 0; field_index < NCOUNT; field_index = field_index + 1) begin
      if (rd_counter_q == field_index[2:0]) begin
        rd_field = ram_rdata[field_index*CNT_W+:CNT_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q      <= 1'b0;
      filter_q     <= {LQ_FILTER_W{1'b0}};
      kind_q       <= 3'd0;
      sweep_q      <= {LQ_FILTER_W{1'b0}};
      init_done    <= 1'b0;
      rd_busy      <= 1'b0;
      rd_issued_q  <= 1'b0;
      rd_result_q  <= 1'b0;
      rd_value     <= 32'd0;
      rd_counter_q <= 3'd0;
      rd_filter_q  <= {LQ_FILTER_W{1'b0}};
    end else begin
      if (!init_done) begin
        sweep_q   <= sweep_q + 1'b1;
        init_done <= (sweep_q == {LQ_FILTER_W{1'b1}});
      end
      if (rd_start && !rd_busy) begin
        rd_busy      <= 1'b1;
        rd_counter_q <= rd_counter;
        rd_filter_q  <= rd_filter;
      end

      write_q <= idle_update;
      if (idle_update) begin
        filter_q <= head[LQ_FILTER_W-1:0];
        kind_q   <= head[LQ_FILTER_W+:3];
      end

      rd_result_q <= idle_read;
      if (idle_read) begin
        rd_issued_q <= 1'b1;
      end
      if (rd_result_q) begin
        rd_value    <= rd_field;
        rd_busy     <= 1'b0;
        rd_issued_q <= 1'b0;
      end
    end
  end

endmodule
