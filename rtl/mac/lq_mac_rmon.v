// ============================================================================
// lq_mac_rmon.v : per-port RMON counters in one RAM
// ============================================================================

module lq_mac_rmon (
    input  wire        clk,
    input  wire        rst_n,
    // receive end events
    input  wire        rx_event_valid,
    output wire        rx_event_ready,
    input  wire [ 2:0] rx_event_status,
    input  wire [11:0] rx_event_len,
    input  wire        rx_event_broadcast,
    input  wire        rx_event_multicast,
    input  wire [ 3:0] rx_event_lost,
    input  wire        rx_event_nostamp,
    input  wire        rx_preamble_error,
    // transmit end events
    input  wire        tx_event_valid,
    output wire        tx_event_ready,
    input  wire [11:0] tx_event_len,
    input  wire        tx_event_broadcast,
    input  wire        tx_event_multicast,
    input  wire        tx_event_abort,
    // register read
    input  wire        rd_req,
    input  wire [ 4:0] rd_index,
    output reg         rd_ack,
    output reg  [31:0] rd_data,
    output reg         init_done
);

  `include "lq_defs.vh"
  `include "lq_regs.vh"

  localparam integer COUNTERS = 32;
  localparam integer INDEX_W = 5;

  // Counters 27 and 28 have no name in the register map yet
  localparam integer RMON_RX_NOSTAMP = 27;
  localparam integer RMON_RX_ABORT = 28;

  // Counters set by each event kind. The preamble counter is set on its own
  // and does not hold back a receive event.
  localparam integer PREAMBLE_W = 8;
  localparam [COUNTERS-1:0] TX_BITS = 32'h03FF_8000;
  localparam [COUNTERS-1:0] RX_BITS = 32'h1800_7FFF;

  localparam [1:0] PHASE_ISSUE = 2'd0;
  localparam [1:0] PHASE_WRITE = 2'd1;
  localparam [1:0] PHASE_READ = 2'd2;

  // ==========================================================================
  // Event to counter set
  // ==========================================================================
  reg [COUNTERS-1:0] rx_set;
  reg [COUNTERS-1:0] tx_set;
  wire [11:0] tx_wire_len = ((tx_event_len < LQ_MIN_STORE[11:0]) ? LQ_MIN_STORE[11:0] : tx_event_len) +
                            LQ_FCS_BYTES[11:0];

  function [COUNTERS-1:0] size_bit;
    input [11:0] length;
    input integer first;
    begin
      size_bit = {COUNTERS{1'b0}};
      if (length <= 12'd64) begin
        size_bit[first] = 1'b1;
      end else if (length <= 12'd127) begin
        size_bit[first+1] = 1'b1;
      end else if (length <= 12'd255) begin
        size_bit[first+2] = 1'b1;
      end else if (length <= 12'd511) begin
        size_bit[first+3] = 1'b1;
      end else if (length <= 12'd1023) begin
        size_bit[first+4] = 1'b1;
      end else begin
        size_bit[first+5] = 1'b1;
      end
    end
  endfunction

  always @(*) begin
    rx_set = {COUNTERS{1'b0}};
    case (rx_event_status)
      LQ_RXST_OK: begin
        rx_set[LQ_RMON_RX_FRAMES] = 1'b1;
        rx_set[LQ_RMON_RX_OCTETS] = 1'b1;
        rx_set[LQ_RMON_RX_BCAST]  = rx_event_broadcast;
        rx_set[LQ_RMON_RX_MCAST]  = rx_event_multicast;
        rx_set                    = rx_set | size_bit(rx_event_len, LQ_RMON_RX_64);
      end
      LQ_RXST_FCS:   rx_set[LQ_RMON_RX_FCS] = 1'b1;
      LQ_RXST_RUNT:  rx_set[LQ_RMON_RX_RUNT] = 1'b1;
      LQ_RXST_OVER:  rx_set[LQ_RMON_RX_OVERSIZE] = 1'b1;
      LQ_RXST_PHY:   rx_set[LQ_RMON_RX_PHY] = 1'b1;
      LQ_RXST_OFLOW: rx_set[LQ_RMON_RX_OVERFLOW] = 1'b1;
      default:       rx_set[RMON_RX_ABORT] = 1'b1;
    endcase
    rx_set[RMON_RX_NOSTAMP] = rx_event_nostamp;
  end

  always @(*) begin
    tx_set = {COUNTERS{1'b0}};
    if (tx_event_abort) begin
      tx_set[LQ_RMON_TX_ABORT] = 1'b1;
    end else begin
      tx_set[LQ_RMON_TX_FRAMES] = 1'b1;
      tx_set[LQ_RMON_TX_OCTETS] = 1'b1;
      tx_set[LQ_RMON_TX_BCAST]  = tx_event_broadcast;
      tx_set[LQ_RMON_TX_MCAST]  = tx_event_multicast;
      tx_set                    = tx_set | size_bit(tx_wire_len, LQ_RMON_TX_64);
    end
  end

  // ==========================================================================
  // Pending counters
  // ==========================================================================
  reg [  COUNTERS-1:0] pending_q;
  reg [          11:0] rx_octets_q;
  reg [          11:0] tx_octets_q;
  reg [           4:0] overflow_add_q;
  reg [PREAMBLE_W-1:0] preamble_count_q;
  reg [PREAMBLE_W-1:0] preamble_add_q;
  reg [           1:0] phase_q;
  reg [   INDEX_W-1:0] update_index_q;
  reg                  sweep_q;
  reg [   INDEX_W-1:0] sweep_index_q;
  reg                  read_pending_q;
  reg [   INDEX_W-1:0] read_index_q;

  assign rx_event_ready = !sweep_q && ((pending_q & RX_BITS) == {COUNTERS{1'b0}});
  assign tx_event_ready = !sweep_q && ((pending_q & TX_BITS) == {COUNTERS{1'b0}});

  wire rx_take = rx_event_valid && rx_event_ready;
  wire tx_take = tx_event_valid && tx_event_ready;

  // lowest pending counter first
  reg [INDEX_W-1:0] next_index;
  integer bit_index;
  always @(*) begin
    next_index = {INDEX_W{1'b0}};
    for (bit_index = COUNTERS - 1; bit_index >= 0; bit_index = bit_index - 1) begin
      if (pending_q[bit_index]) begin
        next_index = bit_index[INDEX_W-1:0];
      end
    end
  end

  // ==========================================================================
  // RAM port schedule
  // ==========================================================================
  // Every update is a read followed by a write of the same word, two cycles.
  // A register read takes the port ahead of a pending update.
  wire issue_read = !sweep_q && (phase_q == PHASE_ISSUE) && read_pending_q;
  wire issue_update = !sweep_q && (phase_q == PHASE_ISSUE) && !read_pending_q && (pending_q != {COUNTERS{1'b0}});
  wire write_back = (phase_q == PHASE_WRITE);
  wire [31:0] ram_rdata;
  reg [31:0] increment;

  always @(*) begin
    if (update_index_q == LQ_RMON_RX_OCTETS[INDEX_W-1:0]) begin
      increment = {20'd0, rx_octets_q};
    end else if (update_index_q == LQ_RMON_TX_OCTETS[INDEX_W-1:0]) begin
      increment = {20'd0, tx_octets_q};
    end else if (update_index_q == LQ_RMON_RX_OVERFLOW[INDEX_W-1:0]) begin
      increment = {27'd0, overflow_add_q};
    end else if (update_index_q == LQ_RMON_RX_PREAMBLE[INDEX_W-1:0]) begin
      increment = {{(32 - PREAMBLE_W) {1'b0}}, preamble_add_q};
    end else begin
      increment = 32'd1;
    end
  end

  wire ram_en = sweep_q || issue_read || issue_update || write_back;
  wire ram_we = sweep_q || write_back;
  wire [INDEX_W-1:0] ram_addr  = sweep_q ? sweep_index_q :
                                 issue_read ? read_index_q :
                                 issue_update ? next_index : update_index_q;
  wire [31:0] ram_wdata = sweep_q ? 32'd0 : ram_rdata + increment;

  // Preamble errors that arrive while their update is pending add up, and
  // an update takes all of them at its issue.
  wire preamble_event = rx_preamble_error && !sweep_q;
  wire preamble_issue = issue_update && (next_index == LQ_RMON_RX_PREAMBLE[INDEX_W-1:0]);
  wire [COUNTERS-1:0] preamble_bit = {{(COUNTERS - 1) {1'b0}}, 1'b1} << LQ_RMON_RX_PREAMBLE;
  wire preamble_more = (preamble_count_q != {PREAMBLE_W{1'b0}});
  wire [COUNTERS-1:0] done_bit = write_back ? ({{(COUNTERS - 1) {1'b0}}, 1'b1} << update_index_q) :
                                             {COUNTERS{1'b0}};
  wire [COUNTERS-1:0] clear_bits = done_bit & ~(preamble_more ? preamble_bit : {COUNTERS{1'b0}});

  lq_ram_1p #(
      .DEPTH(COUNTERS),
      .WIDTH(32)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q        <= {COUNTERS{1'b0}};
      rx_octets_q      <= 12'd0;
      tx_octets_q      <= 12'd0;
      overflow_add_q   <= 5'd0;
      preamble_count_q <= {PREAMBLE_W{1'b0}};
      preamble_add_q   <= {PREAMBLE_W{1'b0}};
      phase_q          <= PHASE_ISSUE;
      update_index_q   <= {INDEX_W{1'b0}};
      sweep_q          <= 1'b1;
      sweep_index_q    <= {INDEX_W{1'b0}};
      read_pending_q   <= 1'b0;
      read_index_q     <= {INDEX_W{1'b0}};
      rd_ack           <= 1'b0;
      rd_data          <= 32'd0;
      init_done        <= 1'b0;
    end else begin
      // sweep after reset
      if (sweep_q) begin
        sweep_index_q <= sweep_index_q + 1'b1;
        if (sweep_index_q == COUNTERS[INDEX_W-1:0] - 1'b1) begin
          sweep_q   <= 1'b0;
          init_done <= 1'b1;
        end
      end

      // pending set
      pending_q <= (pending_q & ~clear_bits) |
                (rx_take ? rx_set : {COUNTERS{1'b0}}) |
                (tx_take ? tx_set : {COUNTERS{1'b0}}) |
                (preamble_event ? preamble_bit : {COUNTERS{1'b0}});

      // preamble errors not yet in an update
      if (preamble_issue) begin
        preamble_add_q   <= preamble_count_q;
        preamble_count_q <= {{(PREAMBLE_W - 1) {1'b0}}, preamble_event};
      end else if (preamble_event) begin
        preamble_count_q <= preamble_count_q + 1'b1;
      end
      if (rx_take) begin
        rx_octets_q    <= rx_event_len;
        overflow_add_q <= {1'b0, rx_event_lost} + 5'd1;
      end
      if (tx_take) begin
        tx_octets_q <= tx_wire_len;
      end

      // port phase
      case (phase_q)
        PHASE_ISSUE: begin
          if (issue_read) begin
            phase_q <= PHASE_READ;
          end else if (issue_update) begin
            phase_q    <= PHASE_WRITE;
            update_index_q <= next_index;
          end
        end
        default: phase_q <= PHASE_ISSUE;
      endcase

      // register read; counters read as zero during the sweep
      rd_ack <= 1'b0;
      if (rd_req) begin
        read_pending_q <= 1'b1;
        read_index_q   <= rd_index;
      end else if (issue_read) begin
        read_pending_q <= 1'b0;
      end
      if (phase_q == PHASE_READ) begin
        rd_ack  <= 1'b1;
        rd_data <= ram_rdata;
      end else if (read_pending_q && sweep_q) begin
        rd_ack    <= 1'b1;
        rd_data   <= 32'd0;
        read_pending_q <= 1'b0;
      end
    end
  end

endmodule
