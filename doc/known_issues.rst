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

The features and flow steps below are required but not built or not
complete.

.. list-table:: Features not built
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - Formal proofs
     - ``make formal`` proves the pulse crossing (``lq_sync_toggle``)
       unbounded and checks the dual-clock FIFO (``lq_async_fifo``) only to
       a depth of 40 steps at a hold of 7 cycles and a clock ratio of 1. The
       unbounded FIFO proofs were undecided after 20 to 25 minutes. No proof
       covers the descriptor free list (its harness was undecided after 15
       minutes), the chunk free list, the queue lists or the gate walker.
       The proofs treat each synchronizer as an exact delay.
   * - Line and branch coverage
     - ``make coverage`` exists and fails. The unit tests alone reach 96.8 %
       of lines and 97.0 % of branches of ``rtl/``, with ``rtl/tsel`` at
       88.8 % and 83.6 % and ``rtl/egr`` branches at 89.3 %, but
       ``lq_egr.v`` gets no points without the whole-switch tests, and the
       whole-switch coverage model was not built to its end. The tests do not
       print the cover points of the test plan, so none is counted.
       Continuous integration does not run the target.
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
   * - Latency, 10G to 1G
     - Missed after two attempts. The limit is 120 core cycles from last
       ingress byte to egress SFD. ``top_latency_pairs_b_sim`` (``make
       test-long``, twelve frames per pair and size) measures 121.9 for 10G
       to 1G (four of 48 such frames over the limit) and at most 118.6 for
       every other pair kind. ``top_latency_sim`` (104.6, 1G to 1G over all
       42 calendar phases), ``top_latency_short_sim`` (at most 115.3) and
       ``top_latency_pairs_sim`` (at most 117.7) pass. The worst frames wait
       up to 46 cycles for the 1G port's read slot, and the XGMII receive
       path takes 10.5 to 13.4 cycles against 10 in the budget.
   * - ``top_sched_far_sim``
     - The change requested 3 s ahead takes effect at its time, class 7
       frames leave in the new list's windows and after the 2.2 s closed
       entry, and 35,428 polled gate states agree with the model. One held
       launch leaves 102.0 ns after window open against 93.5 ns within one
       port clock, and the check still counts as an error a best-effort frame
       chosen before a time set that starts 2.3 us after it while the gates
       are closed for the restart, which section 11.3 of the interface
       specification allows. Runs about 5 processor-minutes, in ``make
       test-long``.
   * - Timestamp accuracy, long run
     - ``top_time_accuracy_sim`` (``make test``) passes: every stamp kind lies
       within -1.7 and +2.3 ns of the true SFD instant, means +0.15 to +0.41
       ns. The compensation reset values (24, 8, 21 and 8 ns) are 2 ns below
       the latencies measured through the design, because stamps taken with
       the structural values came out about 2 ns early in both directions.
       The offset is probably the edge at which a time set takes effect
       (section 16) and is not located. ``top_time_accuracy_long_sim``
       (10,010 frames) has not been run since.
   * - ``top_time_slew_long_sim``
     - Not run whole with 200 stamps per mean. Its +3 ns slew alone passes
       with moves of -0.04 ns (1G) and -0.15 ns (10G) and a standard error of
       0.09 ns. The -2 ns slew is undecided.
   * - Credit shaper expiry
     - The expiry of an idle shaper (2^30 ns) and the 2^32 ns count wrap
       cannot be reached at the top level. The reference model ignores the
       expiry sweep, as section 13.5 of the interface specification allows,
       and only the unit testbench covers expiry and the wrap.
   * - Synthesis timing of the core clock
     - Missed after two pipelining passes. ``make synth`` (default build)
       gives a worst setup slack of -287.2 ps on the core clock by static
       timing of the netlist before buffering, with a total of -72,294 ps
       over 841 endpoints (-271.7 ps and -126,813 ps over more than 1,000
       endpoints on the design before the second pass). The synthesis tool's
       own layout estimate misses by 135 ps. The worst paths are the window
       room of ``lq_tsel_queue``, and ``w_end``, ``wire_free`` and the start
       time of ``lq_tsel_port`` and ``lq_egr_port``. Paths of up to about
       140 ps remain in the time base, gate walker, shaper and stream gate
       sweep. Synthesis folds carry-select adders written in the RTL back
       into one ripple chain, so the remaining wide adds need splitting
       across cycles. Port clocks have over 2 ns of slack. The last three
       timing commits, the later merges and the reduced build were not
       synthesized.
   * - Continuous integration time
     - Missed after two attempts. The aim is ten minutes for ``make lint
       test elab``. A run of ``.ci/run`` on a fresh clone took 2,920 s for it,
       with the Verilator models built in 1,662 s beside the simulator tests,
       while other simulations shared the machine (2,068 s for the whole
       ``.ci/run`` on an idle machine before this round of tests and
       runner changes). The suite holds 170 tests, 73 of them whole-switch
       runs on the simulator of 1.5 to 6 processor-minutes each, about 140
       processor-minutes in all, so eight cores cannot meet the aim without
       removing work. The simulator's compiled mode was tried and rejected,
       because it runs in two states, so the testbench's unknown-value
       checks could never fire, and it ran slower. Tests of more than a
       thousand frames that could move to ``make test-long`` are
       ``top_line_rate_sim``, ``top_short_gap_xgmii_sim``,
       ``top_overflow_xgmii_sim``, ``top_psfp_meter_b2b_sim`` and
       ``top_dr13_expiry_sim``.
   * - Long runs
     - Of ``dv/tests_long.list``, ``top_latency_pairs_sim``,
       ``top_dr13_expiry_long_sim`` and ``top_reset_gmii_tx_sim`` were run
       and pass, and ``top_sched_far_sim`` and ``top_latency_pairs_b_sim``
       were run and fail as above. The others were not run, among them the 1 ms 10G
       line-rate run of review case DR-12, the 520 us ppm runs of DR-5, the
       10,000-frame timestamp run, the full frame-size sweeps, the idle meter
       of ``top_psfp_meter_idle_sim`` (about 31 ms) and the whole-switch
       tests on Verilator.
   * - Mutants
     - Of the 30 mutants of ``dv/mutants/mutants.tsv`` (``make mutants``), 25
       are killed by their tests and M18 and M20 are proven equal to the
       design. M24 and M34 are waived in ``dv/mutants/waivers.tsv``, each on
       an argument that is not proven. M31 (the gap reload at a cut-off 1G
       frame) survives with no killing test or proof: after a short core
       reset the next frame leaves 17 to 19 idle bytes after the cut with or
       without the mutant, and a miter of every port output was undecided
       after 600 s.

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
   * - Latency under load
     - Every latency figure is taken with the switch otherwise idle. No test
       measures latency with aligned arrivals on other ports. The XGMII
       receive path takes 10.5 to 13.4 core cycles from last byte to last
       word against 10 in the budget, and the stage figures of the design
       document's probe table predate the 10-cycle commit.
   * - Host receive pacing
     - ``s_axis_tready`` falls for about three cycles after every 32-byte
       chunk, so that no beat waits in the register slice for the host
       port's write slot. The host port then accepts about 12 Gb/s.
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
     - The model lets every frame that selection may already have taken be
       lost whole at a transmit reset and gives the abort counters ranges.
       The race of section 11.5 (a frame whose FCS left in the last three
       cycles counted in ``TX_ABORT``) is not modelled, and the tests cut
       frames mid-frame, so it does not arise.
   * - Reference model, admission
     - Frames dropped at commit for receive status, maximum SDU or meter are
       not charged in the model's shared occupancy, although section 8.3
       charges them while they are written. Dropped chunks count in it until
       the buffer reads idle, so admissions near a full pool after drops are
       left free.
   * - Reference model, shaper
     - A frame within about 0.9 us of its arrival is bounded only by that
       arrival. Frames after a wait for the wire or a gate get windows wider
       by ``LQ_TSEL_LEAD`` plus one longest frame. A frame that meets an
       enable change is not checked, a departure cut off at transmit turns
       off the latest-SFD check of its queue, time-step discards are not
       given to the shaper model, and the host port is not checked.
   * - Credit shaper departure instant
     - The shaper charges a frame at its dequeue, not at its start on the
       wire (section 13.9 of the interface specification), so a frame held
       for its window or waiting for the wire can be followed by the next
       frame of its class closer than L x Tp at the pins, by up to
       ``LQ_TSEL_LEAD`` plus one frame's occupancy. The pin figures of
       section 13.6 are derived from the presentation budget and the fixed
       latency, not measured.
   * - Timestamp compensation
     - The compensation reset values are calibrated against the testbench
       (2 ns below the measured latencies), not derived from the structure
       alone, because an offset of about 2 ns between the time base and the
       model is not located.
   * - Receive reset
     - A receive reset within about 13 ns after the SFD is sampled can clear
       the SFD toggle before the core sees it, and that frame is lost without
       RX_ABORT. A receive reset clears the receive FIFO, so a frame already
       whole in it (within about 40 ns of its end) is lost and counted as
       RX_ABORT, against section 3's rule that frames already received are
       not affected.
   * - GMII transmit start
     - The GMII transmitter starts a frame on its first word. A frame whose
       outer tag the egress removes has three words queued at the SFD, and
       its fourth arrives with chunk 1, about 40 cycles before it is due
       (``a_tx_chunk0_by_sfd``, ``a_tx_word_ahead``). The XGMII transmitter
       still keeps early launches in one flag, the hazard that lost a launch
       on GMII, and no test has shown it.
   * - Frames longer than every window
     - A frame whose wire occupancy is longer than every window of its class
       is never eligible and blocks its queue for good, with no drop reason
       or counter. The specification has no per-queue maximum SDU or
       transmission overrun count of IEEE 802.1Q, and the reference model
       does not predict the block. ``top_sched_launch_sim`` keeps the frames
       into its port 1 at 760 bytes or less for this reason, because its
       6,500 ns best-effort window holds at most 788 bytes.
   * - MAC transmit and core_ready
     - The transmit side of lq_mac does not use ``core_ready``, although the
       unit ports document gives it as the condition for taking frames. No
       test checks it.
   * - 1G presentation
     - A held 1G frame chosen just past the latest presentation time can
       leave up to about a port clock late.
   * - XGMII gap check
     - The gap check of ``mac_traffic_*`` takes the mean of gaps under 16
       bytes, so it passes or fails with the traffic pattern although the
       transmitter follows the deficit idle count. It should check each run
       of back-to-back frames as a sum.
   * - Testbench
     - ``lq_top_tests_psfp.svh`` defines its own ``sched_now`` and
       ``wait_sched``, which replace the scheduling tests' versions for any
       test written in ``lq_top_tests``. A new test must call ``super.`` to
       reach the scheduling versions.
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
       left unused by their owners. The copies of one frame are released
       together only when they are offered together, so copies that expire
       at different times cost one walk each, and the shared occupancy and
       queue charges include unwalked chunks until the walker catches up, as
       section 8.1 allows.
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
       The message model now has 1,759,156 states and can pass the 300 s
       limit of ``make model`` on a loaded machine.
   * - Names
     - Abbreviated names remain in the stream table stage of lq_parse and the
       read and write stages of ``lq_fwd_mact``.
