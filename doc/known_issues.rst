==========================
Lacquer-TSN known issues
==========================

1 Status
========

This is the one list of failing tests, missed targets, features not yet
built and weaknesses found by review, by tests or by reasoning. Each line
gives the reason. A release needs every feature and no known data corruption
or hang, so the block is not releasable while section 3 holds a design
fault. The failing tests stay in ``dv/tests.list`` and are named in
``dv/known_fail.list``, which keeps them from failing continuous integration.

2 Features not built
====================

The features and flow steps below are required but not built.

.. list-table:: Features not built
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - Formal proofs
     - The ``formal`` target fails when run. No SymbiYosys property of the
       invariants (chunks freed once per reference, gates, queue order,
       exclusive slot ownership) exists yet.
   * - Line and branch coverage
     - The ``coverage`` target fails when run. No coverage figure exists.
   * - Layout
     - ``make pnr`` does not exist, so no routed netlist, hold timing,
       equivalence proof of a netlist or gate-level simulation exists.

3 Failing tests and missed targets
==================================

The tests and targets below fail or were not measured. Each failing test is
in ``dv/known_fail.list``.

.. list-table:: Failing tests and missed targets
   :header-rows: 1
   :widths: 30 70

   * - Test or target
     - State
   * - ``top_dr13_expiry_sim``
     - After 5,304 multicast copies of uplink frames expire behind closed
       gates, every chunk is free again but ``LQ_BUF_SHARED_USED`` reads
       1,738 and ``LQ_BUF_Q_CHUNKS`` of the six queues read 176 to 194. The
       charges of copies removed by the residence bound are not all given
       back, so the shared pool shrinks with every such burst. Design fault,
       not yet located. Review case DR-13 is open.
   * - ``top_dr3_shared_sim``
     - With the shared pool nearly full, one 1,518-byte best-effort frame
       that the reference model counts as admitted is dropped, and the copy
       refusal counts differ from the model's ranges. The reserved class
       loses no frame. Not yet analysed whether the design or the model is
       wrong.
   * - ``top_load_host_order_sim``
     - Host frames sharing class 0 of an uplink with uplink frames leave
       after an uplink frame whose last byte arrived more than 24 cycles
       later, against the order of the interface specification, section 9.3.
       The specification does not yet say whether a host frame's arrival is
       its last accepted beat or its commit.
   * - ``top_overflow_xgmii_sim``
     - XGMII frames with a receive gap below 5 bytes (every second start in
       the word of the previous terminate) are lost and counted in no RMON
       or drop counter. The specification gives no minimum XGMII receive gap.
       Gaps of 5 to 11 bytes lose nothing (``top_short_gap_xgmii_sim``).
   * - ``top_host_held_2s_sim``
     - From a random two-state start the buffer's counter RAM is enabled with
       an address past its depth at the first core clock edge while the core
       reset is asserted. ``s_axis_tready`` stays low in reset.
   * - Latency, 10G and host ingress
     - The limit is 120 core cycles from last ingress byte to egress SFD.
       ``top_latency_short_sim`` (``make test``) measures 124.9 for 10G to
       1G, and ``top_latency_pairs_sim`` (``make test-long``) 142.1 and 157.4
       for 1,522-byte host frames to 1G and 10G. The excess lies in the XGMII
       receive path (about 17 cycles against 10), the GMII transmitter, which
       waits for four words before it starts an unheld frame (about 8
       cycles), and the host receive path (the last beat is taken about 39
       cycles before the write engine has the last word). 1G to 1G measures
       112.6 (``top_latency_sim``). No test measures latency under load.
   * - Launch latency of held frames
     - Held frames start their SFD 4 to 10 ns later than the fixed launch
       latency of the interface specification, section 12.3 (1G 93.3 to
       102.7 ns, 10G 45.6 to 52.3 ns after window open at the testbench's
       sampling edge), each port kind within one port clock of its own
       mean. ``top_sched_launch_sim``, ``top_sched_change_sim``,
       ``top_sched_step_sim`` and the two ppm runs fail on this alone. The
       specification names the driving edge in section 12.3 and the pins in
       section 12.1, and which instant the targets refer to is not settled.
   * - ``top_sched_far_sim``
     - After a list change requested 3 s ahead took effect, no class 7 frame
       left in the new list's class 7 windows. Not analysed. The test runs
       past the 40-minute wall-clock limit of the runner, so it is in
       ``make test-long``.
   * - Timestamp accuracy
     - ``top_time_accuracy_sim`` and ``top_time_accuracy_long_sim`` (10,010
       frames, ``make test-long``): every kind lies 1.7 to 2.3 ns early on
       average and about one stamp in ten more than 3 ns early (worst 4.25 ns,
       10G receive) against ±3 ns. The spread, at most 4.0 ns, would fit once
       the compensation reset values are centred. The edge at which a time
       set takes effect (section 16) and the receive edge of section 12.1
       are not settled.
   * - Receive reset early in a frame
     - A GMII receive reset within about the first 340 ns of a frame loses it
       without the RX_ABORT drop that section 3 requires
       (``top_reset_gmii_rx_sim``, ``top_time_pairing_sim``). Later resets
       and XGMII resets are counted. Every stamp pairs with its own frame.
   * - Interrupts
     - PPS is set after the core reset although the seconds count has not
       advanced, and ``LQ_IRQ_MASK`` bits 15 to 13 hold written ones where
       only 13 causes are defined (``top_regs_map_sim``,
       ``top_regs_map_reduced_sim``).
   * - ``mac_traffic_b_vlt``
     - XGMII port 8 leaves a mean gap of 10.64 bytes over 11 back-to-back
       frames against at least 11.5 (seed 42). The design before the
       transmit-disable and transmit counter changes of the MAC passes the
       same test. Not yet analysed.
   * - ``top_reset_gmii_tx_sim``
     - After a transmit reset cuts a frame, the next frame for the port is
       lost with it, which the specification allows, but the reference model
       is told only of the cut frame and still expects the next one. The
       model, not the design, is short. The test runs past 17 minutes, so it
       is in ``make test-long``.
   * - ``top_time_slew_long_sim``
     - A slew of +3 ns leaves the mean 10G stamp 0.51 ns off the model
       against the 0.5 ns the test allows. Twenty stamps per mean leave about
       0.2 ns of noise, so the test needs a larger sample to decide.
   * - Credit shaper at the top level
     - No top-level test and no model prediction of departures behind the
       shaper. Section 13 of the specification does not give the frame
       length, the departure instant, the level units or the count width
       that a model needs.
   * - Synthesis timing of the core clock
     - ``make synth`` (default build) gives a worst setup slack of -382 ps
       on the core clock by static timing of the netlist before buffering,
       in the time base seconds counter, the gate walker's cycle and offset
       stages, the shaper's length products and bucket sizes, the meter's
       coupling credit and the stream gate sweep. The synthesis tool's own
       layout estimate, which buffers wide nets, meets the clock with 32 ps
       to spare. Every port clock has over 2 ns of slack. One pipelining
       pass (the shaper's wait stage, -410 ps before) has been made. The
       reduced build was not synthesized.
   * - Continuous integration time
     - The aim is ten minutes for ``make lint test elab``. The suite needs
       about 81 processor-minutes before the tests added with the stream
       gates, meters, scheduled traffic, full load and registers, and most
       top-level tests take several minutes each. The whole-switch
       Verilator tests run only in ``make test-long``, so continuous
       integration runs the top-level testbench on the simulator alone.
   * - Long runs
     - None of the runs of ``dv/tests_long.list`` has been run, among them
       the 10,000-frame timestamp run, the full frame-size sweep on every
       port and the idle meter of ``top_psfp_meter_idle_sim`` (about 31 ms
       of simulated time).
   * - Mutants
     - Of the 30 mutants of ``dv/mutants/mutants.tsv`` (``make mutants``), 24
       are killed. M18, M31 and M34 are argued equivalent in
       ``dv/mutants/known_survivors.tsv`` without a proof, and no test kills
       M20, M23 and M24. The requirement allows at most two waived.

4 Weaknesses
============

The weaknesses below were found by review, by the unit designers, by the
verifiers or by reasoning.

.. list-table:: Weaknesses
   :header-rows: 1
   :widths: 30 70

   * - Area
     - Weakness
   * - Gate look-ahead
     - The launch target holds after a closed gap down to 1 ns only while
       every window and closed gap of the port's list lasts at least 80 ns.
       The 80 ns figure is reasoned, not measured.
   * - Gate change
     - A change time earlier than the end of the scanned range (up to
       32,768 ns plus two or three entries ahead), or earlier than now plus
       8,192 ns, is taken as that point, while the specification takes a past
       change time as now. A request that replaces a pending one after the
       walker has finished the cycle it cut for the old one, or has emitted
       its extension, leaves that cycle cut or extended.
   * - Presentation time
     - A head received less than 8 ns per byte plus 384 ns ago is planned with
       the longest chunk-write wait, and a window that opens between the
       earliest and latest presentation time makes its queue wait, by up to
       about 140 ns on 1G or host ports and 290 ns on 10G ports, after which
       the frame leaves unheld. The latest presentation time assumes an idle
       read engine, so a held frame chosen while a long frame is still being
       read may launch late.
   * - Commit latency
     - Last word to enqueue takes 11 cycles against 10 in the budget for 10G
       and host ingress. Selection and egress were shortened by 7 cycles.
   * - Stream gates, short entries
     - An entry shorter than 1 us makes the state that frames within 2 us of
       it find free (interface specification, section 7.3). Two consecutive
       short entries can leave the sweep behind until the gate's next
       restart.
   * - Stream gates, restart and change
     - After a time step every stream gate with a list stays closed for at
       least 65,536 ns, against 8,192 ns for the port gates. A change takes
       effect no earlier than its request plus 65,536 ns plus two cycles of
       the old list.
   * - Filter counters
     - No count is lost while at most 32 + n/2 filtered commits arrive in any
       n cycles, which is asserted. Every commit pattern of the switch meets
       it, but a sustained one filtered commit per cycle would not.
   * - Flow meter state
     - The arrival times, flags and counters of the 256 meters are about
       50,000 flops in flop arrays outside the RAM wrapper, because each
       metered commit reads and writes them in one cycle and the wrapper has
       no one-read-one-write variant.
   * - Reference model, meters and stream gates
     - Where frames of one meter from two ports end within 300 ns of each
       other, the model leaves most single colours free, so the back-to-back
       test relies on exact counts on drained buckets. The class at a
       boundary between two open stream gate entries with different internal
       priority values is not predicted, and the tests avoid such
       boundaries. Stream gate outcomes within about 300 ns of a segment
       boundary after a time set are free.
   * - Reference model, transmit reset
     - Frames lost whole in the transmit FIFO at a transmit reset are not
       visible at the pins, so the model is not told of them. Tests of a
       transmit reset send frames long enough that none waits whole.
   * - Runt flood
     - The header FIFOs of lq_parse cannot overflow, because the write
       engines' frame queues bound them, and the MAC now drops runts of 36
       bytes or less. ``top_runt_flood_sim`` also passes on the design
       before that change, so no test shows the header-load gain.
   * - Transmit counters
     - A frame whose end report is still in the clock crossing at a transmit
       reset is counted in ``TX_ABORT`` (interface specification, section
       11.5).
   * - Discard walker
     - One frame at a time, at most one chunk every second cycle, in slots
       left unused by their owners.
   * - Residence removal
     - One removal per port per cycle and at most one per queue every third
       cycle. The discard list of a port is a stack, so removed copies of one
       port are released in no fixed order.
   * - Clock crossings
     - Metastability is not simulated, and one planted fault in the FIFO's
       read-valid mask was not caught by its test. The crossing scheme assumes
       neither clock is more than three times faster than the other. The
       constraints treat every pair of clocks as asynchronous, so the skew
       between the bits of a gray-coded pointer is not constrained.
   * - Protocol models
     - The Murphi models were cut to one sending write engine (message model)
       and three chunks and one writer (pipeline model), and liveness from
       every state is not checked. Two planted faults were not caught there.
   * - Names
     - Abbreviated names remain in ``lq_mac_gmii_tx``, ``lq_mac_xgmii_rx``,
       ``lq_mac_rmon``, ``lq_mac_port``, the stream table stage of lq_parse
       and the read and write stages of ``lq_fwd_mact``.
