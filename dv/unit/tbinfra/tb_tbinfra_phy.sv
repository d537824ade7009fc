// ============================================================================
// tb_tbinfra_phy.sv : PHY models looped back across drifting clocks
// ============================================================================
`timescale 1ns / 1fs

// +lq_test=clean sends the clean frame sets through every loopback and checks
// data, SFD instants and gaps. +lq_test=faults sends planted faults through
// loopbacks that share one clock and checks that the checkers flag each one.
// The port 0 egress capture is written to the folder given by +lq_out.
module tb_tbinfra_phy;
  import lq_tb_pkg::*;

  localparam int GMII_PORTS = 4;
  localparam int XGMII_PORTS = 3;
  localparam int PASSES = 2;
  localparam real GMII_NS = 8.0;
  localparam real XGMII_NS = 6.4;
  localparam real CORE_NS = 1000.0 / 333.0;

  bit      faults;
  bit      ready;
  int      done;
  logic    rst_n;
  logic    core_clk;
  string   pcap_path;
  lq_frame clean_frames[$];
  lq_frame fault_frames[$];

  lq_clock_gen #(
      .PERIOD_NS(CORE_NS),
      .SEED     (7)
  ) core_clock (
      .clk(core_clk)
  );

  lq_watchdog #(.CYCLES(2000000)) watchdog (.clk(core_clk));

  // ==========================================================================
  // Expected faults from the stimulus knobs
  // ==========================================================================
  function automatic void expect_flags(lq_frame sent, lq_frame seen, bit xgmii, ref int deficit,
                                       ref int planted);
    string wanted[$];
    int    min_gap = xgmii ? 9 : 12;
    if (sent.bad_fcs || sent.cut_at >= 0) wanted.push_back("FCS");
    if (sent.error_at >= 0) wanted.push_back(xgmii ? "error character" : "tx_er");
    if (sent.bad_preamble || (!xgmii && sent.preamble_len != 7)) wanted.push_back("bad preamble");
    if (sent.no_sfd) wanted.push_back("SFD");
    if (sent.cut_at < 0 && !sent.no_sfd && sent.wire_length() < 64) wanted.push_back("runt");
    if (sent.index > 0 && sent.gap_before < min_gap) wanted.push_back("gap of");
    if (xgmii && sent.index > 0) begin
      deficit = deficit + 12 - sent.gap_before;
      if (deficit < 0) deficit = 0;
      if (deficit > 3) wanted.push_back("deficit");
    end
    planted += wanted.size();
    if (wanted.size() == 0)
      void'(lq_tb_log::check(
          seen.errors == "", "faults", {sent.name, " flagged without a fault: ", seen.errors}
      ));
    foreach (wanted[i]) begin
      bit found = 0;
      for (int at = 0; at + wanted[i].len() <= seen.errors.len(); at++)
      if (seen.errors.substr(at, at + wanted[i].len() - 1) == wanted[i]) found = 1;
      void'(lq_tb_log::check(
          found, "faults", {sent.name, ": '", wanted[i], "' not flagged, got: ", seen.errors}
      ));
    end
  endfunction

  // Faults with a clean frame after each, and short gaps, all spaced 16 apart.
  function automatic void fault_list(ref lq_frame frames[$], input bit xgmii);
    foreach (fault_frames[k]) begin
      lq_frame frame = fault_frames[k].copy();
      lq_frame after = clean_frames[k%clean_frames.size()].copy();
      frame.gap = 16;
      after.gap = 16;
      frames.push_back(frame);
      frames.push_back(after);
    end
    for (int gap = 5; gap <= 12; gap++) begin
      lq_frame frame = clean_frames[gap].copy();
      frame.gap  = xgmii ? gap : gap + 3;
      frame.name = $sformatf("%s_gap%0d", frame.name, frame.gap);
      frames.push_back(frame);
    end

    // A 64-byte frame ends in lane 0 and a 71-byte one in lane 7, so with
    // starts in lane 0 the gaps below come out at exactly 8, 9 and 9 bytes.
    if (xgmii) begin
      int lengths[5] = '{60, 60, 67, 67, 67};
      int gaps[5] = '{16, 8, 20, 9, 9};
      foreach (lengths[i]) begin
        lq_frame frame = lq_frame::build(lengths[i]);
        frame.gap  = gaps[i];
        frame.name = $sformatf("deficit%0d_gap%0d", i, gaps[i]);
        frames.push_back(frame);
      end
    end
  endfunction

  // ==========================================================================
  // GMII ports
  // ==========================================================================
  for (genvar port = 0; port < GMII_PORTS; port++) begin : gmii
    logic rx_clk;
    logic tx_free_clk;
    logic tx_clk;

    lq_clock_gen #(
        .PERIOD_NS(GMII_NS),
        .SEED     (100 + 2 * port),
        .DRIFT    (1 + port % 2)
    ) rx_clock (
        .clk(rx_clk)
    );

    lq_clock_gen #(
        .PERIOD_NS(GMII_NS),
        .SEED     (101 + 2 * port),
        .DRIFT    (2 - port % 2)
    ) tx_clock (
        .clk(tx_free_clk)
    );

    assign tx_clk = faults ? rx_clk : tx_free_clk;

    lq_gmii_if rx_if (
        .clk  (rx_clk),
        .rst_n(rst_n)
    );

    lq_gmii_if tx_if (
        .clk  (tx_clk),
        .rst_n(rst_n)
    );

    tb_gmii_loop loop (
        .rx_clk  (rx_clk),
        .rx_data (rx_if.data),
        .rx_valid(rx_if.valid),
        .rx_error(rx_if.error),
        .tx_clk  (tx_clk),
        .tx_data (tx_if.data),
        .tx_valid(tx_if.valid),
        .tx_error(tx_if.error)
    );

    tb_clock_check #(.PERIOD_NS(GMII_NS)) rx_check (.clk(rx_clk));
    tb_clock_check #(.PERIOD_NS(GMII_NS)) tx_check (.clk(tx_free_clk));

    initial begin
      lq_gmii_rx_phy rx;
      lq_gmii_tx_phy tx;
      lq_frame       frames      [$];
      automatic int  deficit = 0;
      automatic int  planted = 0;
      wait (ready);
      rx = new($sformatf("gmii_rx%0d", port), rx_if, port);
      tx = new($sformatf("gmii_tx%0d", port), tx_if, port);
      tx.quiet = faults;
      if (port == 0 && !faults) tx.pcap = new(pcap_path);
      fork
        rx.run();
        tx.run();
      join_none

      if (faults) begin
        fault_list(frames, 0);
        loop.min_gap = 0;
      end else begin
        repeat (PASSES) foreach (clean_frames[k]) frames.push_back(clean_frames[k].copy());
      end
      wait (rst_n === 1'b1);
      repeat (5 + 7 * port) @(posedge rx_clk);
      foreach (frames[k]) rx.post(frames[k]);
      rx.wait_idle();
      for (
          int wait_cycles = 0;
          wait_cycles < 4000 && tx.frames.size() < rx.frames.size();
          wait_cycles++
      )
      @(posedge tx_clk);
      repeat (40) @(posedge tx_clk);
      if (tx.pcap != null) tx.pcap.close();

      void'(lq_tb_log::check(
          tx.frames.size() == rx.frames.size(),
          rx.name,
          $sformatf(
              "%0d frames sent, %0d checked", rx.frames.size(), tx.frames.size())
      ));
      void'(lq_tb_log::check(loop.underruns == 0, rx.name, "loopback underrun"));
      foreach (rx.frames[k]) begin
        automatic lq_frame sent = rx.frames[k];
        lq_frame seen;
        realtime delay;
        if (k >= tx.frames.size()) break;
        seen = tx.frames[k];
        void'(lq_tb_log::check(
            sent.gap_before == loop.rx_gap[k],
            rx.name,
            $sformatf(
                "%s: gap %0d recorded, %0d seen", sent.name, sent.gap_before, loop.rx_gap[k])
        ));
        if (faults) begin
          expect_flags(sent, seen, 0, deficit, planted);
          continue;
        end
        void'(lq_tb_log::check(
            seen.same_data(
                sent
            ),
            rx.name,
            $sformatf(
                "%s: data differs from byte %0d", sent.name, seen.first_difference(sent))
        ));
        void'(lq_tb_log::check(
            sent.sfd_time > loop.rx_sfd[k] - GMII_NS * 1.0002 - 0.001
                && sent.sfd_time < loop.rx_sfd[k] - GMII_NS * 0.9998 + 0.001,
            rx.name,
            $sformatf(
                "%s: SFD recorded at %0.6f ns, not one clock before its sampling at %0.6f ns",
                sent.name,
                sent.sfd_time,
                loop.rx_sfd[k])
        ));
        delay = seen.sfd_time - loop.tx_launch[k];
        void'(lq_tb_log::check(
            delay > GMII_NS * 0.9998 && delay < GMII_NS * 1.0002,
            tx.name,
            $sformatf(
                "%s: SFD recorded %0.6f ns after launch", sent.name, delay)
        ));
        void'(lq_tb_log::check(
            k == 0 || sent.gap_before >= 12,
            rx.name,
            $sformatf(
                "%s: gap of %0d", sent.name, sent.gap_before)
        ));
      end
      if (faults)
        void'(lq_tb_log::check(
            planted >= fault_frames.size() / 2,
            rx.name,
            $sformatf(
                "only %0d faults planted", planted)
        ));
      lq_tb_log::note(rx.name, $sformatf(
                      "%0d frames, %0d flagged faults", tx.frames.size(), tx.error_count));
      done++;
    end
  end

  // ==========================================================================
  // XGMII ports
  // ==========================================================================
  for (genvar port = 0; port < XGMII_PORTS; port++) begin : xgmii
    logic rx_clk;
    logic tx_free_clk;
    logic tx_clk;

    lq_clock_gen #(
        .PERIOD_NS(XGMII_NS),
        .SEED     (200 + 2 * port),
        .DRIFT    (1 + port % 2)
    ) rx_clock (
        .clk(rx_clk)
    );

    lq_clock_gen #(
        .PERIOD_NS(XGMII_NS),
        .SEED     (201 + 2 * port),
        .DRIFT    (2 - port % 2)
    ) tx_clock (
        .clk(tx_free_clk)
    );

    assign tx_clk = faults ? rx_clk : tx_free_clk;

    lq_xgmii_if rx_if (
        .clk  (rx_clk),
        .rst_n(rst_n)
    );

    lq_xgmii_if tx_if (
        .clk  (tx_clk),
        .rst_n(rst_n)
    );

    tb_xgmii_loop loop (
        .rx_clk (rx_clk),
        .rx_data(rx_if.data),
        .rx_ctrl(rx_if.ctrl),
        .tx_clk (tx_clk),
        .tx_data(tx_if.data),
        .tx_ctrl(tx_if.ctrl)
    );

    tb_clock_check #(.PERIOD_NS(XGMII_NS)) rx_check (.clk(rx_clk));
    tb_clock_check #(.PERIOD_NS(XGMII_NS)) tx_check (.clk(tx_free_clk));

    initial begin
      lq_xgmii_rx_phy rx;
      lq_xgmii_tx_phy tx;
      lq_frame        frames      [$];
      automatic int   deficit = 0;
      automatic int   planted = 0;
      automatic int   gap_sum = 0;
      wait (ready);
      rx = new($sformatf("xgmii_rx%0d", port), rx_if, 8 + port);
      tx = new($sformatf("xgmii_tx%0d", port), tx_if, 8 + port);
      tx.quiet = faults;
      rx.start_mode = faults ? START_LANE0 : (port == 0 ? START_DIC : (port == 1 ? START_RANDOM : START_LANE4));
      fork
        rx.run();
        tx.run();
      join_none

      if (faults) begin
        fault_list(frames, 1);
      end else begin
        repeat (PASSES) foreach (clean_frames[k]) frames.push_back(clean_frames[k].copy());
      end
      wait (rst_n === 1'b1);
      repeat (3 + 5 * port) @(posedge rx_clk);
      foreach (frames[k]) rx.post(frames[k]);
      rx.wait_idle();
      for (
          int wait_cycles = 0;
          wait_cycles < 4000 && tx.frames.size() < rx.frames.size();
          wait_cycles++
      )
      @(posedge tx_clk);
      repeat (40) @(posedge tx_clk);

      void'(lq_tb_log::check(
          tx.frames.size() == rx.frames.size(),
          rx.name,
          $sformatf(
              "%0d frames sent, %0d checked", rx.frames.size(), tx.frames.size())
      ));
      void'(lq_tb_log::check(loop.underruns == 0, rx.name, "loopback underrun"));
      foreach (rx.frames[k]) begin
        automatic lq_frame sent = rx.frames[k];
        lq_frame seen;
        realtime delay;
        if (k >= tx.frames.size()) break;
        seen = tx.frames[k];
        if (faults) begin
          void'(lq_tb_log::check(
              k == 0 || sent.gap_before == seen.gap_before,
              rx.name,
              $sformatf(
                  "%s: gap %0d sent, %0d checked", sent.name, sent.gap_before, seen.gap_before)
          ));
          expect_flags(sent, seen, 1, deficit, planted);
          continue;
        end
        void'(lq_tb_log::check(
            seen.same_data(
                sent
            ),
            rx.name,
            $sformatf(
                "%s: data differs from byte %0d", sent.name, seen.first_difference(sent))
        ));
        void'(lq_tb_log::check(
            k < loop.rx_sfd_edge.size()
                && sent.sfd_edge > loop.rx_sfd_edge[k] - XGMII_NS * 1.0002 - 0.001
                && sent.sfd_edge < loop.rx_sfd_edge[k] - XGMII_NS * 0.9998 + 0.001
                && sent.sfd_lane == loop.rx_sfd_lane[k],
            rx.name,
            $sformatf(
                "%s: SFD recorded at %0.6f ns lane %0d, not one clock before its sampling at %0.6f ns lane %0d",
                sent.name,
                sent.sfd_edge,
                sent.sfd_lane,
                loop.rx_sfd_edge[k],
                loop.rx_sfd_lane[k])
        ));
        void'(lq_tb_log::check(
            sent.sfd_time == sent.sfd_edge + 0.8 * sent.sfd_lane
                               && (sent.sfd_lane == 3 || (sent.sfd_lane == 7 && rx.start_mode != START_LANE4)),
            rx.name,
            $sformatf(
                "%s: SFD instant %0.6f ns in lane %0d", sent.name, sent.sfd_time, sent.sfd_lane)
        ));
        delay = seen.sfd_time - loop.tx_launch[k] - 0.8 * loop.tx_lane[k];
        void'(lq_tb_log::check(
            delay > XGMII_NS * 0.9998 && delay < XGMII_NS * 1.0002
                               && seen.sfd_lane == loop.tx_lane[k],
            tx.name,
            $sformatf(
                "%s: SFD recorded %0.6f ns after launch in lane %0d, launched in %0d",
                sent.name,
                delay,
                seen.sfd_lane,
                loop.tx_lane[k])
        ));
        if (k > 0) gap_sum += sent.gap_before;
        if (k > 0 && rx.start_mode == START_DIC)
          void'(lq_tb_log::check(
              sent.gap_before >= 9 && sent.gap_before <= 15,
              rx.name,
              $sformatf(
                  "%s: gap of %0d", sent.name, sent.gap_before)
          ));
      end
      if (faults)
        void'(lq_tb_log::check(
            planted >= fault_frames.size() / 2,
            rx.name,
            $sformatf(
                "only %0d faults planted", planted)
        ));
      else if (rx.start_mode == START_DIC)
        void'(lq_tb_log::check(
            gap_sum >= 12 * (rx.frames.size() - 1) - 3,
            rx.name,
            $sformatf(
                "gaps average %0.3f bytes", real'(gap_sum) / (rx.frames.size() - 1))
        ));
      lq_tb_log::note(rx.name, $sformatf(
                      "%0d frames, %0d flagged faults, %0d idle words inserted",
                      tx.frames.size(),
                      tx.error_count,
                      loop.inserted
                      ));
      done++;
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    automatic string test = "clean";
    automatic string clean_files[3] = '{"frames_sizes.txt", "frames_kinds.txt", "frames_ptp.txt"};
    string sizes_path;
    string root;
    int status;
    void'($value$plusargs("lq_test=%s", test));
    faults = test == "faults";
    if (!$value$plusargs("lq_out=%s", pcap_path)) pcap_path = ".";
    if (!faults) void'($system({"mkdir -p ", pcap_path}));
    pcap_path = {pcap_path, "/tbinfra_gmii0.pcap"};
    rst_n = 1'b0;
    sizes_path = lq_case_file::find(clean_files[0]);
    foreach (clean_files[i])
    void'(lq_case_file::load(lq_case_file::find(clean_files[i]), clean_frames));
    void'(lq_case_file::load(lq_case_file::find("frames_errors.txt"), fault_frames));
    void'(lq_tb_log::check(
        clean_frames.size() >= 50 && fault_frames.size() >= 20,
        "cases",
        $sformatf(
            "%0d clean and %0d faulty frames loaded", clean_frames.size(), fault_frames.size())
    ));
    ready = 1;
    #100;
    rst_n = 1'b1;
    wait (done == GMII_PORTS + XGMII_PORTS);

    gmii[0].rx_check.report("gmii0 rx clock");
    gmii[0].tx_check.report("gmii0 tx clock");
    gmii[1].rx_check.report("gmii1 rx clock");
    gmii[1].tx_check.report("gmii1 tx clock");
    xgmii[0].rx_check.report("xgmii0 rx clock");
    xgmii[0].tx_check.report("xgmii0 tx clock");
    xgmii[1].rx_check.report("xgmii1 rx clock");
    xgmii[1].tx_check.report("xgmii1 tx clock");
    xgmii[2].rx_check.report("xgmii2 rx clock");
    xgmii[2].tx_check.report("xgmii2 tx clock");

    // egress capture decoded by tshark
    if (!faults) begin
      automatic string suffix = "dv/tests/cases/frames_sizes.txt";
      string command;
      root    = sizes_path.substr(0, sizes_path.len() - suffix.len() - 1);
      command = {"python3 ", root, "dv/scripts/check_pcap.py ", pcap_path};
      repeat (PASSES)
      foreach (clean_files[i]) command = {command, " ", root, "dv/tests/cases/", clean_files[i]};
      status = $system(command);
      void'(lq_tb_log::check(
          status == 0, "check_pcap", $sformatf("capture check exit status %0d", status)
      ));
    end
    lq_tb_log::finish();
  end
endmodule
