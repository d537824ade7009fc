// ============================================================================
// lq_csr_host_rx.v : host AXI4-Stream to receive stream of port 10
// ============================================================================

module lq_csr_host_rx (
    input wire clk,
    input wire rst_n,

    input wire        core_ready,
    input wire        rx_enable,
    input wire [47:0] time_sec,
    input wire [29:0] time_ns,
    input wire [31:0] time_mono,

    // host stream
    input  wire [63:0] s_axis_tdata,
    input  wire [ 7:0] s_axis_tkeep,
    input  wire        s_axis_tvalid,
    output wire        s_axis_tready,
    input  wire        s_axis_tlast,
    input  wire [15:0] s_axis_tuser,

    // receive stream to the buffer
    output wire         rx_valid,
    input  wire         rx_ready,
    output wire [ 63:0] rx_data,
    output wire         rx_sof,
    output wire         rx_eof,
    output wire [  3:0] rx_nbytes,
    output wire [  2:0] rx_status,
    output wire [109:0] rx_stamp,
    output wire [ 15:0] rx_meta
);

  `include "lq_defs.vh"

  // Host frames carry no FCS
  localparam [10:0] HOST_MAX_BYTES = LQ_MAXLEN_DEF[10:0] - LQ_FCS_BYTES[10:0];
  localparam [10:0] HOST_MIN_BYTES = LQ_MIN_STORE[10:0];
  localparam integer BEAT_W = 64 + 1 + 1 + 4 + 3 + 110 + 16;

  // ==========================================================================
  // Frame state
  // ==========================================================================
  reg         in_frame_q;
  reg         discard_q;
  reg  [10:0] count_q;
  reg  [ 1:0] chunk_word_q;
  reg         settle_q;

  wire        slice_ready;
  wire        admit = in_frame_q | (core_ready & rx_enable);
  wire        push = s_axis_tvalid & slice_ready & admit & ~settle_q & ~discard_q;
  wire        accept = s_axis_tvalid & s_axis_tready;

  // The reset input gates tready directly, so no beat is taken before the
  // first edge of a reset whose flops have not yet been cleared.
  assign s_axis_tready = rst_n & (discard_q | (slice_ready & admit & ~settle_q));

  // bytes in the beat, from the highest kept byte
  reg [3:0] keep_bytes;

  always @(*) begin
    casez (s_axis_tkeep)
      8'b1???????: keep_bytes = 4'd8;
      8'b01??????: keep_bytes = 4'd7;
      8'b001?????: keep_bytes = 4'd6;
      8'b0001????: keep_bytes = 4'd5;
      8'b00001???: keep_bytes = 4'd4;
      8'b000001??: keep_bytes = 4'd3;
      8'b0000001?: keep_bytes = 4'd2;
      default:     keep_bytes = 4'd1;
    endcase
  end

  wire [  3:0] beat_bytes = s_axis_tlast ? keep_bytes : 4'd8;
  wire [ 10:0] frame_bytes = (in_frame_q ? count_q : 11'd0) + {7'd0, beat_bytes};
  wire         too_long = (frame_bytes > HOST_MAX_BYTES);
  wire         too_short = s_axis_tlast & (frame_bytes < HOST_MIN_BYTES);
  wire         beat_eof = s_axis_tlast | too_long;
  wire [  2:0] beat_status = too_long ? LQ_RXST_OVER : too_short ? LQ_RXST_RUNT : LQ_RXST_OK;
  wire [109:0] beat_stamp = {time_sec, time_ns, time_mono};

  // ==========================================================================
  // Chunk pacing
  // ==========================================================================
  // The buffer can stall only after a word that closes a 32-byte chunk. After
  // such a word no beat is taken until the slice has drained and the buffer
  // is ready again, so no beat waits in the slice for a write slot and the
  // last beat of a frame reaches the buffer one or two cycles after it is
  // accepted.
  wire         chunk_close = push & (beat_eof | (chunk_word_q == 2'd3));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_word_q <= 2'd0;
      settle_q     <= 1'b0;
    end else begin
      if (chunk_close) begin
        chunk_word_q <= 2'd0;
      end else if (push) begin
        chunk_word_q <= chunk_word_q + 1'b1;
      end
      if (chunk_close) begin
        settle_q <= 1'b1;
      end else if (!rx_valid && rx_ready) begin
        settle_q <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
      discard_q  <= 1'b0;
      count_q    <= 11'd0;
    end else if (accept) begin
      if (discard_q) begin
        if (s_axis_tlast) begin
          discard_q  <= 1'b0;
          in_frame_q <= 1'b0;
        end
      end else begin
        in_frame_q <= ~s_axis_tlast;
        discard_q  <= too_long & ~s_axis_tlast;
        count_q    <= frame_bytes;
      end
    end
  end

  // ==========================================================================
  // Register slice
  // ==========================================================================
  wire [BEAT_W-1:0] slice_out;

  lq_csr_skid #(
      .WIDTH(BEAT_W)
  ) u_slice (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(push),
      .in_ready(slice_ready),
      .in_data({
        s_axis_tuser, beat_stamp, beat_status, beat_bytes, beat_eof, ~in_frame_q, s_axis_tdata
      }),
      .out_valid(rx_valid),
      .out_ready(rx_ready),
      .out_data(slice_out)
  );

  assign rx_data   = slice_out[63:0];
  assign rx_sof    = slice_out[64];
  assign rx_eof    = slice_out[65];
  assign rx_nbytes = slice_out[69:66];
  assign rx_status = slice_out[72:70];
  assign rx_stamp  = slice_out[182:73];
  assign rx_meta   = slice_out[198:183];

endmodule
