=======================================
Lacquer-TSN design review
=======================================

1 Method
========

The plan was reviewed twice by reviewers who had no part in it and were given
only the requirements and the plan. They worked concrete cases through it
(operations meeting on one state, full queues, errors and resets in
mid-operation) and recomputed its budgets. Every fault they could show is
listed below with its fix and the test or run that covers it. A test named
"not written yet" does not exist in the repository.

2 Findings
==========

The findings of both reviews are listed in the table below.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 5 35 7 30 23

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1
     - A 64-byte frame from port 0 to port 1 is stored in chunks A and B. The
       link from A to B is written only in B's write slot, up to 41 cycles
       after the frame end, but port 1 reads A after about 21 cycles, follows
       a stale link, sends a foreign chunk with a valid FCS and frees it. B
       leaks. The discard walker fails the same way.
     - high
     - A chunk's link is written in its own write slot, to the next chunk
       number the write engine already holds (each engine holds two).
     - ``top_dr1_short_sim``, ``buf_tb_phase_sim`` (every chunk's content checked), ``make model`` (link written before it is followed), the bound checker of lq_buf in every run (no chunk out of the free list once the buffer is empty)
   * - DR-2
     - A 69-byte 1G frame leaves two chunks unwritten at its end, so its tail
       can wait 83 cycles. A short host frame can even have chunk 0 unwritten
       at commit, and a 1G reader would read it.
     - high
     - A written-up-to mark per write engine, checked by every reader and the
       discard walker. A 10G egress starts a frame only when it is completely
       written, a 1G or host egress once chunk 0 is written.
     - ``top_dr2_phases_sim``, ``top_dr2_phases_10g_sim``, ``buf_tb_phase_*``, the bound checker of lq_buf (no access above the mark, no 10G start before the frame is complete), ``make model`` (counterexample CE-1)
   * - DR-3
     - The tail of a frame was charged only when written, after enqueue. With
       the shared pool exhausted in between, partial packet discard would hit
       a frame already on the wire, or the charge would overdraw reserved
       space.
     - high
     - At the last byte every unwritten chunk is allocated and charged. Commit
       drops the frame if that fails. No discard after commit.
     - ``top_dr3_shared_sim`` (passes since the reference model decides
       partial packet discard with every frame still charging, as section
       8.3 of the specification gives), ``buf_tb_reserve_*``,
       ``buf_tb_admission_*``
   * - DR-4
     - Selection picks head H. H then passes its residence bound and is
       removed. The dequeue pops the next head H2, which is lost, while H is
       released twice, or H2 leaves under H's fit check.
     - high
     - One head-removal arbiter per queue. A head under selection is locked
       against residence removal, and a dequeue names its descriptor and is
       refused if the head changed.
     - ``top_dr4_race_sim``, ``oq_queues_*`` (directed cases DT-7 to DT-9), ``make model``
   * - DR-5
     - A 10G transmit clock at -100 ppm puts the wire 50 ns behind the plan
       after 500 us of back-to-back frames, so the last best-effort frame
       overruns its gate and the scheduled SFD is late.
     - high
     - The wire-free time is set again from every egress SFD stamp, and
       frames not yet stamped are planned at +200 ppm plus 3 bytes of deficit
       idle count.
     - ``tsel_select_*`` (re-anchor on an egress stamp). ``top_sched_ppm_slow_sim`` and ``top_sched_ppm_fast_sim`` run both limits: no frame overruns its gate and every held launch lies within one port clock of the fixed latency of section 12.3 of the specification. Both pass. Of the 520 us runs of ``dv/tests_long.list``, ``top_sched_ppm_slow_long_sim`` passes (2.44 ms simulated, worst launch errors 5.3 ns on 1G and 3.4 ns on 10G), and ``top_sched_ppm_fast_long_sim`` was not run.
   * - DR-6
     - A frame held for 100.0 us meets a step at 99.95 us. It launches while
       every gate is closed, or after its window, and a wire-free time in the
       wrong time scale silences the port.
     - high
     - The step shifts the wire-free time in the same cycle, start times are
       in the schedule count, and held frames not yet launched are discarded
       with reason TIME_STEP.
     - ``gate_lists_*`` (restart after a step). ``top_sched_step_sim``: a backward and a forward step each discard the held frame and count it, and the port resumes in the first restarted window. The test passes.
   * - DR-7
     - A transmit reset clears the MAC side of the launch toggle while the
       core side is 1, so every later held frame launches one frame early. A
       receive reset leaves a stale SFD stamp that pairs with the next frame.
     - high
     - Every crossing, including the core-side stamp queue and sequence
       counter, is held in reset while either of its domains is in reset.
     - ``top_reset_rx_sim``, ``top_reset_tx_sim``, ``mac_traffic_*`` (receive and transmit resets in mid-frame), ``time_base_*`` (transmit pairing across a transmit reset)
   * - DR-8
     - Each header needs two MAC table reads and two stream table reads, but
       a two-cycle slot gives each table one lookup, so learning has no room.
     - medium
     - Four-cycle header slot, two lookup and two update cycles, 0.25 headers
       per cycle against a worst load of 0.14. Age refresh writes only when
       the age flag is clear.
     - ``top_dr8_aligned_sim``
   * - DR-9
     - With the host port last in the round-robin, a host frame's decision
       comes 35 cycles after its last byte and host to 1G takes 128 cycles.
     - high
     - The host port is served with the 10G ports in header and commit
       arbitration.
     - ``top_latency_short_sim`` measures every pair kind at 64 and 65 bytes
       with the switch otherwise idle, at most 115.3 cycles (10G to 1G), host
       to 1G 92.9 and host to 10G 105.1. ``top_latency_pairs_sim`` (``make
       test-long``, 64 to 1,522 bytes) measures at most 117.7 (host to 10G).
       Both pass. ``top_latency_aligned_sim`` measures every pair kind at
       64, 65, 1,518 and 1,522 bytes while every other port, the host port
       included, sends a frame to another egress port whose last byte
       enters in the same core cycles, with the measured last byte aimed at
       each of the 42 calendar phases. ``top_latency_aligned_long_*_sim``
       (``make test-long``) repeat it with other seeds and clock phases,
       one of them with eleven rounds of each pair kind and size and two
       with frames of any of the four sizes on the other ports.
       The short run (seed 804, 132 rounds) fails: 10G to 1G reaches
       123.4 cycles (65 bytes, calendar phase 40), and two of its 16 frames
       exceed 120. The other pair kinds stay at or below 118.4 (host to
       10G), with host to 1G at 112.4. The long runs have not been made.
   * - DR-10
     - A metered commit reads and writes two arrival times in a single-port
       RAM, and a same-meter bypass closes a loop of 2.9 ns against 3.0 ns.
     - medium
     - Two frames on one meter commit at least two cycles apart. The meter
       state is in a one-read one-write RAM, read in the request cycle and
       written back four cycles later. A frame takes the state of the frame
       two, three or four cycles ahead on its meter from that frame's write
       stage registers, and the coupling credit's full time is rebuilt from
       the registers of the frame two ahead. Commit sends the request in
       the cycle of its pick, so it keeps the plan's budget.
     - ``psfp_meter_pipe_b_vlt``, ``psfp_meter_pipe_sim`` and ``_macros_sim`` (one meter every
       second, third and fourth cycle and mixed spacings, each bypass taken
       more than 200 times, counter reads within bursts, against the
       testbench model; each bypass left out on a copy of the RTL fails),
       ``psfp_meter_model_sim`` (against the reference model) and
       ``top_psfp_meter_b2b_sim`` (``make test-long``, back-to-back 64-byte
       frames of one stream on both uplinks on one meter, against the
       reference model, with two bursts on drained buckets whose colour
       counts must be exact) pass. ``buf_smoke_sim``
       enqueues a unicast frame 10 cycles after its last word, within the
       commit budget. ``make synth`` times the rebuilt full time at -175.6 ps
       before buffering: missed.
   * - DR-11
     - A 32-bit schedule count wraps every 4.29 s and a modular difference is
       valid to 2.147 s. A list change requested 10 s ahead happens after
       1.41 s, and a class closed for 2.2 s reads as open.
     - high
     - The schedule count and every base, change, open and close time compared
       with it are 64 bits.
     - ``gate_lists_*`` (64-bit times). ``top_sched_far_sim`` (``make test-long``) passes: the change 3 s ahead takes effect at its time, class 7 frames leave in the new list's windows and after the 2.2 s closed entry, 35,428 polled gate states agree with the model, and the five held launches leave 94.0 to 99.1 ns after window open.
   * - DR-12
     - Back-to-back 10G frames are held to a start time padded by the deficit
       idle allowance, so egress runs 3.4 % below line rate and the
       descriptors fill within milliseconds.
     - high
     - A frame is held only until its window opens. The MAC's own gap logic
       waits for the wire, and the padded wire-free time is used only in the
       fit check.
     - ``tsel_select_*`` (hold rule). ``top_sched_line_10g_sim``
       (``make test``, 10 us) and ``top_sched_line_10g_long_sim``
       (``make test-long``, 1 ms) measure the egress rate of both uplinks
       with their queues never empty and pass, the long run at 10.0008 and
       9.9992 Gb/s against a limit of 9.9990.
   * - DR-13
     - Multicast copies expiring by residence need more releases than the
       single discard walker can make, and the plan gave the backlog neither
       storage nor back-pressure.
     - high
     - An expired copy stays on a per-port discard list, its descriptor still
       allocated, until the walker takes it. Frames dropped at commit are
       served first. The walker takes the offered copies of one frame from
       every port together and releases each chunk once for all of them,
       and it walks one chunk every second cycle.
     - ``oq_queues_*`` (discard back-pressure), ``buf_smoke_*`` and ``buf_tb_multicast_*`` (removed copies),
       ``buf_tb_expiry_*`` (walker rate, merged and partial releases, every charge back at zero), ``make model``.
       ``top_dr13_expiry_sim`` (65-byte multicast from both uplinks at
       line rate to six ports whose gates are fixed closed, every copy
       expiring, 30 us) and ``top_dr13_expiry_long_sim`` (300 us) pass.
       Before the merged walk, no charge was lost, but the walker released
       one chunk every third cycle and was still working when the test read
       the registers.
   * - DR-14
     - A port reset asynchronously clears core-side flops of its crossing,
       whose outputs feed running core logic, which can capture a partial
       update.
     - high
     - The running domain synchronizes the other domain's reset and clears
       its side of the crossing synchronously, with the crossing's outputs
       blocked until both sides have cleared.
     - ``async_fifo_*`` and ``sync_toggle_*`` (reset of each side in mid-traffic)
   * - DR-15
     - The source address is learned in the header pipeline, before the FCS
       check, so a corrupted frame can move a station to the wrong port.
     - high
     - The learn request travels with the frame and is issued at commit only
       for a frame with good FCS, length and receive status.
     - ``top_dr15_bad_fcs_sim``
   * - DR-16
     - Chunks held by write engines or written before a decision are charged
       to no queue, so a full shared pool eats into the reserves and a
       reserved class loses a frame.
     - high
     - The shared pool is smaller than the buffer by 288 chunks: at most 48
       chunks belong to no queue, and at most 234 chunks of dropped frames
       wait for the walker. Discarded chunks stay charged until they are
       free again.
     - ``top_dr3_shared_sim``, ``buf_tb_reserve_*``
