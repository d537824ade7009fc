// ============================================================================
// lq_time_evt.v : event input synchronizer, stamp and FIFO
// ============================================================================

module lq_time_evt (
    input wire clk,
    input wire rst_n,

    input wire evt_in,
    input wire enable,
    input wire falling,

    input wire [40:0] addend_eff,
    /* verilator lint_off UNUSEDSIGNAL */
    // Event registers show the low 32 bits of the seconds
    input wire [47:0] time_sec,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [29:0] time_ns,
    input wire [31:0] time_frac,

    input  wire        pop,
    output wire        head_valid,
    output wire [31:0] head_sec,
    output wire [29:0] head_ns,
    output wire        stamp_evt
);

  localparam [31:0] NS_PER_SEC = 32'd1000000000;
  localparam integer ENTRY_W = 62;

  // ==========================================================================
  // Synchronizer and edge
  // ==========================================================================
  wire evt_sync;
  reg  evt_last_q;

  lq_sync_bit #(
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (evt_in),
      .q    (evt_sync)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_last_q <= 1'b0;
    end else begin
      evt_last_q <= evt_sync;
    end
  end

  wire edge_seen = enable & (falling ? (evt_last_q & ~evt_sync) : (~evt_last_q & evt_sync));

  // ==========================================================================
  // Synchronizer delay, 1.5 cycles of the addend
  // ==========================================================================
  // The input is sampled between one and two cycles before the edge is
  // seen, so the stamp is moved back by the middle of that range.
  reg [41:0] delay_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_q <= 42'd0;
    end else begin
      delay_q <= {1'b0, addend_eff} + {2'b00, addend_eff[40:1]};
    end
  end

  // ==========================================================================
  // Stage 1: subtract the delay
  // ==========================================================================
  reg        s1_valid_q;
  reg [31:0] s1_sec_q;
  // Only the fraction's top bit is needed for rounding
  /* verilator lint_off UNUSEDSIGNAL */
  reg [63:0] s1_time_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_sec_q   <= 32'd0;
      s1_time_q  <= 64'd0;
    end else begin
      s1_valid_q <= edge_seen;
      if (edge_seen) begin
        s1_sec_q  <= time_sec[31:0];
        s1_time_q <= {2'b00, time_ns, time_frac} - {22'd0, delay_q};
      end
    end
  end

  // ==========================================================================
  // Stage 2: round to 1 ns and borrow or carry across the second
  // ==========================================================================
  // The rounding bit enters every candidate as a carry in, and the borrow
  // and carry decisions compare the unrounded count with constants, so no
  // two adds are chained.
  wire [31:0] ns_plain = s1_time_q[63:32];
  wire ns_half = s1_time_q[31];
  // Only the in-range candidate is kept, so its top bits are unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] ns_round = ns_plain + {31'd0, ns_half};
  wire [31:0] ns_up = ns_plain + NS_PER_SEC + {31'd0, ns_half};
  wire [31:0] ns_down = ns_plain - NS_PER_SEC + {31'd0, ns_half};
  /* verilator lint_on UNUSEDSIGNAL */
  wire ns_borrow = ns_plain[31] & ~(ns_half & (ns_plain == 32'hFFFF_FFFF));
  wire        ns_carry = ~ns_plain[31] & (ns_half ? (ns_plain >= NS_PER_SEC - 32'd1) :
                                                    (ns_plain >= NS_PER_SEC));

  reg s2_valid_q;
  reg [31:0] s2_sec_q;
  reg [29:0] s2_ns_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_sec_q   <= 32'd0;
      s2_ns_q    <= 30'd0;
    end else begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        if (ns_borrow) begin
          s2_sec_q <= s1_sec_q - 32'd1;
          s2_ns_q  <= ns_up[29:0];
        end else if (ns_carry) begin
          s2_sec_q <= s1_sec_q + 32'd1;
          s2_ns_q  <= ns_down[29:0];
        end else begin
          s2_sec_q <= s1_sec_q;
          s2_ns_q  <= ns_round[29:0];
        end
      end
    end
  end

  // ==========================================================================
  // FIFO
  // ==========================================================================
  wire [ENTRY_W-1:0] head_data;
  wire               stored;

  /* verilator lint_off PINCONNECTEMPTY */
  // Fill level and full flag are not needed for events
  lq_time_fifo #(
      .DEPTH(4),
      .WIDTH(ENTRY_W),
      .CNT_W(3)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push      (s2_valid_q),
      .push_data ({s2_sec_q, s2_ns_q}),
      .pop       (pop),
      .head_valid(head_valid),
      .head_data (head_data),
      .pushed    (stored),
      .full      (),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign head_sec  = head_data[61:30];
  assign head_ns   = head_data[29:0];
  assign stamp_evt = stored;

endmodule
