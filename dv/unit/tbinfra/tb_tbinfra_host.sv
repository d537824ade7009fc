// ============================================================================
// tb_tbinfra_host.sv : host bus and stream models against behavioral peers
// ============================================================================
`timescale 1ns / 1fs

module tb_tbinfra_host;
  import lq_tb_pkg::*;

  import "DPI-C" function int tb_regs_count();
  import "DPI-C" function string tb_regs_text(input int index);
  import "DPI-C" function longint tb_regs_value(input int index);

  localparam real CORE_NS = 1000.0 / 333.0;
  localparam int MAP_END = 'hB000;

  logic core_clk;
  logic rst_n;

  lq_clock_gen #(
      .PERIOD_NS(CORE_NS),
      .SEED     (11)
  ) core_clock (
      .clk(core_clk)
  );

  lq_watchdog #(.CYCLES(400000)) watchdog (.clk(core_clk));

  lq_axil_if bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );

  lq_axis_if stream (
      .clk  (core_clk),
      .rst_n(rst_n)
  );

  tb_axil_regfile #(.SIZE(MAP_END)) regfile (.bus(bus));

  lq_axil_master        master;
  lq_axis_source        source;
  lq_axis_sink          sink;
  bit            [31:0] expected[bit [15:0]];

  // ==========================================================================
  // Register header
  // ==========================================================================
  task automatic header_test();
    longint value;
    for (int i = 0; i < tb_regs_count(); i++)
      void'(lq_tb_log::check(
          lq_regs::get(
              tb_regs_text(i)
          ) == tb_regs_value(
              i
          ),
          "lq_regs",
          $sformatf(
              "%s is 0x%0x, the compiler gives 0x%0x",
              tb_regs_text(
                  i
              ),
              lq_regs::get(
                  tb_regs_text(i)
              ),
              tb_regs_value(
                  i
              ))
      ));
    void'(lq_tb_log::check(
        lq_regs_eval("LQ_NO_SUCH_REGISTER", value) == 0, "lq_regs", "unknown name accepted"
    ));
    void'(lq_tb_log::check(
        lq_regs_eval("LQ_MAC_PORT", value) == 0, "lq_regs", "missing argument accepted"
    ));
    lq_tb_log::note("lq_regs", {"header read from ", lq_regs_path()});
  endtask

  // ==========================================================================
  // Register file through the host bus model
  // ==========================================================================
  task automatic write_random(bit [15:0] address);
    bit [31:0] data = $urandom;
    bit [ 3:0] strobe = $urandom_range(15);
    bit [31:0] old = expected.exists(address) ? expected[address] : 32'h0;
    for (int lane = 0; lane < 4; lane++) if (strobe[lane]) old[8*lane+:8] = data[8*lane+:8];
    master.write32(address, data, strobe);
    expected[address] = old;
  endtask

  task automatic register_test();
    bit [15:0] first [$];
    bit [15:0] second[$];
    bit [31:0] data;
    for (int p = 0; p < 10; p++) begin
      first.push_back(16'(lq_regs::get($sformatf("LQ_MAC_PORT(%0d) + LQ_MAC_MAXLEN", p))));
      second.push_back(16'(lq_regs::get($sformatf("LQ_GATE_PORT(%0d) + LQ_GATE_ADMIN_CYCLE", p))));
    end
    for (int q = 0; q < 88; q += 5) begin
      first.push_back(16'(lq_regs::get($sformatf("LQ_UNIT_BUF + LQ_BUF_RES_CHUNK(%0d)", q))));
      second.push_back(16'(lq_regs::get($sformatf("LQ_UNIT_BUF + LQ_BUF_RES_DESC(%0d)", q))));
    end
    first.push_back(16'(lq_regs::get("LQ_SCRATCH")));
    second.push_back(16'(lq_regs::get("LQ_IRQ_MASK")));

    foreach (first[i]) write_random(first[i]);

    // reads of the first set overlap writes of the second
    fork
      foreach (first[i]) master.read_check(first[i], expected[first[i]]);
      foreach (second[i]) write_random(second[i]);
    join
    foreach (second[i]) master.read_check(second[i], expected[second[i]]);
    for (int i = 0; i < 20; i++) begin
      bit [15:0] address = first[$urandom_range(first.size()-1)];
      if ($urandom_range(1)) write_random(address);
      else master.read_check(address, expected[address]);
    end

    // unmapped and unaligned accesses
    master.write32(16'hFFF0, 32'h1234_5678, 4'hF, AXI_SLVERR);
    master.read32(16'(MAP_END), data, AXI_SLVERR);
    master.write32(16'(lq_regs::get("LQ_SCRATCH")) + 16'd2, 32'h0, 4'hF, AXI_SLVERR);
    master.read_check(16'(lq_regs::get("LQ_SCRATCH")), expected[16'(lq_regs::get("LQ_SCRATCH"))]);
    void'(lq_tb_log::check(
        regfile.writes == master.writes && regfile.reads == master.reads,
        "axil",
        $sformatf(
            "%0d writes and %0d reads sent, %0d and %0d served",
            master.writes,
            master.reads,
            regfile.writes,
            regfile.reads)
    ));
  endtask

  // ==========================================================================
  // Host stream, source into sink
  // ==========================================================================
  task automatic stream_test();
    lq_frame frames[$];
    void'(lq_case_file::load(lq_case_file::find("frames_sizes.txt"), frames));
    void'(lq_case_file::load(lq_case_file::find("frames_ptp.txt"), frames));
    foreach (frames[i]) begin
      frames[i].tuser = {48'h0, 16'($urandom)};
      source.send(frames[i]);
    end
    repeat (50) @(posedge core_clk);
    void'(lq_tb_log::check(
        sink.frames.size() == frames.size(),
        "axis",
        $sformatf(
            "%0d frames sent, %0d received", frames.size(), sink.frames.size())
    ));
    foreach (sink.frames[i]) begin
      if (i >= frames.size()) break;
      void'(lq_tb_log::check(
          sink.frames[i].same_data(
              frames[i]
          ),
          "axis",
          $sformatf(
              "%s: data differs from byte %0d",
              frames[i].name,
              sink.frames[i].first_difference(
                  frames[i]
              ))
      ));
      void'(lq_tb_log::check(
          sink.frames[i].tuser == frames[i].tuser,
          "axis",
          $sformatf(
              "%s: tuser 0x%0x, sent 0x%0x", frames[i].name, sink.frames[i].tuser, frames[i].tuser)
      ));
    end
  endtask

  initial begin
    rst_n  = 1'b0;
    master = new("axil", bus);
    source = new("axis_source", stream);
    sink   = new("axis_sink", stream);
    master.reset();
    source.reset();
    fork
      sink.run();
    join_none
    repeat (10) @(posedge core_clk);
    rst_n = 1'b1;
    repeat (5) @(posedge core_clk);

    header_test();
    fork
      register_test();
      stream_test();
    join
    lq_tb_log::finish();
  end
endmodule
