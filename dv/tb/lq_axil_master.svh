// ============================================================================
// lq_axil_master.svh : AXI4-Lite host bus model with response checks
// ============================================================================

// One write and one read may be in flight at a time, as the slave accepts.
// Valid and ready are raised after 0 to max_delay clocks, drawn per channel.
class lq_axil_master;
  string             name;
  virtual lq_axil_if vif;
  int                max_delay  = 3;
  semaphore          write_lock = new(1);
  semaphore          read_lock  = new(1);
  int unsigned       writes;
  int unsigned       reads;

  // Own streams, one for the writes and one for the reads, which can run in
  // parallel. The two write channels take their draws before they fork.
  lq_random          write_draw;
  lq_random          read_draw;

  function new(string name, virtual lq_axil_if vif);
    this.name = name;
    this.vif  = vif;
  endfunction

  task reset();
    vif.awaddr  <= '0;
    vif.awprot  <= '0;
    vif.awvalid <= 1'b0;
    vif.wdata   <= '0;
    vif.wstrb   <= '0;
    vif.wvalid  <= 1'b0;
    vif.bready  <= 1'b0;
    vif.araddr  <= '0;
    vif.arprot  <= '0;
    vif.arvalid <= 1'b0;
    vif.rready  <= 1'b0;
  endtask

  // A wait of cycles, or of a simulator draw in the calling process when
  // cycles is negative.
  task delay(int cycles = -1);
    if (cycles < 0) cycles = $urandom_range(max_delay);
    repeat (cycles) @(posedge vif.clk);
  endtask

  task write_raw(input bit [15:0] address, input bit [31:0] data, input bit [3:0] strobe,
                 output bit [1:0] response);
    int          address_wait = -1;
    int          data_wait = -1;
    int unsigned address_noise;
    int unsigned data_noise;
    write_lock.get();
    if (write_draw != null) begin
      address_wait  = write_draw.range(0, max_delay);
      data_wait     = write_draw.range(0, max_delay);
      address_noise = write_draw.next();
      data_noise    = write_draw.next();
    end
    fork
      begin
        delay(address_wait);
        vif.awaddr  <= address;
        vif.awprot  <= 3'b000;
        vif.awvalid <= 1'b1;
        do @(posedge vif.clk); while (vif.awready !== 1'b1);
        vif.awvalid <= 1'b0;
        vif.awaddr  <= 16'(write_draw != null ? address_noise : $urandom);
      end
      begin
        delay(data_wait);
        vif.wdata  <= data;
        vif.wstrb  <= strobe;
        vif.wvalid <= 1'b1;
        do @(posedge vif.clk); while (vif.wready !== 1'b1);
        vif.wvalid <= 1'b0;
        vif.wdata  <= write_draw != null ? data_noise : $urandom;
      end
    join
    delay(write_draw != null ? int'(write_draw.range(0, max_delay)) : -1);
    vif.bready <= 1'b1;
    do @(posedge vif.clk); while (vif.bvalid !== 1'b1);
    response = vif.bresp;
    vif.bready <= 1'b0;
    writes++;
    write_lock.put();
  endtask

  task read_raw(input bit [15:0] address, output bit [31:0] data, output bit [1:0] response);
    read_lock.get();
    delay(read_draw != null ? int'(read_draw.range(0, max_delay)) : -1);
    vif.araddr  <= address;
    vif.arprot  <= 3'b000;
    vif.arvalid <= 1'b1;
    do @(posedge vif.clk); while (vif.arready !== 1'b1);
    vif.arvalid <= 1'b0;
    vif.araddr  <= 16'(lq_random::word(read_draw));
    delay(read_draw != null ? int'(read_draw.range(0, max_delay)) : -1);
    vif.rready <= 1'b1;
    do @(posedge vif.clk); while (vif.rvalid !== 1'b1);
    data     = vif.rdata;
    response = vif.rresp;
    vif.rready <= 1'b0;
    reads++;
    read_lock.put();
  endtask

  task write32(input bit [15:0] address, input bit [31:0] data, input bit [3:0] strobe = 4'hF,
               input bit [1:0] expected = AXI_OKAY);
    bit [1:0] response;
    write_raw(address, data, strobe, response);
    void'(lq_tb_log::check(
        response == expected,
        name,
        $sformatf(
            "write 0x%04x: response %0d, expected %0d", address, response, expected)
    ));
  endtask

  task read32(input bit [15:0] address, output bit [31:0] data,
              input bit [1:0] expected = AXI_OKAY);
    bit [1:0] response;
    read_raw(address, data, response);
    void'(lq_tb_log::check(
        response == expected,
        name,
        $sformatf(
            "read 0x%04x: response %0d, expected %0d", address, response, expected)
    ));
  endtask

  task read_check(input bit [15:0] address, input bit [31:0] expected, input bit [31:0] mask = '1);
    bit [31:0] data;
    read32(address, data);
    void'(lq_tb_log::check(
        (data & mask) == (expected & mask),
        name,
        $sformatf(
            "read 0x%04x: 0x%08x, expected 0x%08x under mask 0x%08x", address, data, expected, mask)
    ));
  endtask

  // Register access by header expression, for example "LQ_MAC_PORT(2) + LQ_MAC_CTRL".
  task write_reg(input string name_expression, input bit [31:0] data,
                 input bit [1:0] expected = AXI_OKAY);
    write32(16'(lq_regs::get(name_expression)), data, 4'hF, expected);
  endtask

  task read_reg(input string name_expression, output bit [31:0] data,
                input bit [1:0] expected = AXI_OKAY);
    read32(16'(lq_regs::get(name_expression)), data, expected);
  endtask
endclass
