// ============================================================================
// lq_async_fifo.v : dual-clock FIFO with gray-coded pointers
// ============================================================================

// The storage is a flop array written in the write domain and read in the
// read domain. A word is read only after its write pointer has crossed, so
// the read mux never samples a word that is changing.
//
// Pointers cross through PTR_STAGES = FLAG_STAGES + 1 flops. A reset of one
// side moves its pointer in several bits at once, and the extra stage makes
// the other side see that side's hold no later than the disturbed pointer.
//
// A write while wr_full is high is dropped. wr_full stays high and rd_valid
// low while either side is held (see lq_cdc_guard for the release timing).
//
// With KEEP set and rd_keep high, a reset of the write side alone does not
// clear the read side at once. The read side freezes the write pointer it
// last saw before the write side's hold, offers the words up to it, and
// clears only once rd_keep falls. The write side stays held until then, so
// no word is overwritten while it is still offered. With KEEP clear the
// logic folds away and rd_keep is ignored.

module lq_async_fifo #(
    parameter integer DEPTH       = 16,
    parameter integer WIDTH       = 8,
    parameter integer HOLD_CYCLES = 16,
    parameter integer KEEP        = 0
) (
    input  wire             wr_clk,
    input  wire             wr_rst_n,
    input  wire             wr_en,
    input  wire [WIDTH-1:0] wr_data,
    output wire             wr_full,

    input  wire             rd_clk,
    input  wire             rd_rst_n,
    output wire             rd_valid,
    input  wire             rd_ready,
    input  wire             rd_keep,
    output wire [WIDTH-1:0] rd_data
);

  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer PTR_W = ADDR_W + 1;
  localparam integer FLAG_STAGES = 2;
  localparam integer PTR_STAGES = FLAG_STAGES + 1;

  // ==========================================================================
  // Reset handshake
  // ==========================================================================
  wire wr_hold;
  wire wr_ack;
  wire wr_clear;
  wire rd_hold;
  wire rd_ack;
  wire rd_guard_clear;
  wire rd_clear;
  wire rd_draining;
  reg  rd_drain_end_q;
  wire rd_keep_on = (KEEP != 0) & rd_keep;

  lq_cdc_guard #(
      .HOLD_CYCLES(HOLD_CYCLES),
      .FLAG_STAGES(FLAG_STAGES)
  ) u_wr_guard (
      .clk           (wr_clk),
      .rst_n         (wr_rst_n),
      .peer_hold_in  (rd_hold),
      .peer_ack_in   (rd_ack),
      .ack_block     (1'b0),
      .hold_out      (wr_hold),
      .ack_out       (wr_ack),
      .crossing_clear(wr_clear)
  );

  lq_cdc_guard #(
      .HOLD_CYCLES(HOLD_CYCLES),
      .FLAG_STAGES(FLAG_STAGES)
  ) u_rd_guard (
      .clk           (rd_clk),
      .rst_n         (rd_rst_n),
      .peer_hold_in  (wr_hold),
      .peer_ack_in   (wr_ack),
      .ack_block     (rd_keep_on & (rd_draining | rd_drain_end_q)),
      .hold_out      (rd_hold),
      .ack_out       (rd_ack),
      .crossing_clear(rd_guard_clear)
  );

  // ==========================================================================
  // Write side
  // ==========================================================================
  reg  [PTR_W-1:0] wr_ptr_bin_q;
  reg  [PTR_W-1:0] wr_ptr_gray_q;
  wire [PTR_W-1:0] wr_ptr_bin_next;
  wire [PTR_W-1:0] wr_ptr_gray_next;
  wire [PTR_W-1:0] rd_ptr_gray_wsync;
  wire             wr_push;
  wire             wr_at_limit;

  assign wr_ptr_bin_next = wr_ptr_bin_q + 1'b1;
  assign wr_ptr_gray_next = wr_ptr_bin_next ^ (wr_ptr_bin_next >> 1);

  // Full when the pointers differ only in their top two gray bits
  assign wr_at_limit = (wr_ptr_gray_q == {~rd_ptr_gray_wsync[PTR_W-1:PTR_W-2],
                                          rd_ptr_gray_wsync[PTR_W-3:0]});
  assign wr_full = wr_clear | wr_at_limit;
  assign wr_push = wr_en & ~wr_full;

  always @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_ptr_bin_q  <= {PTR_W{1'b0}};
      wr_ptr_gray_q <= {PTR_W{1'b0}};
    end else if (wr_clear) begin
      wr_ptr_bin_q  <= {PTR_W{1'b0}};
      wr_ptr_gray_q <= {PTR_W{1'b0}};
    end else if (wr_push) begin
      wr_ptr_bin_q  <= wr_ptr_bin_next;
      wr_ptr_gray_q <= wr_ptr_gray_next;
    end
  end

  // Storage
  reg [WIDTH-1:0] storage_q[0:DEPTH-1];

  always @(posedge wr_clk) begin
    if (wr_push) begin
      storage_q[wr_ptr_bin_q[ADDR_W-1:0]] <= wr_data;
    end
  end

  // ==========================================================================
  // Read side
  // ==========================================================================
  reg  [PTR_W-1:0] rd_ptr_bin_q;
  reg  [PTR_W-1:0] rd_ptr_gray_q;
  wire [PTR_W-1:0] rd_ptr_bin_next;
  wire [PTR_W-1:0] rd_ptr_gray_next;
  wire [PTR_W-1:0] wr_ptr_gray_rsync;
  wire             rd_pop;

  assign rd_ptr_bin_next  = rd_ptr_bin_q + 1'b1;
  assign rd_ptr_gray_next = rd_ptr_bin_next ^ (rd_ptr_bin_next >> 1);

  // Drain after a write-side reset
  // The limit is the write pointer seen one cycle before the hold, because
  // the pointer that the reset disturbs arrives no earlier than the hold.
  // The answer to the hold waits one cycle after the drain, so the write side
  // sees the cleared read pointer before it is released.
  reg  [PTR_W-1:0] rd_limit_q;
  reg              rd_drain_q;
  reg              rd_clear_seen_q;
  wire             rd_drain_start = rd_keep_on & rd_guard_clear & ~rd_hold & ~rd_clear_seen_q;
  wire             rd_drain_empty = (rd_ptr_gray_q == rd_limit_q);

  assign rd_draining = rd_drain_start | (rd_drain_q & rd_keep_on);
  assign rd_clear    = rd_guard_clear & ~rd_draining;

  always @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_limit_q      <= {PTR_W{1'b0}};
      rd_drain_q      <= 1'b0;
      rd_drain_end_q  <= 1'b0;
      rd_clear_seen_q <= 1'b1;
    end else begin
      rd_clear_seen_q <= rd_guard_clear;
      rd_drain_end_q  <= rd_draining;
      if (!rd_guard_clear) begin
        rd_limit_q <= wr_ptr_gray_rsync;
      end
      if (rd_drain_start) begin
        rd_drain_q <= 1'b1;
      end else if (!rd_keep) begin
        rd_drain_q <= 1'b0;
      end
    end
  end

  assign rd_valid = rd_draining ? ~rd_drain_empty : (~rd_clear & (rd_ptr_gray_q != wr_ptr_gray_rsync));
  assign rd_pop = rd_valid & rd_ready;
  assign rd_data = storage_q[rd_ptr_bin_q[ADDR_W-1:0]];

  always @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_ptr_bin_q  <= {PTR_W{1'b0}};
      rd_ptr_gray_q <= {PTR_W{1'b0}};
    end else if (rd_clear) begin
      rd_ptr_bin_q  <= {PTR_W{1'b0}};
      rd_ptr_gray_q <= {PTR_W{1'b0}};
    end else if (rd_pop) begin
      rd_ptr_bin_q  <= rd_ptr_bin_next;
      rd_ptr_gray_q <= rd_ptr_gray_next;
    end
  end

  // ==========================================================================
  // Pointer crossings
  // ==========================================================================
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < PTR_W; bit_index = bit_index + 1) begin : g_ptr_sync
      lq_sync_bit #(
          .STAGES     (PTR_STAGES),
          .RESET_VALUE(1'b0)
      ) u_rd_ptr_sync (
          .clk  (wr_clk),
          .rst_n(wr_rst_n),
          .d    (rd_ptr_gray_q[bit_index]),
          .q    (rd_ptr_gray_wsync[bit_index])
      );

      lq_sync_bit #(
          .STAGES     (PTR_STAGES),
          .RESET_VALUE(1'b0)
      ) u_wr_ptr_sync (
          .clk  (rd_clk),
          .rst_n(rd_rst_n),
          .d    (wr_ptr_gray_q[bit_index]),
          .q    (wr_ptr_gray_rsync[bit_index])
      );
    end
  endgenerate

endmodule
