// ============================================================================
// tb_axil_regfile.sv : behavioral AXI4-Lite register file
// ============================================================================
`timescale 1ns / 1fs

// Word storage below SIZE bytes, SLVERR above. Ready and response delays are
// random, and one write and one read are taken at a time.
module tb_axil_regfile #(
    parameter int SIZE = 'hB000
) (
    lq_axil_if bus
);
  logic        [31:0] memory        [SIZE/4];
  bit                 have_address;
  bit                 have_data;
  logic        [15:0] write_address;
  logic        [31:0] write_data;
  logic        [ 3:0] write_strobe;
  int                 read_wait;
  bit                 read_pending;
  logic        [15:0] read_address;
  int unsigned        writes;
  int unsigned        reads;

  initial foreach (memory[i]) memory[i] = 32'h0;

  // write channel
  always @(posedge bus.clk or negedge bus.rst_n) begin
    if (!bus.rst_n) begin
      bus.awready <= 1'b0;
      bus.wready  <= 1'b0;
      bus.bvalid  <= 1'b0;
      bus.bresp   <= 2'b00;
      have_address = 0;
      have_data    = 0;
    end else begin
      if (bus.awvalid && bus.awready) begin
        have_address  = 1;
        write_address = bus.awaddr;
      end
      if (bus.wvalid && bus.wready) begin
        have_data    = 1;
        write_data   = bus.wdata;
        write_strobe = bus.wstrb;
      end
      if (bus.bvalid && bus.bready) bus.bvalid <= 1'b0;
      if (have_address && have_data && !(bus.bvalid && !bus.bready) && $urandom_range(3) == 0) begin
        if (write_address < SIZE && write_address[1:0] == 2'b00) begin
          for (int lane = 0; lane < 4; lane++)
          if (write_strobe[lane]) memory[write_address/4][8*lane+:8] = write_data[8*lane+:8];
          bus.bresp <= 2'b00;
        end else begin
          bus.bresp <= 2'b10;
        end
        bus.bvalid <= 1'b1;
        have_address = 0;
        have_data    = 0;
        writes++;
      end
      bus.awready <= !have_address && $urandom_range(2) != 0;
      bus.wready  <= !have_data && $urandom_range(2) != 0;
    end
  end

  // read channel
  always @(posedge bus.clk or negedge bus.rst_n) begin
    if (!bus.rst_n) begin
      bus.arready <= 1'b0;
      bus.rvalid  <= 1'b0;
      bus.rresp   <= 2'b00;
      bus.rdata   <= 32'h0;
      read_pending = 0;
    end else begin
      if (bus.rvalid && bus.rready) bus.rvalid <= 1'b0;
      if (bus.arvalid && bus.arready) begin
        read_pending = 1;
        read_address = bus.araddr;
        read_wait    = $urandom_range(4);
      end else if (read_pending && read_wait > 0) begin
        read_wait--;
      end else if (read_pending && !(bus.rvalid && !bus.rready)) begin
        if (read_address < SIZE && read_address[1:0] == 2'b00) begin
          bus.rdata <= memory[read_address/4];
          bus.rresp <= 2'b00;
        end else begin
          bus.rdata <= 32'($urandom);
          bus.rresp <= 2'b10;
        end
        bus.rvalid <= 1'b1;
        read_pending = 0;
        reads++;
      end
      bus.arready <= !read_pending && $urandom_range(2) != 0;
    end
  end
endmodule
