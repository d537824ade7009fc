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
     - The three invariants of the switch are not proven at two ports and 64
       chunks. ``make formal`` proves unbounded the pulse crossing
       (``lq_sync_toggle``), the descriptor free list (``lq_oq_free``, 8
       descriptors), the chunk free list (``lq_buf_free``, 8 chunks, copy
       counts up to 3), the exclusive bus ownership of each calendar slot
       (``lq_buf_cal``, two ports and 64 chunks), the gate walker's segments
       (``lq_gate_walk``, pieces of 16 ns, any entry sequence), the gate
       windows (``lq_gate_win``, classes 0 and 1), the selection fit
       (``lq_tsel_fit``, one 10G port, classes 0 and 1, no shaper) and the
       held-frame launch (``lq_egr_launch``, one Ethernet port), each unit on
       its own (design description, section 8). It checks the chunk free
       list at 16 chunks to 11 cycles, 10 of them with pops and releases,
       the queue lists (``lq_oq_port``, 4 descriptors, two classes) to 8
       cycles and the dual-clock FIFO (``lq_async_fifo``) to 40 steps at a
       hold of 7 cycles and a clock ratio of 1. Chunk conservation through
       the calendar, slot pipeline and free list at two ports and 64 chunks
       (``formal/lq_buf_chunk.sby``) is undecided after 25 minutes and is not
       in ``make formal``. The unbounded FIFO proof is undecided with pdr and
       with k-induction at depth 24, and the FIFO's receive drain (``KEEP``
       set) has no proof, because the harness builds it with ``KEEP`` clear.
       No proof covers the bound on the scanned range on which the change
       time rule of the specification rests, the 1G port, the shaper or the
       host port's queues, and queue order is checked to 8 cycles only. The
       proofs treat each synchronizer as an exact delay.
   * - Line and branch coverage
     - ``make coverage`` is a step of ``.ci/run`` and merges the Verilator
       runs of ``make test``. On commit 8b9b314 it gave 96.9 % of lines and
       96.3 % of branches, with ``rtl/tsel`` the lowest unit (89.9 % and
       84.0 %, below the target on its own). 47 of the 48
       cover points were reached. ``calendar_phases_aligned`` is printed only
       by ``top_latency_aligned_sim``, which was a known failure on that
       commit, and the report lists such a point as known while every run of
       its tests is a known failure. The test now reaches all 42 phases, but
       ``make coverage`` has not been run since. Code that only the reduced
       build elaborates is not counted.
   * - Layout
     - ``make pnr`` lays out every unit, whole or by the runs of section 10
       of the design description, 20 runs in all. Every run but ``lq_buf``
       met setup and hold at WC and BC after routing, with no router DRC
       violation, no signal net without a wire and the routed netlist
       proved equal to the RTL with the control rule of equivalence
       checking on, in the runs listed in section 10.3 of the design
       description, which names the commit and the target of each.
       ``lq_buf`` misses (section 3). The two MAC units are synthesized
       with every register kept and proved register by register against a
       copy of the cell library whose flip-flop state is the stored value.
       The pass line of that check calls its control rule a best-effort
       guard, so the clock crossings of the MAC units are not signed off by
       equivalence checking, and a planted swap of two register data pins
       ended without an answer rather than as a difference (tools README,
       section 5.1). Clears from ``lq_rst_sync`` (``stage_q & rst_in_n``)
       and the clear of ``rx_start_toggle_q`` (the OR of two synchronizer
       outputs) are not plain controls for that check. Ports 1 to 7 and 9 of
       ``lq_oq`` and ``lq_tsel`` are not laid out themselves, because they
       differ from the port of their kind only in constants. Paths between
       runs are timed only against the port delays of the unit constraints,
       never as a whole. The whole-switch netlist has not been run in the
       simulator (``make gls``).

3 Failing tests and missed targets
==================================

The tests and targets below fail or were not measured. Each failing test is
in ``dv/known_fail.list``.

.. list-table:: Failing tests and missed targets
   :header-rows: 1
   :widths: 30 70

   * - Test or target
     - State
   * - Latency with aligned arrivals
     - The limit is 120 core cycles from last ingress byte to egress SFD,
       whatever the other ports carry, and the design misses it. With the
       steered phases of this tree, ``make test-long`` on commit c835502
       finds four frames over the limit: ``top_latency_aligned_long_a_sim``
       (seed 806) 120.7 (port 9 to 7, 65 bytes, phase 17) and
       ``top_latency_aligned_long_b_sim`` (seed 807) 124.1 (port 9 to 0,
       64 bytes, phase 40), 120.8 (host to port 4, 64 bytes, phase 11) and
       120.4 (port 9 to 1, 65 bytes, phase 5). ``top_latency_aligned_long_c_sim``
       (seed 808) stays within it, at most 119.3 (host to 1G), and left the
       known failures. Every other pair kind stayed within the limit in
       those runs, at most 118.7 (host to 10G). In ``make test``,
       ``top_latency_aligned_sim`` (a frame on every other port ending in
       the same core cycle, seed 804, 64 rounds over all 42 phases) measures
       at most 119.9 (10G to 1G) and 117.5 (host to 10G). ``top_latency_pairs_b_sim``
       (``make test-long``, twelve frames per pair and size) measures at
       most 118.5 (host to 10G) and 116.5 (10G to 1G),
       ``top_latency_short_sim`` at most 113.2 and ``top_latency_sim`` 104.6
       (1G to 1G over all 42 calendar phases). The worst frames wait up to
       46 cycles for the 1G port's read slot, and the XGMII receive path
       takes 10.4 to 11.4 cycles against 10 in the budget. Two changes are
       proposed and not made: a read request for chunk 0 in the enqueue
       cycle while a 1G port is idle with its queues empty (about 4 core
       cycles), and a shorter path from the XGMII receive FIFO into the
       buffer (about 2).
   * - Uplink rate under full load
     - ``top_load_sweep_full_sim`` passes (section 5.1 of the test plan) on
       the selection rule of section 11.1 of the interface specification,
       and on commit 68e7d12 ``top_load_mix_long_sim`` (``make test-long``,
       seed 332, each uplink offered 10.78 to 11.59 Gb/s in four 150 us
       rounds) passes with every uplink at 9.9992 to 10.0010 Gb/s, no gap
       over 15 bytes, and 831 of 831 class 7 frames delivered.
   * - ``top_sched_step_sim`` with other draws
     - The simulator and Verilator gave different frames for one seed,
       because their random generators differ, and on Verilator three held
       class 7 frames of port 8 launched 48.9 ns after their window opened,
       against 42.3 ns within one port clock. That Verilator run was not
       repeated. The testbench raced the switch at clock edges (the schedule
       and core cycle counts were read at the edge that changed them, some
       resets and event inputs were driven by blocking assignment after a
       random delay that could be 0, and some loops tested values on the
       edge another process wrote them). These races are removed by the
       rule of section 1 of the test plan, and with that change alone every
       held launch of the old seed-245 run moved by exactly -1.000 ns, for
       a reason not found. ``top_sched_step_sim`` now draws its frames from
       the testbench's own generator, so both simulators see the same
       frames, but it has not been run on Verilator. It gives only two 1G
       held launches. With the simulator's draws
       (``top_sched_step_simdraws_sim``), with seed 1002 and in
       ``top_sched_step_early_sim`` the switch discards class 0 frames held
       for the next window while class 0 is open at the step, which section
       11.3 of the interface specification allows. The model allows it too,
       and these runs pass. The host feed of the load tests still reads its
       queue's size on the edge where another process takes from it.
   * - Credit shaper expiry
     - The expiry of an idle shaper (2^30 ns) and the 2^32 ns count wrap
       cannot be reached at the top level. The reference model ignores the
       expiry sweep, as section 13.5 of the interface specification allows,
       and only the unit testbench covers expiry and the wrap.
   * - Layout of ``lq_buf``
     - ``make pnr-lq_buf`` routes the unit with no DRC violation, a wire on
       every signal net and the routed netlist proved equal to the RTL, but
       misses setup at WC by 331.8 ps (543 endpoints) and hold at BC by
       13.3 ps (one register path in a write engine), the best of three
       floorplans (design description, section 10.3). The clock tree reaches
       the registers of its 717 um core 650 to 680 ps after the clock pin,
       while the unit constraints count every port delay from the ideal
       clock edge. The read return (``rd_data``, down to -231.1 ps) runs
       from a packet macro through both mux levels to its pin, the policing
       request outputs miss by up to 110.2 ps, and 250 registers of the read
       and write engines and the walker miss by up to 331.8 ps behind chains
       of hold buffers on their input and reset paths. Clock tree settings,
       a packet RAM access a cycle early with a register behind the read
       mux, and pins split by bus between the top and bottom edges were
       tried and did not help. A cure needs the write data driven from
       registers loaded a cycle early in each write engine, so that the read
       mux can be registered without moving the access, or a smaller die
       per run. So ``make pnr`` fails.
   * - Processor budget of continuous integration
     - ``.ci/run`` passes (283 passed, 0 failed on commit 85cf9a9) but takes
       14,803 to 19,400 s (247 to 323 minutes) of processor time on the
       eight-core development machine, depending on its other load, against
       the budget of 150 minutes. The tests take nearly all of it (18,342 s, of which the
       95 whole-switch rows take most, 150 to 415 s each). An earlier run
       of the same script on commit 8afa757 took 6,250 s, but three
       whole-switch tests and two proofs of that commit, run again beside
       those of this tree on the same machine, took 577 s and 20 s against
       515 s and 24 s, so the tree's simulation has not slowed and the
       machine now runs the suite about three times slower. The suite is
       not cut down to the budget.
   * - Long runs
     - Every run of ``dv/tests_long.list`` but ``top_psfp_meter_idle_sim``
       was made on commit c835502 (``make test-long``, seven at a time,
       1,825 s wall, 798 s of processor time for the models and 11,546 s for
       the tests): 63 passed and 2 failed, ``top_latency_aligned_long_a_sim``
       and ``top_latency_aligned_long_b_sim``, with frames over the latency
       limit (row above), both in ``dv/known_fail.list``. The meter idle run
       was not made: its meters follow the monotonic count, which no
       register steps, so its idle of at least 8.39 million core cycles
       (about 16,000 s of processor time) cannot be shortened through the
       time base (test plan, section 5.1). The rate check of the short
       ``top_sched_line_10g_sim`` spans about 8 us, so its limit lies
       0.04 % below line rate, against 0.01 % in the 1 ms run. Both runs
       also allow at most 3 idle bytes beyond 12 a gap over the measured
       frames, which no clock offset can hide. With the present checkers of
       the egress and selection, the 22 long rows that run gate lists, time
       steps or held launches were run again on commit b7f0b29 and passed
       (the nine train rows, ``top_sched_step_early_sim``,
       ``top_sched_far_sim``, the change, ppm full, launch, 10G line,
       stream gate, gate write, rollover and ``top_time_accuracy_300_sim``
       rows). ``top_time_slew_long_sim``, ``top_sched_ppm_slow_long_sim``,
       ``top_sched_ppm_fast_long_sim``, ``top_time_accuracy_long_sim`` and
       the rows without gate lists, steps or held launches were not run
       again.
   * - Mutants
     - Of the 42 mutants of ``dv/mutants/mutants.tsv`` (``make mutants``), 37
       are killed by their tests and M18, M20, M24, M34 and M36 are proven
       equal to the design (``dv/mutants/equiv/``), so none is waived or
       open. The 12 rows from M36 on were drawn later in the selection,
       egress and register units, which had no share of the first 30. M35 (the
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
   * - Synthesis slack
     - ``make synth`` meets the core clock by 19.7 ps in the default build
       and 162.1 ps in the reduced build (commit 892f3b2). Its figures move
       by tens of ps from one RTL change to the next, and by up to 150 ps for
       a single product between registers, because synthesis builds each sum
       to its own layout estimate, which the netlist timing before buffering
       reads later. The build aims 250 ps inside the clock to leave room
       for this. A small change elsewhere can therefore turn the default
       build's figure negative again. The worst endpoints are the meter's
       full-time flags and the credit shaper's bucket difference.
   * - Layouts near their limits
     - Several runs pass with little room: ``lq_psfp`` had 7.5 ps of setup at
       WC, ``lq_egr`` 16.9 ps, and the ``lq_tsel_port`` runs pass only with
       a hold-repair setup margin of 100 ps, without which the 1G port missed
       setup by 20.9 ps. Hold repair reached its buffer limit during clock
       tree synthesis in the ``lq_tsel_port`` runs and still met hold at the
       end. The dies of ``lq_oq_regs``, ``lq_gate_rem``, ``lq_gate_reply``,
       ``lq_tsel_regs`` and the ``lq_tsel_port`` runs are sized by their
       pins, so their utilisation is set low in ``syn/units.mk``.
   * - Time step window and a long hold lead
     - The egress discards every held frame taken in the 333 core cycles
       (1 us) after a time step, so that a frame chosen before the step is
       dropped. Selection can choose a held frame for the restarted list
       within that time when ``LQ_TSEL_LEAD`` is about 7.2 us or more, which
       section 3 of the selection unit document allows, and that frame is
       then dropped and counted in ``LQ_EGR_STEP_DROPS``, against section
       11.3 of the interface specification. Found by reading the selection
       and egress RTL and shown in one simulation outside the suite (port 5,
       a step of +13,000 ns, lead 15,000 ns: the frame chosen 83 cycles
       after the step with the restart as its start, discarded, never sent;
       at the reset lead of 2,000 ns it leaves). No test of ``make test``
       sets such a lead, and the case is not mended.
   * - Held first word at a step
     - A held frame's first word offered to the MAC while ``tx_ready`` is
       low is withdrawn when a time step in the next cycle discards the
       frame. The checker ``a_tx_stable`` does not allow that, and
       ``egr_port_steps_sim`` fails on it with seeds 104 and 724, which are
       not seeds of the suite (Verilator passes both). Whether the transmit
       stream may withdraw such a word is not yet stated in the unit port
       document, so neither the checker nor the egress is changed.
   * - Step tests of selection
     - The selection testbench (``tb_lq_tsel``) ties ``time_step`` low, so
       selection's handling of a step (settle count, plan loss, the start
       offered in the old time) is tested only through the egress port
       testbench's model of selection and the whole-switch tests.
   * - Aim of the hand-off step test
     - ``top_sched_step_handoff_sim`` and its reduced-build row time their
       steps to land between a held frame's choice and its hand-off, which
       the pins do not show. The timing was found on this design with a
       probe of the hand-off outside the suite. A change of the step's
       landing or of the hand-off timing can make the test miss the case and
       still pass.
   * - Gate look-ahead
     - The launch target holds after a closed gap down to 1 ns only while
       every window and closed gap of the port's list lasts at least 80 ns.
       The 80 ns figure is reasoned, not measured.
   * - Gate change
     - A change time in the past or less than 36,864 ns after the request is
       taken as the request plus 36,864 ns, as the specification states,
       not as now. A request made just after a time step can start later, up
       to the end of the range scanned from the restart point. A request that
       replaces a pending one after the walker has finished the cycle it cut
       for the old one, or has emitted its extension, leaves that cycle cut or
       extended. A request made while ``LQ_GATE_STATUS[0]`` is still set after
       the walker has installed the pending list cannot withdraw it. The list
       starts at the replaced change time and again at the new one, and
       GATE_SWITCH is raised only at the new one. ``gate_lists_sim`` and
       ``gate_lists_vlt`` run that case.
       The old list runs until the new list's first cycle start
       (interface specification, section 10.2). ``top_sched_gate_past_sim``
       keeps each list's gated class closed in the other, so no gated class
       is open on both sides of that start at the top level, and only the
       gate unit testbench checks that case.
   * - Presentation time
     - A head that its write engine still marks is planned with the longest
       write wait of its egress kind, and a window that opens between the
       earliest and the latest presentation time (plus that wait for a
       marked head) makes its queue wait until the window opens, after which
       the frame leaves unheld. A marked frame from a 10G ingress carries
       the full 270 ns wait, although it is completely written within 14
       core cycles of its commit. The latest presentation time assumes an
       idle read engine. The wire plan covers the reads owed for the frame
       ahead (the unit document of lq_tsel, section 8). The near-window check
       of ``tsel_select_sim`` runs on a 10G port only, because on 1G and host
       ports its outcome depends on the calendar phase, and the selection
       testbench's egress model does not model the write wait itself.
   * - Latency under load
     - ``top_latency_aligned_sim`` measures every pair kind with a frame on
       every other port ending in the same core cycle (section 3). A host
       frame of 1,518 or 1,522 bytes takes about one calendar turn per
       32-byte chunk after its first chunks and ends in one calendar phase
       whatever its start (phase 3 on seed 804). A round that measures such
       a frame therefore takes that phase, and such a frame sent among the
       others with ``+aligned_mix`` ends up to 21 core cycles from the
       measured last byte. The XGMII receive path takes 10.4 to 11.4
       core cycles from last byte to last word against 10 in the budget, and
       the other stage figures of the design document's probe table predate
       the 10-cycle commit.
   * - Host receive pacing
     - ``s_axis_tready`` falls for about three cycles after every 32-byte
       chunk, so that no beat waits in the register slice for the host
       port's write slot. Over a long frame the host port accepts one chunk
       per calendar turn, 32 bytes in 42 core cycles (about 2.0 Gb/s): the
       calibration frames of ``top_latency_aligned_sim`` took 1,901 to
       1,942 core cycles for 1,514 bytes. The interface specification gives
       no rate for the host port.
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
       cycles with the meter answering in four. The meter's state RAM address pins are not among
       the 1,000 worst endpoints of ``make synth`` on commit 68e7d12
       (default build), whose last has 100.2 ps of slack. ``top_latency_short_sim`` gives the figures of
       the design document again. The other latency figures of section 3
       were measured before the meter state moved into RAM and not run
       again.
   * - Receive start toggle reset
     - ``rx_start_toggle_q`` of ``lq_mac_port`` is reset by the OR of two
       reset synchronizers of the receive clock, which synthesis flags as a
       possible reset pulse when one asserts while the other releases.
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
     - Frames that may be dropped at commit count once in the upper bound of
       U from their last byte, and their admitted copies in the upper bound
       of each queue from their decision, until 30,000 core cycles after
       their commit. A time step or set, or a transmit reset or enable clear
       of a 1G port, from 6,000 cycles before the commit on lifts that
       bound, and the chunks then count until the buffer has been quiet for
       2,400 core cycles or reads idle. Copies refused by their queue
       maximum SDU while the frame is kept elsewhere, removed by their
       residence bound, discarded at a time step or lost at a transmit reset
       are held in the same way, because no rule bounds their release. A
       frame's charge before its last byte is bounded by its bytes at line
       rate, and a queue's upper bound is capped by what its threshold can
       have admitted. The lower bound of a draining queue follows the bytes
       its copies can have sent, and a free admission still queued is
       decided again as copies of its queue leave. A queue that its own
       refusals hold at the threshold still keeps part of its refusals free,
       because a free outcome that is refused or settled later does not
       tighten the decisions made after it. In ``top_load_corner_long_sim``
       (``make test-long``) 380 of 587 THRESH drops were sure before the
       buffer read idle, and the idle buffer settled the rest. The quiet
       release trusts the testbench's host source to keep a frame on
       ``s_axis`` no longer than the longest 1G frame, and the written-bytes
       and release bounds assume each reported SFD time is within two port
       clocks after the real SFD at the pins. Frames lost to a receive reset
       or an overflow are not charged at all, because the model gets no
       bytes for them. A copy overtaken at transmit that may have been
       refused by the threshold or lost to partial packet discard leaves
       THRESH and PPD each free between 0 and 1, so the check does not
       require exactly one of them. When a later frame turns an earlier sure
       admission into a free one, the decisions already made on that sure
       charge are not reopened, so a lower bound taken from it can be too
       high. No run has shown a wrong prediction from this.
   * - Specification gaps
     - The interface specification does not state how long a host frame may
       take on ``s_axis``, so the reference model takes the longest 1G
       frame. The charging of dropped frames, the release times of their
       chunks while traffic flows, the release of a sent copy's chunks and
       the lead of a dequeue over the copy's SFD are stated in sections 8.1,
       8.3 and 8.4. The least lead there (100 ns on a 1G port, 75 ns on a
       10G port) lies below the 120 ns and 84 ns of section 13.6 for a frame
       that finds the wire free. The least leads the bound checker saw were
       120.8 ns (``top_regs_reset_xgmii_tx_sim``) and 100.2 ns
       (``top_shaper_mix_vlt``). The 30,000-cycle bound of a commit drop
       is reasoned from the walker's service, not derived in full, and the
       longest wait any run showed was 10 cycles.
   * - Reference model, shaper
     - A frame within about 0.9 us of its arrival is bounded only by that
       arrival. Frames after a wait for the wire or a gate get windows wider
       by ``LQ_TSEL_LEAD`` plus one longest frame. A frame that meets an
       enable change is not checked, a departure cut off at transmit turns
       off the latest-SFD check of its queue, time-step discards are not
       given to the shaper model, and the host port is not checked.
   * - Shaped-burst rate check
     - The burst rate check of ``top_shaper_mix_vlt`` bounds the last frame
       of a burst by the due times of section 13.3 of the interface
       specification. It catches a shaper running 1 % fast on the uplink
       bursts (planted in a copy, a deliberate test fault), but its window
       on a 1G burst of about 15 us (port 2 class 5) is about 400 ns wide,
       so there only the reference model's per-frame checks guard against a
       1 % rate error. A 1 % slow shaper was reasoned about, not run.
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
       correspondingly later (section 16). ``top_sched_phase_sim`` draws the
       window phases at random. Over three runs its held launch means lie
       0.112 ± 0.089 ns (1G) and 0.201 ± 0.093 ns (10G) from the figures of
       section 12.3, so the offsets of up to 1.9 ns seen before come from the
       single window phase of the other tests. These runs carry no
       best-effort load and share one set of port clock phases.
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
   * - Reference model, selection
     - The model follows section 11.1 of the interface specification, where
       only heads that can start compete, and checks in every top-level
       test that an Ethernet port's wire does not idle while a head could
       go. Its exemptions are wide (a port where a frame may have been held
       for its window, or a shaper runs, is skipped), and the host port is
       not checked.
   * - Frames longer than every window
     - A frame longer than every window of its class still blocks its queue
       when software leaves the class's ``LQ_BUF_MAX_SDU`` at 0 or sets it
       above what the longest window holds (interface specification, section
       10.4). The reference model does not predict the block.
   * - Transmit enable and held frames
     - The egress now keeps its launches while only ``LQ_MAC_CTRL[1]`` is
       clear and empties its launch queue only when the transmit domain goes
       down, and lq_time keeps its transmit stamp pairing likewise.
       ``egr_port_edits_sim`` and ``egr_port_edits_vlt`` show it at the
       egress (enable cleared in mid-frame and between frames, with a held
       frame waiting), and the copy with the old rule fails there. The MAC
       scenario ``mac_tx_disable_held_sim`` shows that both transmitter kinds
       keep a cut and a whole held frame for their launches while the enable
       is clear. ``top_sched_tx_enable_sim`` clears the enable on port 3
       and port 8 in the middle of a frame and before a held frame's window.
       It passes on the integrated tree (test plan, section 10.2).
       ``top_sched_tx_enable_bounded_sim`` (best-effort flows bounded at
       four owed frames) is in ``make test``. It failed with 33 late held
       frames on port 8 while a held frame's planned end carried the write
       wait, which section 11.1 of the interface specification does not
       allow, and passes since the planned end of a held frame leaves it out.
   * - Wire plan after a stamp
     - ``lq_tsel_port`` restarts its wire plan at each egress SFD stamp from
       the earlier of the stamped frame's planned start and the stamp less
       the least launch-to-stamp delay (77 ns at 1G, 28 ns at 10G). After a
       held frame this is exact. After an unheld frame that started before
       its planned start, the restart can lie up to 17 ns (1G) or 16 ns
       (10G) after the real start, though never later than the plan without
       the stamp. A held frame whose window opens at such a frame's real end,
       before its planned end, can then start after its open. The rule
       relies on the planned start never lying before the real one, which
       holds because the occupancy is planned 200 ppm long, the largest
       difference section 2 of the interface specification allows between a
       transmit clock and the schedule count. ``tsel_select_sim`` checks
       every replay against a wire 200 ppm longer and shorter than nominal.
       A time base that software steers, by its addend or a slew, to run
       more than 100 ppm fast is outside that bound, and the plan then falls
       behind the wire again along a train. The host port's plan counts
       calendar turns at the reset addend and has no stamps, so an addend
       raised above its reset value shortens it by the whole raise, and a
       host that holds ``m_axis_tready`` low stretches the stream beyond any
       plan. The host plan counts the chunks of ELEN + 4 bytes for every
       frame, a turn more than the stored frame needs at a few lengths when
       the tag is kept or inserted. The margin costs a 1G window 2.4 ns per
       1,500-byte frame at nominal clocks, so a frame that would really end
       just before its gate closes can be refused and wait for the next
       window. An exact plan after an unheld frame needs the egress or the
       MAC to report its real start.
   * - Wire plan, other limits
     - Found by reading the design, not run. After a time step on a port
       idle for more than 2,048 ns, with ``LQ_TSEL_LEAD`` above about
       7.2 us, a held frame chosen within the first microsecond enters the
       plan and is then discarded with reason TIME_STEP without a stamp.
       Each later stamp then pairs with the frame before its own, and the
       plan runs up to one frame later than the wire until the next resync,
       so held frames can start after their open. Holding the pairing off
       for 334 core cycles after every step would close it.
       ``STAMP_LAG`` and ``STAMP_LATEST`` assume ``LQ_TIME_COMP_TX_*`` at
       reset, so software that raises them by a few ns moves the restart by
       as much, and a held frame behind a busy wire can start that much
       late. Frames discarded after a step or a transmit-enable clear keep
       their occupancy in the wire-free time, which only delays the next
       frames.
   * - Gap after a held frame
     - In ``sched_train`` (``top_sched_train_sim`` and the nine
       ``top_sched_train_core_*_sim`` runs) the first unheld frame after a
       held 10G frame of a train often leaves after a gap of 16 to 24 byte
       times, against the 9 to 15 of the deficit idle count, and a 1G one
       now and then after 13. No launch or gate check of those runs failed.
       Whether the frame waits for its data or for the transmitter, and
       whether its planned start (then its latest presentation) always
       covers the wait, has not been examined.
   * - Reference model, held launches
     - The model's idle-wire check skips ports with held frames, and its
       held-launch check covers only frames after more than a gap of idle
       wire, so a held frame behind a busy wire is checked against its gate
       only.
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
   * - Chunk count at an empty buffer
     - The bound checker of lq_buf finds a chunk that is never freed only
       once the buffer reads empty, which needs every enqueued copy read to
       its last chunk or taken by the walker. A copy that a neighbouring
       unit loses after its dequeue keeps the buffer from reading empty, so
       the rule never fires, and only the free count read at the end of a
       test shows the loss. Runs that end with traffic in flight check the
       rule only before their traffic starts.
   * - Freed chunks after drops
     - The bound checker of lq_buf asserts that the chunks of every dropped
       frame are free again within 2,400 core cycles of the buffer going
       quiet (interface specification, section 8.3). The bound is argued
       from 17 frames of 64 chunks, not proven, and the most a test has
       reached is 11 frames (``buf_tb_drop_burst_sim``). The bound of 30,000
       core cycles while traffic flows is argued too. The discard walker
       takes only the slots their owners leave unused, a 1G port at line
       rate leaves about half of its slots unused and a 10G port about a
       sixth, and only a port that discards its egress frames at the slot
       rate (after a time step or a 1G transmit stop) uses all of its read
       slots, for at most two frames of 64 chunks. lq_release_chk asserts
       it, but in the runs the longest wait was 10 core cycles
       (``top_load_corner_sim``, 92 commit drops), so no test loads the
       walker near the bound. ``top_load_corner_long_sim`` passes on this
       tree, and the chunks missing at earlier runs' end checks were most
       likely class 0 frames still queued on port 7 (lq_buf as built,
       section 18).
   * - End check of the whole-switch tests
     - The end check waits for a quiet point before the register comparison
       (test plan, section 1.1) for the test's drain bound plus twice the
       time the most loaded port needs to send the chunks charged to its
       queues at line rate. A backlog behind gates that stay closed longer
       than the test's drain bound can therefore miss the bound and fail the
       test with no buffer fault, unless the test gives a drain bound that
       covers its gate cycles or runs with ``+quiet_us=N``.
   * - Done-count sweep after reset
     - The buffer clears its multicast done counts in the background for
       16,384 core cycles after reset, one chunk in each read slot that no
       multicast release uses. Multicast copies read in every slot during
       that time hold the sweep back, and once the swept chunks are all in
       use the free list refuses pops, so frames are dropped by partial
       packet discard while ``LQ_BUF_FREE`` still shows room (interface
       specification, section 3). No test loads multicast that early.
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
   * - Continuous integration time
     - ``.ci/run`` on commit 8b9b314 used 8,728 s (145.5 minutes) of
       processor time on six cores against the budget of 150 minutes, so
       the margin is 4.5 minutes and a test added to ``make test`` needs a
       cut elsewhere. The two-core run of the same commit used 8,392 s
       (139.9 minutes) and ended in 72.4 minutes. Processor time grows with the machine's
       load: on commit 68e7d12 the run took 13,418 s on a machine loaded to
       about 20 on eight cores. Each whole-switch test on the simulator still spends
       about 30 us of simulated time on the register comparison of its end
       check, because the AXI4-Lite slave takes one read at a time, and a
       gate change waits 36.9 us whatever its list.
   * - Test runner
     - Two runs of the test runner started in the same second on one build
       folder can both try to remove a model's status file, and the second
       then stops with ``FileNotFoundError`` before it runs anything. ``dv/run_tests.py`` ends the compiles and tests it started, which run
       in sessions of their own, when it receives SIGTERM, SIGINT or SIGHUP.
       A SIGKILL cannot be caught, so they then run on to their end. The
       mutant runner ``dv/mutants/run_mutants.py`` has no such handling.
   * - Test coverage of resets
     - The transmit resets of all eight GMII ports run only in
       ``dv/tests_long.list`` (``top_reset_gmii_tx_sim``). Continuous
       integration resets the transmit side of port 4 and of both uplinks.
   * - Commit order hold
     - Commit holds a frame while another port holds a frame that ended more
       than 21 core cycles before it, on end instants taken with fixed receive
       delays of 10 (GMII), 11 (XGMII) and 1 (host) cycles. The measured
       GMII and XGMII delays lie up to 1.4 cycles above their rounded values,
       within the 3 cycles of margin below the order window. Two frames that
       both wait more than 512 cycles after their ends (commit stalled, for
       example by a full commit-drop queue) may be committed in either order,
       and no test reaches that case. The one-cycle wait for an engine's next
       frame after a commit, which keeps the hold exact, rests on reasoning,
       because the order test cannot build it. ``top_order_window_sim`` and
       ``top_order_window_reduced_sim`` pass on the design before the hold as
       well, so the misorder is reproduced only by ``top_load_host_order_sim``
       and ``buf_tb_order_sim``.
   * - Meter command hold
     - ``a_hold_quiet`` of the meter checker allows a request in the first
       hold cycle, because the meter drains its request stage before it
       applies a command. Nothing asserts that commit masks its pick with the
       hold of the same cycle.
   * - Gate refusal timing
     - A refused port gate request leaves ``LQ_GATE_STATUS[0]`` set for one
       core cycle, and GATE_ERROR for a bad length or cycle time is raised
       one cycle after the command cycle, because the three 64-bit base
       compares are registered first.
   * - XGMII receive limits
     - The held-word path of the XGMII receiver (``keep_middle``) was given
       the same five-byte rule as the word written at once, but no test was
       seen to reach it with a frame near ``LQ_MAC_MAXLEN``. With
       ``LQ_MAC_MAXLEN`` below 13 the first word of an over-long frame is not
       stored, so its record has no start word and is dropped unrecorded.
       Neither case was run.
   * - Scoreboard resynchronisation
     - A frame that no queue head explains is matched further back, exactly
       or as a copy of the same length with at most an eighth of its bytes
       changed. An extra frame close to a queued copy of the same length is
       therefore reported as a corrupted copy, and the real copy then as
       unexpected, two errors for one fault.
   * - Known-failure matching
     - The runner classifies Verilator's end-of-test lines by patterns that
       were checked on a small example only, not on a whole-switch Verilator
       log. The symptoms of the three ``top_latency_aligned_long_*_sim``
       rows were checked against their simulator logs of commit ea7c987.
   * - Reference model, time steps
     - A step may discard a held frame whose start the wire sets, which the
       model allows for the first two heads of an open class for up to two
       longest frames after their window opens. Only the model's self-test
       produces such a discard, and the rule widens the step-drop ranges of
       busy runs. The model's hold look-ahead is a fixed 2,000 ns, not the
       value written to ``LQ_TSEL_LEAD``. When a step discards every frame of
       a queue and no frame follows, the model still expects those frames at
       the next step, and the end check's reason list does not count
       TIME_STEP drops, so ``sched_step_handoff`` keeps three frames in every
       queue and compares the step drops with the model itself.
   * - Launch band
     - The reference model checks every launch against the spread of section
       12.3 of the interface specification (5.5 ns on 1G, 4.7 ns on 10G),
       which is tighter than the requirement of one port clock. Section 12.3
       gives the launch crossing as 0 to 3 ns late, while it spans one core
       cycle of 3.003 ns, and the model allows that 3 ps. A held 1G frame
       chosen just past the latest presentation time can leave up to about a
       port clock late, which the band would catch, but no run has shown it.
