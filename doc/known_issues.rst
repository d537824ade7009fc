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
     - ``make formal`` proves unbounded the pulse crossing
       (``lq_sync_toggle``), the descriptor free list (``lq_oq_free``, 8
       descriptors) and the chunk free list (``lq_buf_free``, 8 chunks, copy
       counts up to 3). It checks the chunk free list at 16 chunks to 16
       cycles, the queue lists (``lq_oq_port``, 4 descriptors, two classes) to
       8 cycles and the dual-clock FIFO (``lq_async_fifo``) to 40 steps at a
       hold of 7 cycles and a clock ratio of 1. The unbounded FIFO proof is
       undecided with pdr and with k-induction at depth 24, and the FIFO's
       receive drain (``KEEP`` set) has no proof, because the harness builds
       it with ``KEEP`` clear. No proof covers the gate walker.
       ``lq_buf_free`` has no size parameter, so its proof supplies its own
       size include. The proofs treat each synchronizer as an exact delay.
   * - Line and branch coverage
     - ``make coverage`` exists, and no whole run of it has ended, so the 90 %
       target is not shown. The whole-switch coverage model now builds (at
       ``-O0``, about 12 minutes with four jobs on the loaded development
       machine). Two partial merges gave 87.3 % of lines and 89.5 % of
       branches (18 runs) and 91.0 % and 93.8 % (36 runs, with unit data of
       ``rtl/gate`` and ``rtl/mac`` missing because tests were rerun while it
       was taken), with ``rtl/tsel`` at 90.3 % and 89.3 % and ``rtl/egr`` at
       92.3 % and 92.8 % there. ``top_dr4_race_sim`` and
       ``top_sched_launch_sim`` exceed the runner's 2,400 s on the coverage
       model, and ``top_sched_step_sim`` fails there (three held launches on
       port 8 at 48.9 ns against 42.3 ns within one port clock) while it
       passes on the simulator. The cover points of the test plan are printed
       and counted: 44 of 45 were reached, and ``stamp_in_step_window`` was
       missed because ``time_step`` put no stamp inside a command window.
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
   * - Chunks after the long load corner
     - ``top_load_corner_long_sim`` (seven GMII ports sending multicast at
       line rate to port 7, ``LQ_BUF_DT_SHIFT`` = -4, 400 us) ends with
       ``LQ_BUF_FREE`` at 16,313 instead of the idle 16,362, read at least 60
       us after the last frame left. Whether a frame stays queued or 49 chunks
       are lost is not known. This may be data loss in the buffer. The run
       also counts 568 THRESH drops against 423 that the model predicts as
       sure, the rest being free. The run was made before the write-back queue
       of the chunk free list was enlarged.
   * - Uplink rate under full load
     - ``top_load_sweep_full_sim`` (1.89 ms on the uplinks) sends 9.9984 Gb/s
       on port 9 against 9.9985 Gb/s (port 8 9.9997 passes). Each of its 13
       gaps of 22 to 88 bytes comes just before a short class 1 host frame
       whose last beat was taken about 300 ns earlier, while a class 0 frame
       had waited over 5 us: the egress holds the wire for a head that cannot
       yet be presented, which section 11.1 of the interface specification
       allows. The rule of selection or the specification's line-rate
       statement must change. ``top_load_mix_long_sim`` fails its rate check
       too (lowest 9.7835 Gb/s) mostly because of its stimulus, which offers
       each uplink only about 0.7 % over line rate, so its queue drains within
       a 150 us round. That test is not yet fixed.
   * - ``top_qsdu_reduced_sim``
     - Every queue maximum SDU count and drop passes, but two held 600-byte
       class 7 frames on port 9 leave 49.2 ns after their window opens against
       42.3 ns within one port clock, each behind a best-effort frame of up to
       1,500 bytes, as in the presentation time weakness. The default build's
       run passes.
   * - Timestamp accuracy, long run
     - ``top_time_accuracy_sim`` (``make test``) passes: with a set taken as
       of its command's write cycle (section 16) and the compensation reset
       values at the mean structural latencies (27, 23, 11 and 11 ns), every
       stamp kind lies within -2.47 and +1.96 ns of the true SFD instant,
       means -0.78 to +0.45 ns. ``top_time_accuracy_long_sim`` (10,010 frames)
       has not been run since these changes. Event stamps lie within -1.75 and
       +1.90 ns of their edges (``top_time_events_sim``).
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
     - Missed after two pipelining passes. ``make synth`` on the tree before
       the queue maximum SDU, the receive drain and the aging change gives a
       worst setup slack on the core clock of -240.7 ps (total -65,991 ps) for
       the default build and -397.1 ps (total -72,267 ps) for the reduced
       build, by static timing of the netlist before buffering. The worst
       paths are the window room (``w3_room``) of ``lq_tsel_queue``, the wire-
       free time of ``lq_tsel_port`` (the worst path of the reduced build),
       the shaper's over-limit flag, the charge rooms of ``lq_buf_charge`` and
       the start time of ``lq_egr_port``. Synthesis folds carry-select adders
       written in the RTL back into one ripple chain, so the remaining wide
       adds need splitting across cycles. Port clocks have over 1.9 ns of
       slack. The changes of the last merges were not synthesized.
   * - Continuous integration time
     - Missed after two attempts. The aim is ten minutes for ``make lint test
       elab`` and half an hour for the whole of ``.ci/run``. A run of
       ``.ci/run`` on a fresh clone of the landed tree, before its last test-
       side changes (a reference model fix and a new unit test, which settle
       its two failures), took 2,290 s for ``make lint test elab`` (the models
       built in 839 s beside the simulator tests), 274 s for ``make mutants``
       and 105 s for ``make formal``, with few other jobs on the machine. The
       suite holds 183 tests, 74 of them whole-switch runs on the simulator of
       1 to 7 processor-minutes each, so eight cores cannot meet the aim
       without removing work. The six whole-switch runs of more than a
       thousand frames were moved to ``make test-long``. The simulator's
       compiled mode was tried and rejected, because it runs in two states, so
       the testbench's unknown-value checks could never fire, and it ran
       slower. ``make coverage`` is not yet a step.
   * - Long runs
     - Of ``dv/tests_long.list``, ``top_sched_ppm_slow_long_sim`` (2.44 ms at
       -100 ppm, review case DR-5), ``top_sched_far_sim``,
       ``top_latency_pairs_sim``, ``top_dr13_expiry_long_sim``,
       ``top_reset_gmii_tx_sim`` and ``top_v3_aging_race_sim`` (before the
       smallest aging step became 16) pass. ``top_load_sweep_full_sim``,
       ``top_load_mix_long_sim``, ``top_load_corner_long_sim``,
       ``top_latency_pairs_b_sim`` and ``top_qsdu_reduced_sim`` fail as listed
       below. ``top_sched_line_10g_long_sim`` (the 1 ms run of DR-12) was
       stopped unfinished after 2,364 s of processor time. Not run:
       ``top_sched_ppm_fast_long_sim``, ``top_sched_launch_long_sim``,
       ``top_time_accuracy_long_sim``, ``top_time_slew_long_sim``,
       ``top_psfp_meter_idle_sim`` (at least 20,000 s of processor time), the
       six runs of more than a thousand frames since their move out of ``make
       test``, ``top_v3_aging_race_sim`` since the aging change, and the
       whole-switch tests on Verilator. The estimates are in section 5.1 of
       the test plan.
   * - Mutants
     - Of the 30 mutants of ``dv/mutants/mutants.tsv`` (``make mutants``), 26
       are killed by their tests and M18, M20, M24 and M34 are proven equal to
       the design (``dv/mutants/equiv/``), so none is waived or open. M35 (the
       aging turn) is killed by ``fwd_age_turn_sim``, written after the aging
       change left ``fwd_table_sim`` unable to see it. The proof of M24 covers
       the packet RAM as flops at full size and as macros at two rows of tiles
       only (the 64 rows did not finish in 15 minutes).
       ``mac_reset_launch_sim`` kills M31 only after a transmit reset, in
       three of its six rounds with seed 58.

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
   * - Commit request timing
     - Commit drives the policing request from its pick without a register,
       so the charge answer, the commit arbiter, the head multiplexer and the
       meter's state RAM address share one cycle. This keeps commit at 10
       cycles with the meter answering in four. Synthesis has not timed the
       path since the change. ``top_latency_short_sim`` gives the figures of
       the design document again. The other latency figures of section 3
       were measured before the meter state moved into RAM and not run
       again.
   * - Flow meter timing
     - ``make synth`` (default build only, netlist timing before buffering)
       on the meter state in RAM misses the core clock in the meter by up
       to 175.6 ps: the full time rebuilt in M1 from the colour of the frame
       two cycles ahead (-175.6 ps, the loop of review case DR-10), the
       coupling credit's 30 x 32 product in M2 (-156.8 ps), the headroom
       after the 11 x 32 length product (-114.3 ps) and the new row in M3
       (-87.3 ps). The whole design's worst path there is -230.5 ps, in
       lq_tsel. The state RAM maps onto six fakeregfile_128x64 macros.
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
       left free. A copy overtaken at transmit that may have been refused by
       the threshold or lost to partial packet discard leaves THRESH and PPD
       each free between 0 and 1, so the check does not require exactly one of
       them.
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
   * - Time base and stamps
     - For the one core cycle in which a set's fraction trim is on the
       effective addend, about 35 cycles after the set command, an SFD or
       event stamp can be off by up to 1.5 ns. At a set the monotonic count
       gains the fraction of the set's offset (below 1 ns). A capture holds
       the counts of the cycle after a set's reference cycle, and a command
       write that waits behind a register read in progress is taken
       correspondingly later (section 16). Held launches still measure 0.8 to
       2.7 ns later than the structural figures of section 12.3 on average,
       and the set lag was not the cause.
   * - Receive reset
     - A receive reset asserted before the receive clock edge after the SFD is
       sampled may lose that frame without a record. A frame whose last byte
       was sampled less than 32 ns before the reset may end with ABORT rather
       than whole (interface specification, section 3). The port receives
       again only once the core has taken the words of its receive FIFO, so a
       long stall of the core side delays the restart. The top-level
       environment does not yet treat those two frames as free, and no top-
       level test has met them.
   * - Transmit start
     - The GMII transmitter starts a frame on its first word. A frame whose
       outer tag the egress removes has three words queued at the SFD, and its
       fourth arrives with chunk 1, about 40 cycles before it is due
       (``a_tx_chunk0_by_sfd``, ``a_tx_word_ahead``).
   * - Frames longer than every window
     - A frame longer than every window of its class still blocks its queue
       when software leaves the class's ``LQ_BUF_MAX_SDU`` at 0 or sets it
       above what the longest window holds (interface specification, section
       10.4). The reference model does not predict the block.
   * - Transmit enable and held frames
     - A held frame whose first words are already in the transmit FIFO when
       ``LQ_MAC_CTRL[1]`` is cleared never gets its launch: the egress sees
       the port as down and empties its launch queue, while the MAC keeps the
       frame. It then leaves on the next held frame's launch, every later held
       frame leaves one window late, and the last one waits for good. Both
       transmitter kinds are affected. This was found by reading the code and
       is not simulated. The egress needs the transmit domain state apart from
       the enable.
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
       between the bits of a gray-coded pointer is not constrained. The frame
       start toggle of the receive MAC samples a pulse that a receive reset
       clears asynchronously, so a reset at that edge can leave the flop
       metastable. It feeds only itself and a synchronizer, so the frame is
       either counted or not.
   * - Protocol models
     - The Murphi models were cut to one sending write engine (message model)
       and three chunks and one writer (pipeline model), and liveness from
       every state is not checked. Two planted faults were not caught there.
       The models do not include copies refused for their queue maximum SDU,
       the partial release of such copies or the hold of a multi-copy walk
       while write-backs wait. The message model has 1,759,156 states and can
       pass the 300 s limit of ``make model`` on a loaded machine.
   * - Names
     - The abbreviations left in ``rtl/mac``, ``rtl/parse`` and ``rtl/fwd``
       are standard or mirror register and include names (``cfg``, ``op``,
       ``rd`` and ``wr``, ``seq``, ``len``, ``bcast`` and ``mcast``, ``src``,
       ``LQ_PREC_*``). The other units were not scanned again.
   * - Test runner
     - ``tools/run_test.sh`` hashes a Verilator model's inputs after the
       build, so a file edited during a build is recorded as built. A compile
       started by the runner outlives a kill of the runner's process group
       until it ends, because each compile runs in a session of its own.
   * - Test coverage of resets
     - The transmit resets of all eight GMII ports run only in
       ``dv/tests_long.list`` (``top_reset_gmii_tx_sim``). Continuous
       integration resets the transmit side of port 4 and of both uplinks.
