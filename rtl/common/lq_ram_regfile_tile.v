// ============================================================================
// lq_ram_regfile_tile.v : one fakeregfile macro chosen by kind
// ============================================================================

// Kinds are numbered as in lq_ram_1r1w. ADDR_W and WIDTH must match the kind.
// Both macro clocks run on the core clock, and every bit is written.

module lq_ram_regfile_tile #(
    parameter integer KIND   = 0,
    parameter integer ADDR_W = 7,
    parameter integer WIDTH  = 64
) (
    input  wire              clk,
    input  wire              ren,
    input  wire [ADDR_W-1:0] raddr,
    output wire [ WIDTH-1:0] rdata,
    input  wire              wen,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [ WIDTH-1:0] wdata
);

  wire [WIDTH-1:0] write_mask = {WIDTH{1'b1}};

  generate
    case (KIND)
      0: begin : g_128x64
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (ren),
            .wen_in   (wen),
            .raddr_in (raddr),
            .waddr_in (waddr),
            .wdata_in (wdata),
            .wmask_in (write_mask),
            .rdata_out(rdata)
        );
      end
      1: begin : g_64x64
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (ren),
            .wen_in   (wen),
            .raddr_in (raddr),
            .waddr_in (waddr),
            .wdata_in (wdata),
            .wmask_in (write_mask),
            .rdata_out(rdata)
        );
      end
      default:
      begin : g_32x46
        fakeregfile_32x46 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (ren),
            .wen_in   (wen),
            .raddr_in (raddr),
            .waddr_in (waddr),
            .wdata_in (wdata),
            .wmask_in (write_mask),
            .rdata_out(rdata)
        );
      end
    endcase
  endgenerate

endmodule
