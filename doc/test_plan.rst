==================================
Lacquer-TSN top-level test plan
==================================

1 Testbench
===========

The top-level testbench ``tb_lq_top`` drives ``lq_top`` at its pins. Eight
GMII PHY models and two XGMII PHY models sit on their own receive and
transmit clocks, each with a random phase and an offset that wanders within
±100 ppm. The core clock runs at 333 MHz with its own drift. The AXI4-Lite
master programs the switch, and the AXI4-Stream source and sink carry host
frames with random stalls on both sides. The bound assertion checkers of
``dv/checkers`` are compiled into every run.

``lq_release_chk`` follows each copy of an Ethernet port from its dequeue
through the read engine and the egress to its SFD at the transmit pins, and
asserts the release rules of the interface specification, sections 8.3 and
8.4. It finds the SFD and counts the bytes after it at the pins themselves,
so the leads are real time, not stamps. After a transmit reset or enable
clear a port is not followed until its egress and its pins have been idle
together for 400 core cycles, because frames already in the MAC may or may
not reach the wire then. At the end of a run it prints for each port the
SFDs it paired, the least lead, the least margin to the most lead and the
most chunks released ahead of the bytes sent, and the longest release of a
commit drop.

Every input of the switch is driven by nonblocking assignment, and every
output is read right after the rising edge, before the nonblocking updates
of that edge. Counts that the testbench keeps on core edges change by
nonblocking assignment in ``lq_top_ctl_if``, and a wait for a frame's start
or end, or for a watcher's record, waits on that value itself, so that no
result depends on the order in which the simulator runs the processes of
one time step.

The C reference model runs over DPI behind the scoreboard class. Every
register write is mirrored into the model once the bus has answered it.
Every frame driven into a port is reported when its last byte has entered
the pins, and every frame seen at a transmit pin or on ``m_axis`` is handed
to the model, which decides whether it was expected there, in that order
and in that window. Expected values come only from the model and from the
interface specification, never from the design.

A test is chosen with ``+test=NAME``. The seed of ``+seed=N`` fixes every
random choice of the testbench. The clock phases and offsets are fixed by
the generators' own seeds. The simulator's generator gives other draws for
the same seed on each simulator, so a test that calls ``own_draws()``
(``sched_step``) draws its frames, bus delays and reset releases from
``lq_random`` streams instead, which are the same on every simulator. A watchdog ends a hung run as a failure after
four million core cycles (``+lq_watchdog=N`` overrides). The last line of
every run is ``TEST PASSED`` or ``TEST FAILED``.

1.1 End-of-test check
---------------------

Every test ends with the same check, in this order.

1. The receive models and the host source are idle and the model expects no
   more frames on any port, waiting at most the test's drain bound (200 us
   unless the test gives its own).
2. The switch reaches a quiet point. ``LQ_BUF_FREE`` reads 16,362,
   ``LQ_BUF_SHARED_USED`` and every ``LQ_BUF_Q_CHUNKS`` and ``LQ_OQ_DEPTH``
   read 0, and then every transmit pin and ``m_axis`` is idle for 500 ns,
   which no gap inside a frame lasts. Item 3 starts 1.5 us later, so that
   the transmit counters of the last frame are due (interface
   specification, section 15.1).
3. No frame the model expects is missing, waiting at most twice the drain
   bound, and every register whose value the model predicts (counters,
   table state, read-write registers) is read over AXI4-Lite and compared
   with the prediction.
4. Each drop reason that the test sets out to cause has been counted both by
   the model and by the switch.
5. No receive overflow was counted, and no transmit model saw a fault other
   than those a test planted while the model was quiet.
6. ``LQ_BUF_FREE`` reads 16,362 once the switch is idle (every write engine
   holds two chunk numbers), so no chunk leaked.
7. ``LQ_BUF_SHARED_USED``, every ``LQ_BUF_Q_CHUNKS`` and every
   ``LQ_OQ_DEPTH`` read 0, because with every chunk free no queue can hold
   a charge or a frame (interface specification, section 8.1). The
   registers are read up to five times 1,000 core cycles apart, and each
   one still not 0 fails the test with its queue and value.

The quiet point of item 2 is awaited for the drain bound of item 1. When
the first poll finds the buffer in use, the bound grows by twice the time
the most loaded egress port needs to send the chunks charged to its queues,
at 32 bytes a chunk and 8 ns a byte on a 1G port and on the host port,
whose ``m_axis`` stalls, or 0.8 ns a byte on a 10G port. The drain bound of
a scheduled test covers its gate cycles, and ``+quiet_us=N`` raises the
bound to N us. A quiet point not reached within the bound fails the test
with the free count and the number of registers still not 0. Frames that
the model leaves optional and a long backlog therefore leave before any
counter is compared.

At the quiet point the model settles the outcomes it had left free, because
no queue can then hold a frame. If the quiet point was missed and item 6
later finds every chunk free and the transmit pins quiet, the drop, copy
drop and residence drop counters are compared with the model again.

Item 6 also runs after the initialization. Items 2 and 7 do not, so that
the instants of a test's traffic do not move. A test that returns without
having run items 6 and 7 since its last frame gets items 2, 6 and 7 from
the testbench top, once its receive models are idle and the model expects
no more frames. A test that must end with frames held would name its reason
there. No test does so now.

1.2 Resets
----------

A reset of one domain is asserted at an arbitrary instant and released at
an edge of that domain's clock. The testbench reports to the model what the
specification says the reset does. A frame cut by a receive reset is
reported as lost with status ABORT, and a frame whose preamble starts in
the first three clocks after the release as lost before the crossing is
usable. A transmit reset cuts the frame on the wire, and its bytes seen so
far are handed to the model as an aborted frame while the port's queues
are held. A core reset starts the model again from reset at the release,
and frames that overlap the reset and the reconfiguration after it are left
out of the comparison. Any frame that leaves a port after the core reset is
released and before the switch is set up again fails the test.

After every reset a register access and a frame start in the first cycle
after the release. The testbench fails a register transfer that the slave
accepts in the first two core cycles after the core reset, and ``s_axis_tready``
high while the core is in reset.

2 Tests
=======

The tests are listed in ``dv/tests.list`` under the top level. The table
gives what each checks and the requirement or review case it covers. The
review cases are those of the design review document. The state of each test
is that of its last run. Continuous integration reports it, and the failing
tests are named in ``dv/known_fail.list`` and the known issues document.

.. list-table:: Top-level tests
   :header-rows: 1
   :widths: 18 62 20

   * - Test
     - Checks
     - Covers
   * - ``unicast_flood``
     - Unknown unicast, broadcast and unknown multicast flood to the VLAN
       members including the host, then 100 random unicast frames of 64 to
       1,522 bytes between all 1G ports and the host, with host
       backpressure. The long list runs 16 floods and 300 unicast frames.
     - forwarding, learning
   * - ``unicast_flood_10g``
     - The same with both XGMII ports in the VLAN.
     - 10G ports
   * - ``learn_age``
     - Learning, a station moving between ports, a static entry that
       learning never moves, aging with ``LQ_FWD_AGE_STEP`` = 16 (a sweep
       every 32,768 cycles) over two sweep periods and 200 cycles, the
       longest an entry can live, and flush keeping the static entry.
     - learning, aging
   * - ``vlan_tags``
     - Untagged, priority-tagged, 802.1Q and double-tagged frames through
       VLANs with tagged and untagged members: tag removal, insertion with
       the port's PVID and default PCP, keeping, PCP rewrite by class, an
       ingress PCP map, and ingress filtering on and off. Frames of 64 bytes
       whose tag is removed are padded.
     - tag edits, VLAN drop
   * - ``drop_rx``
     - Every frame of the error case file (runts, oversize, bad FCS,
       receive errors, cut frames, preamble faults) between good frames, and
       a shorter ``LQ_MAC_MAXLEN`` set while receive is disabled.
     - FCS, RUNT, OVERSIZE, PHY
   * - ``drop_fwd``
     - Destination on the ingress port, a frame outside its VLAN, and a
       port with forwarding off, which is also left out of every
       destination set until it forwards again.
     - NO_DEST, VLAN, PORT_OFF
   * - ``drop_sdu``
     - Stream filters keyed by destination and by source with a maximum
       SDU, one blocking its stream on oversize until software clears the
       flag. Default build only.
     - SDU
   * - ``drop_admission``
     - Threshold refusals with ``LQ_BUF_DT_SHIFT`` = -8 while port 1's
       class 0 gate is held closed by its fixed state, then descriptor
       refusals with 980 descriptors reserved on port 2's other classes
       while its transmit domain is in reset. Both queues drain completely
       afterwards.
     - THRESH, DESC, held queues
   * - ``residence``
     - Ten frames held behind a closed gate expire after a bound of
       1.024 us and are removed, then a new frame passes.
     - RESIDENCE
   * - ``line_rate``
     - All eight 1G ports at full line rate at once with the minimum gap,
       port p to port p + 1, at 64, 65, 66, 127, 128, 1,518 and 1,522 bytes.
       Every frame is delivered and no drop or receive FIFO overflow is
       counted.
     - full line rate
   * - ``runt_flood``
     - Runts of 22 to 24 bytes on all ten Ethernet ports at line rate for
       70 rounds, then runts of 37 to 63 bytes, with a frame of any length
       every tenth round, while the host sends frames of 18 to 24 bytes as
       fast as ``s_axis_tready`` lets it. No receive FIFO overflows, and
       the runts the MAC drops are counted in ``RX_RUNT`` only.
     - RUNT, header arbitration
   * - ``host_stream``
     - Host frames by lookup and with the direct flag (mask and class),
       1G frames to the host, ``m_axis`` ready on 40 % of the cycles,
       ``s_axis`` stalls, and host frames of 40, 59, 60, 1,518 and 1,519
       bytes.
     - host port, RUNT, OVERSIZE
   * - ``reset_core``
     - Core reset in mid-traffic, a register access and a frame in the
       first cycle after release, init done, reconfiguration, and 50
       random frames afterwards (150 in the long list).
     - core reset
   * - ``reset_rx``
     - Receive reset of port 2 inside its fourth frame, after three whole
       frames, with traffic on other ports, a register access and a frame
       in the first cycle after release, then forwarding from port 2 again.
     - port receive reset, DR-7, DR-14
   * - ``reset_tx``
     - Transmit reset of port 4 inside its fourth frame, after three whole
       frames, with its queues held for 3 us and traffic on other ports, a
       register access and a frame in the first cycle after release.
     - port transmit reset, DR-7, DR-14
   * - ``latency``
     - One frame at a time with the gate open and the queue empty, over all
       56 ordered 1G pairs and with the last byte at every one of the 42
       calendar phases. Each start is aimed at a phase not yet reached
       (random starts with ``+latency_random`` in the long list). Prints the worst latency in core cycles and fails
       above 120.
     - latency target
   * - ``latency_aligned``
     - Every pair kind (1G, 10G and host, each direction) at 64, 65, 1,518
       and 1,522 bytes, gate open and the destination's queues empty, while
       every other port sends a frame to another egress port whose last byte
       enters in the same core cycle. Each round measures the receive clocks
       and the core clock over 64 edges and posts every frame on the edge
       that puts its end there. The measured last byte is aimed at least a
       fifth of a cycle inside a cycle of the round's calendar phase, the
       phases taken in turn with a stride of 5 and shifted by one after
       every 42 aimed rounds, and must land in that phase.
       The core cycles a host frame takes are learned per length and start
       phase from two frames of each length sent before the rounds. A host
       frame of 1,518 or 1,522 bytes ends in one calendar phase whatever its
       start, so a round that measures one takes that phase, and such a
       frame among the others can end up to 21 cycles from the measured one.
       The test fails if an Ethernet frame ends more than 0.1 ns from its
       predicted time, a host last beat more than one core cycle from its
       aimed cycle, or the Ethernet last bytes of a round spread over more
       than four core cycles. It runs 32 rounds per ``+repeats`` (2 by
       default), and up to 42 more aimed at missed phases, and fails if any
       of the 42 phases is not reached. The other frames are 64 or 65 bytes,
       or any of the four sizes with ``+aligned_mix``. Prints the worst
       latency of each pair kind and fails above 120 core cycles.
     - latency target, DR-9
   * - ``pcap``
     - The size and PTP case frames from port 0 to port 1 with tags kept
       and all classes mapped to one queue, captured and decoded by tshark
       through ``dv/scripts/check_pcap.py`` (bytes, VLAN and PCP fields, PTP
       message type and sequence id).
     - egress capture
   * - ``dr1_short``
     - 240 frames of 60 to 70 bytes between all 1G ports at full load, runts
       among them, payload compared by the model, free count at the end
       (480 in the long list).
     - DR-1
   * - ``dr2_phases``
     - 65 to 70-byte frames 1G to 1G with the last byte at every calendar
       phase, and host frames of 60 to 64 bytes to 1G ports at 42
       successive cycle offsets.
     - DR-2
   * - ``dr2_phases_10g``
     - The same with two of the pairs ending on the XGMII ports.
     - DR-2
   * - ``dr3_shared``
     - A shared pool shrunk to 1,024 chunks, the least the reserve limit
       allows, by a reserve on an unused queue is exhausted by best-effort
       1518-byte frames from four 1G ports held behind a closed gate of an
       uplink, while six frames of a class with a reserve of 300 chunks arrive
       behind their own closed gate. All six are delivered, and threshold or
       partial packet discard refusals are counted.
     - DR-3, DR-16, PPD
   * - ``dr4_race``
     - A head frame and a second frame behind a closed gate with a
       residence bound of 2.048 us. The gate opens from 180 ns before to
       2.3 us after the head's bound, in 3 ns steps near the bound. Each
       frame is sent once or removed once, never both, and the second frame
       is never lost.
     - DR-4, RESIDENCE
   * - ``dr8_aligned``
     - Thirty rounds of frames starting together on all 1G ports, each with
       a new source address, then unicast to the learned addresses.
     - DR-8
   * - ``dr15_bad_fcs``
     - Frames with a bad FCS, a receive error and a runt length carrying a
       known station's address from other ports leave it in place, and an
       unknown source with a bad FCS is not learned.
     - DR-15
   * - ``reduced_regs``
     - Reduced build: capability bits, SLVERR for filter, meter, stream
       table and shaper registers, then random unicast and flooding.
     - reduced build
   * - ``random_init``
     - A short ``unicast_flood`` run to be started with the design in a
       random two-state initial state.
     - reset from random state
   * - ``psfp_meter_rates``
     - Four meters with committed and excess rates from 50 to 400 Mbit/s,
       colour blind, coupled, dropping yellow, and both, each fed by a 1G
       port with random lengths and gaps up to line rate in tagged VLAN 100,
       50 short frames a port, then 25 long ones (50 in
       ``top_psfp_meter_rates_long_sim``). Colour, drop and DEI of every
       frame, and the filter and colour counters.
     - flow meters, METER
   * - ``psfp_meter_modes``
     - Colour-aware meters with DEI set and clear, coupled and not, a meter
       marking all frames red, its marked flag read back and cleared by a
       write, and a disabled meter that passes and counts nothing. The
       colour-aware meters get 30 frames each (60 in
       ``top_psfp_meter_modes_long_sim``).
     - flow meters
   * - ``psfp_meter_b2b``
     - Bursts of 150 back-to-back 64-byte frames of one stream on both
       uplinks, all on one meter, so that commits on that meter meet in
       consecutive cycles: two at 400 and 300 Mbit/s, where the model leaves
       most colours free, then two on buckets that cannot refill within a
       burst, where exactly 40 frames must be green and 30 yellow, counted by
       the meter and by DEI at the egress.
     - DR-10
   * - ``psfp_meter_idle``
     - A meter idle for 2^31 + 2^29 ns of monotonic count (the time base at
       255.99 ns a cycle), then a burst that must find both buckets full.
       In ``dv/tests_long.list``: it simulates about 31 ms. The meters run
       on the monotonic count, which a time set or step never moves and
       which advances at most 255.99 ns a core cycle, so the idle cannot be
       shortened through the time base and needs at least 8.39 million
       core cycles.
     - meter expiry
   * - ``psfp_sgate_list``
     - A list with open, closed and IPV intervals, frames arriving in every
       interval, an administrative list taking over mid-cycle with the old
       cycle extended, a list of 1 us intervals hit in each, the class
       replaced by IPV and shown by a PCP rewrite, and a second gate that
       latches closed on a frame in its closed interval until software
       clears it. ``LQ_SG_STATUS`` while pending and after. The time is set
       to 55 us after the base just before the change requests, and the
       second list runs two cycles (four in
       ``top_psfp_sgate_list_long_sim``).
     - stream gates, SGATE
   * - ``psfp_sgate_step``
     - A backward time step of 50 us while a list runs: the gate stays closed
       until the first cycle start 65,536 ns after the new time, then runs its
       list again, while a disabled open gate with an IPV passes throughout.
       The frames end three cycles after the gate opens again (nine in
       ``top_psfp_sgate_step_long_sim``).
     - stream gates after a time step
   * - ``psfp_sdu_counters``
     - Maximum SDU at the limit and one byte over, then back-to-back short
       frames on all ten Ethernet ports from sources whose filters pass,
       exceed their SDU, meet a closed gate and meet a meter that passes
       nothing. All five counters of 40 filters.
     - SDU, SGATE, METER, filter counters
   * - ``psfp_reduced``
     - Reduced build: every meter, stream gate and pool register answers
       SLVERR, and back-to-back uplink frames and drop-eligible frames are
       forwarded whole.
     - reduced build
   * - ``load_sweep``
     - All eleven ports loaded at once in both directions: the 1G ports in a
       ring, the uplinks to each other with every twelfth frame to the host,
       the host to the uplinks as fast as ``s_axis_tready`` allows, the XGMII
       receive side with the deficit idle count. Every fifth Ethernet frame
       is class 7 with a reserve on every port, host frames are class 1.
       Lengths 64, 65, 66, 67, 127, 128, 1,518 and 1,522 in turn. Class 0
       of both uplinks is held closed for the first 5 us, so that their
       egress starts with a backlog, and each uplink's egress rate is
       measured from the SFDs until the uplinks stop receiving. It must
       reach line rate less 150 ppm and four bytes. No drop, no receive
       FIFO overflow, every class 7 frame delivered, and the model's check
       of every frame and register.
     - full line rate on every port, 10G egress rate
   * - ``load_host_order``
     - As ``load_sweep`` with the host frames untagged, so that they share
       class 0 of the uplinks with the uplink frames.
     - order of section 9.3 for host frames
   * - ``order_window``
     - Pairs of frames to class 0 of port 8 whose last bytes reach the pins
       25 to 40 core cycles apart, and pairs within 24 cycles, for 1G then
       host, 10G then host, 1G then 10G and host then 1G. Every other
       Ethernet port sends a frame of 64 to 128 bytes to the same queue that
       ends around the first of the pair, and an uplink that sends the first
       frame sends four 64-byte frames ahead of it. Each pair is aimed at a
       random calendar phase. The model fixes the order of frames of two
       ports 25 or more cycles apart and leaves it free below. Fails unless
       every pair kind had at least five pairs 25 to 40 cycles apart and two
       within 24. Runs in both builds.
     - order of section 9.3
   * - ``load_mix``
     - As ``load_sweep`` with random lengths from 64 to 1,522 for 25 us.
     - full line rate, random mix
   * - ``load_mix_long``
     - As ``load_mix`` in four rounds of 150 us, with every fourth frame of
       each 1G port sent to uplink 8 + port mod 2 instead of the ring. Each
       uplink is then offered about 11 Gb/s on the wire, so its class 0
       queue stays busy for the whole round, and a round fails when the
       offered rate, counted from the frames sent to the uplink, is below
       10.5 Gb/s. The 1G egress rates are not checked.
     - uplink egress rate with a busy queue
   * - ``load_corner``
     - 65-byte frames on both uplinks to each other at line rate while ports
       0 to 6 send multicast at line rate to a group whose mask is port 7,
       and port 7 sends to port 0. Every eighth 1G frame is class 7 with a
       reserve of 192 chunks on every port, and ``LQ_BUF_DT_SHIFT`` is -6
       (-4 in ``top_load_corner_k4_sim`` and ``load_corner_long``), so
       class 0 of port 7 loses frames to THRESH within the 60 us run. The
       smaller threshold keeps the queue that port 7 drains at 1G after the
       run to about a quarter. Every class 7 frame is delivered, and no
       receive FIFO overflows.
     - the requirements' 65-byte corner case
   * - ``dr13_expiry``
     - Both uplinks send 65-byte multicast at line rate for 30 us to a group
       of ports 0 to 5, whose class 0 gates are fixed closed with a bound of
       1.024 us, so that every copy expires. Ports 6 and 7 exchange frames at
       line rate and the host sends to them. Every copy is counted as
       RESIDENCE, no frame leaves a closed gate, nothing else is dropped, no
       receive FIFO overflows, and ``LQ_BUF_FREE`` and every charge register
       return to idle.
     - DR-13
   * - ``overflow_xgmii``
     - Port 8 receives 1,500 65-byte frames with a gap of 1 byte, three
       chunks every 60.8 ns against three write slots every 63 ns. The model
       does not predict overflow, so from the burst on it is left out and
       the counters are checked against each other: RX_OVERFLOW above zero
       and equal to the OVERFLOW drops, delivered frames and overflows adding
       up to the burst, 40 frames afterwards all delivered, no overflow on
       another port, ``LQ_BUF_FREE`` back to idle.
     - receive FIFO overflow
   * - ``short_gap_xgmii``
     - As ``overflow_xgmii`` with a wanted gap of 8, which the deficit idle
       count turns into gaps of 5 to 11 bytes, the shortest a receiver must
       take. Every frame must be delivered, with no overflow.
     - shortest receive gap
   * - ``reset_xgmii_rx``
     - Receive reset of each uplink in turn inside a 1,518-byte frame, with
       the other uplink sending 60 frames to it and two 1G ports 6 frames
       each, which lasts past the reset (300 and 30 in
       ``top_reset_xgmii_rx_long_sim``). A frame and a register access follow
       in the first cycle after the release.
     - receive reset of a 10G port, RX_ABORT
   * - ``reset_xgmii_tx``
     - Transmit reset of each uplink in turn inside a frame, with both
       uplinks loaded (28 frames of 1,518 bytes to the port and 60 from it,
       40 and 100 in ``top_reset_xgmii_tx_long_sim``). The bytes seen before
       the cut go to the model as an aborted frame. A frame and a register
       access follow in the first cycle after the release, then 30 frames
       from five 1G ports.
     - transmit reset of a 10G port, TX_ABORT
   * - ``host_held``
     - The core reset is asserted 10 ps after time zero and held for 3,000
       core cycles while ``s_axis`` offers a beat. ``s_axis_tready`` must be
       low at every change and every edge, and no beat may be taken. The
       switch then comes up and carries 40 host frames. Run also from a
       random two-state start (``top_host_held_2s_sim``).
     - host input in reset
   * - ``sched_launch``, both builds
     - Every GMII port sends to the next one and the XGMII ports to each
       other at line rate with 64- to 1,522-byte frames. Port 1 runs a list
       with a 2 us class 7 window and port 9 one with a 1 us window, each
       followed by a best-effort window 1 us longer than the planned
       occupancy of the longest frame (15.3 us and 3.2 us cycles), at random
       phases. One class 7 frame per window reaches each of them ahead of
       its window. The flows are bounded as section 10.1 describes. Held
       launches are measured, every frame is checked against its gate
       (section 10.1), and a frame of at least 1,500 bytes must have left
       ports 1, 8 and 9.
     - launch target, gate invariant
   * - ``sched_phase``
     - Every Ethernet port runs a list of class 7 windows (937 ns on 1G,
       102 ns on 10G) that each hold one frame of 64 to 100 bytes. Each
       window is followed by a closed gap of 300 ns (1G) or 100 ns (10G)
       plus a draw of 0 to 999 ns, so that window opens fall at every phase
       of the core clock and of the port clock. Each 1G port has four
       windows a cycle and each 10G port ten, for four cycles (``+cycles=N``
       sets the number). One class 7 frame is sent 3 us (1G) or 1.5 us
       (10G) ahead of every window from a port of the same speed, and no
       other frame is sent. Every held launch is checked against the launch
       band, and each third of the core cycle must hold at least a fifth of
       the window opens. The mean held launch of each port kind must lie
       within three standard errors of the nominal latency, plus 1.5 ps and
       100 ppm of the latency, and the measured standard error must be
       below 0.3 ns. The standard error is taken from the deviation of one
       launch that section 12.3 of the interface specification gives, with
       the crossing and the edge to the SFD each spread evenly (2.467 ns on
       1G, 2.041 ns on 10G).
     - launch target, mean launch latency
   * - ``tx_enable``
     - Port 3 (1G) and port 8 (10G) run a class 7 window and a best-effort
       window, with long best-effort frames and one held class 7 frame a
       cycle. ``LQ_MAC_CTRL[1]`` is cleared in the middle of a best-effort
       frame while a class 7 frame waits, set again two cycles later, then
       cleared 80 ns before a class 7 window opens, when its held frame is
       staged at the MAC, and set again a cycle later. The frame cut in
       mid-frame must end with one ``gmii_tx_er`` byte, or seven error
       characters and a terminate, and its bytes must start a queued frame.
       The staged frame must leave whole on time in its own window, or be
       cut with its SFD on time there, or be discarded, or leave on time in
       the window after the enable is set again. Each of the three class 7
       frames posted after each backlog must launch within the launch band
       of the reference model document, section 3.1, of its own window plus
       the launch latency. ``TX_ABORT`` and
       ``TX_FRAMES`` must equal the cut and whole frames seen at the pins,
       and ``LQ_EGR_ABORTS`` must lie between the number cut and that number
       plus four, two discards for each clear. The frames are not PTP
       frames, so the rule that a cut frame gives no timestamp entry is not
       checked. A second run bounds the best-effort flows at four owed
       frames (section 10.1).
     - section 11.5, launch target
   * - ``gate_past``
     - On port 6 (1G), then port 9 (10G), list A (class 7 window, then
       classes 0 to 5) runs with best-effort and class 7 traffic. List B
       (class 6 window, then classes 0 to 4) is requested with its change
       time 50 us in the past, then A again with its change time 1 ns in the
       past. The command write answers without ``bready`` delay, and the
       change time used is the request time plus 36,864 ns. Each base is
       placed so that the first cycle start at or after that time lies 2 to
       3 us beyond it, with no earlier candidate within the 1 us allowed for
       the last five writes, which is checked. The old list must run until
       that cycle start and the new list from it. The pending flag must be
       clear 500 ns after the start. The gate states of ``LQ_GATE_STATUS``
       must match the model from the request to three cycles after the
       start, and some must be compared between the change time and the
       start, where the two lists differ at every instant. The old list
       keeps the new list's gated class closed, so one held frame of that
       class, posted after the change time, must leave on time in each of
       the new list's first three windows. The operational cycle and
       GATE_SWITCH are checked afterwards.
     - section 10.2
   * - ``sched_fit_1g``, ``sched_fit_10g``
     - A class 6 window sized to the planned occupancy of a 100-byte (10G:
       102-byte) frame rounded up to the next nanosecond, a longer class 6
       window and a class 5 window for two frames with one port clock to
       spare. The frame that fills the first window leaves in it, a frame a
       byte longer in the second, and the two class 5 frames back to back.
       The gate states of ``LQ_GATE_STATUS`` are compared with the model
       throughout a cycle.
     - fit rule, held frame, back to back
   * - ``sched_fill``, both builds
     - Port 1 (1G, fed from port 8) runs a list of 4,797 ns closed, a class
       0 window of 3,841 ns that a 460-byte frame exactly fills (its
       occupancy of section 11.1 of the interface specification rounded up
       to the nanosecond), a class 7 window of 1,709 ns and 2,748 ns closed.
       Port 8 (10G, fed from port 9) runs 3,880 ns closed, a class 6 window
       of 1,126 ns filled by a 1,384-byte frame, a class 7 window of 405 ns
       and 2,785 ns closed. Every other Ethernet port runs a list of the
       same form at the same time, with its class, frame length, class 7
       window and closed parts drawn, fed from a 1G port or the host. In
       every round the filling frame ends at least 1.5 us before its window
       and a class 7 frame of up to 296 bytes at least 1 us before its own,
       so both are held. The class 7 frame arrives after the other frame's
       SFD in odd rounds and before that frame's start time in even ones,
       which is checked. Both SFDs of every round must lie within the launch
       band of window open plus the launch latency, and the worst class 7
       error of each port kind is reported for either arrival. Each port
       runs at least two rounds and as many as fit in 60 us
       (``+span_ns=N``).
     - fit rule, launch target
   * - ``sched_fill_ppm``, both builds
     - The run holds the core clock 100 ppm fast and every transmit clock
       100 ppm slow, then the reverse, and runs one train on every Ethernet
       port at each pair. Port 1 (1G, fed from port 8) runs 4,375 ns
       closed, a class 5 window of 131,758 ns, a class 7 window of 1,661 ns
       and 2,097 ns closed. The class 5 window is eleven times the
       occupancy of a 1,477-byte tagged frame planned 100 ppm long, rounded
       up to the nanosecond, and eleven such frames and then a 150-byte
       class 7 frame arrive back to back from the start of the closed
       entry. Every other 1G port runs a drawn list fed from port 8 or 9,
       one 10G port a list fed from a 1G port and the other a list fed from
       that 10G port. A drawn list holds a train of 8 to 12 frames of 1,450
       to 1,522 bytes of a drawn class, in a window of the train's length
       times each frame's occupancy rounded up, at the occupancy of section
       11.1 of the interface specification or planned 100 ppm long. A
       class 7 window follows, and later in the cycle a second window of
       the train's class. The egress ports keep the tag. Every first frame
       is held, and every frame is in at least 1 us before its planned
       start. A frame whose planned end, back to back from the open, lies
       at or before the close must leave in the window. A frame that would
       end after the close even from the real end of the frame before it,
       back to back on the wire from the open, must be refused and leave in
       the later window, the first of them on time for its open. Either is
       accepted in between. Every class 7 SFD must lie within the launch
       band of its window open plus the launch latency, and the bytes of
       every frame, planned from its SFD less the latency, inside its
       window within the spread. Counts and the worst class 7 error per
       port kind and clock pair are reported.
     - fit rule at clock offsets, launch target
   * - ``sched_host_gate``, both builds
     - Port 10 runs six rounds with ``m_axis_tready`` high throughout. Each
       round installs a list of all gates closed, a window of a drawn class
       that the planned occupancy of the reference model fills exactly for one
       frame or a train of two to four frames of one length, a class 7 window
       from that window's close and all closed. The rounds hold a single frame
       of 1,522 bytes, a single 1,000-byte frame, a train of 1,000-byte frames
       and trains and a single frame of drawn lengths from 64 to 1,522 bytes.
       Three rounds, and the train of 1,000-byte frames when drawn, add a
       frame beyond those the window was sized for, of a drawn length that the
       window alone would hold. The frames come in one after another from a 1G
       and a 10G port, each at least 1.5 us before its window and the class 7
       frame at least 1 us before its own, which is checked. A frame whose
       planned end, back to back from the open, lies at or before the close
       must leave in the window, and every other one must be refused and leave
       in the next cycle's window. Every beat of a gated frame must lie inside
       its window delayed by the host launch latency, within its spread. The
       first frame of each window and the class 7 frame must have their first
       beat within that spread of window open plus the latency. The host
       launch band is 0 to 9 ns from the start time to the first accepted
       beat (interface specification, section 12.3), widened by 3 ps. Beats
       after the close and the worst errors are reported.
     - fit rule and gate on the host port, launch target
   * - ``sched_train``
     - Each port runs one cycle of a list of rounds. In a round the frames
       arrive during a closed gap, fill one or more windows exactly (the
       sum of their occupancies of section 11.1 of the interface
       specification, from the model, rounded up to the nanosecond), and a
       class 7 window follows from the last close. A train is a window of
       9 to 17 frames of 64 to 1,522 bytes, the first held and the others
       unheld. A chain is two to four back-to-back windows of one held frame
       each, in falling class order. 1G ports 1 and 3 (fed from ports 8 and
       9) run trains, 1G ports 2 and 6 (fed from 1G ports) chains, port 8
       (from port 9) trains and chains in turn, and port 9 (from port 8)
       trains whose lengths all leave one residue of 1, 2 or 3 modulo 4, so
       the deficit idle count reaches 3 bytes. The class 7 frame comes from
       the host once the second last frame of the round has its SFD at the
       pins, and must end at least 1 us before its window. Every frame must
       leave in its own window, the SFD of every held frame and of every
       class 7 frame must lie within the launch band of window open plus the
       launch latency, the class 7 SFD also within one port clock, and
       every frame's FCS, placed at the real byte time of the transmit
       clock, must end within the band of its close plus the latency. The
       worst of each is printed per port kind. The core clock and every
       transmit clock are held at ``+lq_core_ppm`` and ``+lq_tx_ppm``, run
       at the nine pairs of -100, 0 and +100 ppm in the long list, and the
       rounds fill 400 us (``+span_ns=N``). ``+train_slack_ns=N`` widens
       every filled window by N ns, and ``+train_no_class_7`` leaves the
       class 7 frames out.
     - fit rule, launch target, clock offsets
   * - ``sched_change``
     - Lists A (10 us) and B (7 us) alternate on port 3: a change cut in
       mid-cycle, a change 1 us before the end of a running cycle and one
       1 us after a cycle start, both with a 3 us extension. Pending flag,
       operational cycle and GATE_SWITCH after each change, best-effort and
       scheduled frames of both lists throughout.
     - list change, cycle extension
   * - ``sched_step``
     - A 5 us backward and a 5 us forward step, each written 1.2 us before
       a class 7 window on port 5 for which one frame is held, while port 8
       runs best-effort and scheduled traffic. The held frame is discarded
       and counted in ``LQ_EGR_STEP_DROPS``, TIME_STEP is raised, the next
       class 7 frame leaves in the first window of the restarted list, and
       the captured schedule count matches the testbench's count.
     - DR-6, time step
   * - ``sched_step_handoff``
     - Every Ethernet port runs a list with class 7 closed for 4,000 ns and
       open for 3,000 ns, and the ports send each other, in pairs, three
       class 7 frames during the closed entry, so that two or three held
       frames of each port are in flight. Nine ports open their windows one
       core cycle apart, and port 4 160 ns later. One cycle runs without a
       step, then six steps (+58,018, -27,289, +5,000, -61,111, +1,000,003
       and -5,000 ns) are written to land between the first held frame's
       choice and its hand-off. After each step the first frames of a port
       up to two are discarded, in queue order, and their count is the rise
       of ``LQ_EGR_STEP_DROPS``, a first frame chosen before the step is
       among them, and every other frame leaves once, in order, in the
       first window of the restarted list. The step drops equal the
       model's, and TIME_STEP is raised. Both builds.
     - time step during hand-off
   * - ``sched_far``
     - The count starts 67 us below 2^32 ns. A change requested 3 s ahead
       stays pending while the old list runs, and takes effect after a set
       to 30 us before it. The new list closes class 7 for 2.2 s: a frame
       queued then stays, and leaves once a set brings the next cycle. The
       gate states are compared with the model from the first set to 100 us
       after the change, and the held launches of port 6 are reported.
     - DR-11
   * - ``verify_gate_write``
     - Port 2 runs list A, and list B is requested 45 us ahead. While the
       change is pending, writes of ``LQ_GATE_ADMIN_LEN``, the base time,
       cycle time, cycle extension and a list entry (``LQ_GATE_LIST_CMD``)
       must answer SLVERR and read back unchanged, as must a write 3 us
       before the change time. The change time and ``LQ_GATE_CMD`` stay
       writable, and another port's list does not change state. GATE_SWITCH
       must be clear before the change time and set after it, a write right
       after the pending flag clears must be taken, and B must run as first
       written: operational length, base, cycle and entries read back, gate
       states polled against the model and class 7 frames of both lists
       checked against their windows. The responses to
       ``LQ_GATE_LIST_ADDR``, ``LQ_GATE_LIST_MASK`` and ``LQ_GATE_LIST_IVL``
       during the change are free and only logged.
     - section 10.2
   * - ``qsdu``, both builds
     - Queue maximum SDUs on 1G port 1 (tag removed), 10G port 9 (tag kept)
       and the host port (tag inserted): frames at, one byte over and far
       over each limit, and a class without a limit. Broadcasts to ten ports
       with limits on four of them, then class 1 limited on every port, so
       that frames lose some copies, none, or all. Then class 7 of port 2
       and of port 9 gets a window that a frame at its maximum SDU exactly
       fills, and three rounds of a far longer frame, one at the limit, one
       a byte over and a short one must leave the queue flowing. Every
       ``LQ_BUF_COPY_DROP(p, 3)`` and the QUEUE_SDU drops are compared with
       counts worked out from the limits, besides the model's end check.
     - section 9.5, fit rule
   * - ``sched_line_10g``
     - Both XGMII ports send 64- and 65-byte frames to each other at line
       rate with the deficit idle count for 10 us (1 ms in
       ``dv/tests_long.list``) while a list with every gate open runs on
       both. At the start every GMII port adds six 64-byte frames,
       alternately to each uplink, which leaves each uplink egress with a
       backlog of about 1.9 us that the line-rate flow keeps. The egress
       rate is measured over the longest run of frames that each entered at
       least 1 us before the frame ahead of them left, as preamble, frame and
       a 12-byte gap per frame against the time from the first SFD to the
       last. It must reach 10 Gb/s less 100 ppm (transmit clock) and less
       3 bytes over the run (deficit idle count), and the run must last the
       flow time less 4 us. No drop, and the last frame leaves within 3 us
       of its arrival.
     - DR-12, section 11.1 line rate
   * - ``sched_ppm`` (``+lq_tx_ppm=-100`` and ``+100``)
     - Every transmit clock held at the ppm limit. Ports 1 and 9 carry
       back-to-back best-effort frames for 60 us (520 us in
       ``dv/tests_long.list``) before a class 7 window, two cycles (three in
       ``dv/tests_long.list``). No best-effort byte overruns its gate and
       the class 7 frames launch at one latency.
     - DR-5
   * - ``time_accuracy``
     - PTP frames of 64 to 1,522 bytes, some tagged, between all ten
       Ethernet ports and to the host, in rounds that fill no timestamp
       FIFO, 210 frames in three rounds, one a plan
       (``top_time_accuracy_sim``), or 300 and 10,000 in
       ``top_time_accuracy_300_sim`` and ``top_time_accuracy_long_sim`` in
       ``dv/tests_long.list``. The port clocks follow three offset plans in
       turn (section 2.1), and one XGMII
       port starts frames in lane 0 or 4 at random. Every receive stamp is
       checked in its port's FIFO and on ``m_axis``, every transmit stamp in
       its port's FIFO, against the time model at the true SFD instant.
       Prints the error range, mean, spread and worst error per kind.
     - timestamp target, 12.4
   * - ``time_pairing``
     - On a 1G and a 10G port, PTP frames around a bad preamble, a missing
       SFD, a bad FCS, a receive error, a runt and a receive reset in
       mid-frame, and on a 1G port a transmit reset that cuts a PTP frame.
       Every FIFO entry and ingress time must be its own frame's, the good
       frames after each loss must all be stamped, and the stamp of a frame
       dropped at commit or cut by a reset may be present or missing.
     - DR-7, stamp pairing
   * - ``time_rollover``
     - Addend 3 ns plus a random fraction above one half, the time set
       8 us before five second boundaries (20 us in
       ``top_time_rollover_long_sim``) (into seconds 7, 8, 2^32,
       2^32 + 4 and 1). Stamps on ``m_axis`` and in the FIFOs across each
       boundary, captures before and after it, one ``pps_out`` pulse of the
       programmed width at the model's boundary, and PPS on the irq pin.
     - 10^9 rollover, PPS
   * - ``time_step``
     - Steps of +123,457, -77,001, +5,000,003 and -999,999 ns, a step of
       1.00002 s across a second boundary and one back over it, and a set,
       each under traffic. The command of each of the first four steps is
       written with no bus delay right after an SFD on the receive pins of
       port 0, so that the stamp of that frame falls inside the command
       window. Stamps near a command may carry the old or the new time, all
       others the new, and at least one stamp inside a window must be
       accepted. Captures before and after each step
       check that the schedule count follows the PTP time and the monotonic
       count does not, the busy flag clears within 40 cycles, TIME_STEP
       reaches the irq pin, and ``pps_out`` pulses when the boundary comes
       again.
     - step, set, DR-6 in part
   * - ``time_slew``
     - A slew of +1 ns at the largest rate (``top_time_slew_sim``), or of
       +3 and -2 ns (``top_time_slew_long_sim``). It must last at least the
       offset over the rate, and SLEW_DONE must reach the irq pin. The mean
       error of 20 ingress times per port kind (200 in the long run, set by
       ``+slew_stamps=N``), against the model without the slew before it
       and with it after, must not move by more than 0.5 ns. With
       ``+slew_stamps`` given, a move within two standard errors of 0.5 ns
       fails as undecided. The monotonic count advances by the slewed addend too, so
       captures cannot show the slew.
     - bounded slew
   * - ``time_events``
     - Events on all four inputs at random instants, rising or falling edge
       selected, four deep, three rounds, a disabled input, six events into
       one FIFO, EVENT_TS on the irq pin. Then nine PTP frames from a 1G
       port to another and from a 10G port to the other: each FIFO keeps the
       first eight entries, PTP_TS reaches the irq pin, and a frame after
       reading is stamped again. Last, ``LQ_PARSE_PTP_ETYPE`` is set to
       0x88B6: frames of that type are stamped and 0x88F7 frames no longer.
     - event inputs, 12.4 full FIFO, programmed EtherType

2.1 Time base tests
-------------------

The time tests use a model of the time base, ``lq_time_model`` in
``dv/tb/lq_time_model.svh``, written from section 16 of the interface
specification. It counts core clock edges and watches the AXI4-Lite pins.
A set makes the time equal to its operand at the edge that completes the
write of ``LQ_TIME_CMD``, with a zero fraction, and the time then advances
by the addend at every edge. A step adds its offset. Because a step or set
may be applied up to 40 cycles after the write, a stamp of an SFD from 64
cycles before the write to 41 cycles after it may carry either time. The
true time at an instant between two edges is interpolated between them.

The PHY models record the port clock edge at which the SFD byte is driven,
by the PHY on receive and by the switch on transmit, plus 0.8 ns per lane
before the SFD lane on XGMII. That edge is the true SFD instant of section
12.1 of the interface specification in both directions. In
``time_accuracy`` a stamp passes within ±3 ns of the true instant. The
other time tests check the time base through the stamps and take a limit
of 20 ns, which still fails a stamp of another frame (frames are at least
67 ns apart) or a step not applied, and they print the same figures. Every
test also prints, unchecked, the errors against the sampling edge one port
clock later. An event stamp passes within
two core cycles and 1 ns of its edge, and the event stamps of a run must
spread over no more than one core cycle and 1 ns, because the specification
gives no accuracy for them.

The offset plan of the port clocks is set through ``clock_plan`` of the
control interface. Clock i, the receive clock of port i or the transmit
clock of port i - 10, is held at +100 ppm when (i + plan) mod 3 is 0, at
-100 ppm when it is 1, and swept between the two limits by 10 ppm every
1,000 edges otherwise. ``+lq_clock_seed=N`` gives every clock another phase
and starting offset.

3 Cover points
==============

The following events must occur for the tests above to pass. Each is
checked by the test named, which fails if the event is missing. A test
prints the line ``COVER name`` for every name of the last column once the
event has been seen, and ``make coverage`` counts the names over the tests
that passed. A name that no passing test printed is a miss. The drop reason
OVERFLOW has no name, because section 4.2 of the specification says that the
switch never causes it.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 30 20 20 30

   * - Event
     - Measured by
     - Test
     - Printed as
   * - Last ingress byte in each of the 42 calendar phases
     - core cycle count at the frame end, modulo 42
     - ``latency``, ``dr2_phases``
     - ``calendar_phases``
   * - Every ordered pair of 1G ports measured for latency
     - worst figure per pair
     - ``latency``
     - ``latency_pairs``
   * - Measured last byte in each of the 42 calendar phases with aligned
       arrivals on the other ports
     - core cycle count at the frame end, modulo 42
     - ``latency_aligned``
     - ``calendar_phases_aligned``
   * - Frame cut by clearing the transmit enable, GMII and XGMII
     - cut seen at the pins and counted in ``TX_ABORT`` and ``LQ_EGR_ABORTS``
     - ``tx_enable``
     - ``gmii_tx_enable_cut``, ``xgmii_tx_enable_cut``
   * - Each drop reason of section 9.2 that exists in the build
     - model and switch counters both above zero
     - drop tests, ``reset_rx``, ``reset_tx``, ``dr3_shared``, PSFP tests,
       ``sched_step``
     - ``drop_FCS``, ``drop_RUNT``, ``drop_OVERSIZE``, ``drop_PHY``,
       ``drop_RX_ABORT``, ``drop_PORT_OFF``, ``drop_VLAN``,
       ``drop_NO_DEST``, ``drop_SDU``, ``drop_SGATE``, ``drop_METER``,
       ``drop_THRESH``, ``drop_DESC``, ``drop_PPD``, ``drop_RESIDENCE``,
       ``drop_TIME_STEP``, ``drop_TX_ABORT``
   * - Tag removed, inserted, kept and PCP rewritten
     - model comparison of every egress frame
     - ``vlan_tags``
     - ``vlan_tag_removed``, ``vlan_tag_inserted``, ``vlan_tag_kept``,
       ``vlan_pcp_rewritten``
   * - Frame cut by a receive reset and by a transmit reset
     - testbench note and RX_ABORT or TX_ABORT counted
     - ``reset_rx``, ``reset_tx``
     - ``gmii_rx_reset_cut``, ``gmii_tx_reset_cut``
   * - Register access and frame in the first cycle after each reset
     - access issued with no bus delay, transfer monitor
     - ``reset_core``, ``reset_rx``, ``reset_tx``, ``reset_xgmii_rx``,
       ``reset_xgmii_tx``
     - ``first_cycle_core``, ``first_cycle_gmii_rx``,
       ``first_cycle_gmii_tx``, ``first_cycle_xgmii_rx``,
       ``first_cycle_xgmii_tx``
   * - Frame cut by a receive and by a transmit reset of an uplink
     - RX_ABORT and TX_ABORT counted, 2 each, as predicted
     - ``reset_xgmii_rx``, ``reset_xgmii_tx``
     - ``xgmii_rx_reset_cut``, ``xgmii_tx_reset_cut``
   * - Shared pool threshold reached while class 7 receives at full load
     - THRESH counted, class 7 frames all delivered
     - ``load_corner``
     - ``shared_threshold_class7``
   * - Shared pool exhausted while a reserved class receives
     - PPD or THRESH counted, reserved frames all delivered
     - ``dr3_shared``
     - ``shared_pool_exhausted``
   * - Receive and transmit stamps of 1G and 10G ports, in the FIFO and on
       ``m_axis``
     - a stamp count above zero per kind
     - ``time_accuracy``, ``time_pairing``
     - ``stamp_rx_1g_fifo``, ``stamp_rx_10g_fifo``, ``stamp_tx_1g_fifo``,
       ``stamp_tx_10g_fifo``, ``stamp_rx_1g_host``, ``stamp_rx_10g_host``
   * - Port clocks at +100 ppm, -100 ppm and swept, on both directions of
       both port kinds
     - three clock plans in one run
     - ``time_accuracy``
     - ``clock_plans``
   * - Nanosecond rollover with seconds carrying into bit 32
     - captured seconds after the boundary
     - ``time_rollover``
     - ``seconds_carry``
   * - Stamps inside a step or set window
     - count printed, either time accepted
     - ``time_step``
     - ``stamp_in_step_window``
   * - Timestamp FIFO full, event FIFO full
     - ninth frame and fifth event refused
     - ``time_events``
     - ``stamp_fifo_full``, ``event_fifo_full``

4 Not written
=============

The following checks have no top-level test. Each is listed in the known
issues document.

.. list-table:: Tests not written
   :header-rows: 1
   :widths: 35 65

   * - Check
     - Reason
   * - Credit shaper idle past the finite-bit overflow (2^30 ns) and the
       2^32 ns count wrap
     - about 1.07 s and 4.3 s of simulated time, out of reach at the top
       level (section 11.3). The unit testbench of transmission selection
       covers both.
   * - Receive FIFO overflow between PTP frames
     - no stimulus at a gap that section 4.1 allows has made a receive FIFO
       overflow. In ``top_overflow_xgmii_sim`` frames below the minimum
       gap are counted in ``RX_PREAMBLE`` instead.

5 Runs
======

Every test of section 2 runs with the bound checkers on, in ``make test``
except the runs of more than a thousand frames (``top_line_rate_sim``,
``top_runt_flood_sim``, ``top_psfp_meter_b2b_sim``,
``top_short_gap_xgmii_sim`` and ``top_overflow_xgmii_sim``), which are in
``dv/tests_long.list`` and run in ``make test-long``. ``top_load_corner_sim``
runs in ``make test`` although it sends more than a thousand frames, because
it is the corner case of 65-byte uplink frames during a multicast flood and
the only run that reaches the ``shared_threshold_class7`` cover point. The long versions of the load tests (``load_sweep_full`` over every length from
64 to 1,522 bytes, about 1.2 ms on the 1G ports and 1.9 ms on the uplinks,
which send two frames of each length, ``load_mix_long``, ``load_corner_long``
and ``dr13_expiry_long``) are in ``dv/tests_long.list``.
``top_random_init_sim`` starts ``lq_top`` from a random two-state state.
``shaper_mix`` (``top_shaper_mix_vlt``) runs on Verilator, whose models
give the line and branch coverage, and every other test of section 2 runs
on the simulator. The coverage document gives the reason.

The figures below are from the logs of one ``make test`` run of the landed
tree, and of the last run in ``make test`` for the tests since moved to
``dv/tests_long.list``. The headline figures with their targets are in the
README.

.. list-table:: Measured figures
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Value
     - Test
   * - Worst latency, last ingress byte to egress SFD, 1G to 1G
     - 105.7 core cycles over 112 frames
     - ``top_latency_sim``
   * - Worst latency with a frame on every other port ending in the same
       core cycle, 64 to 1,522 bytes, 64 rounds over all 42 phases
     - 1G to 1G 110.4, 1G to 10G 99.3, 10G to 1G 119.9, 10G to 10G 82.7,
       host to 1G 116.9, 1G to host 81.5, host to 10G 117.5 and 10G to
       host 83.4 core cycles. Ethernet last bytes within 2.6 core cycles of
       each other, every host last beat in its aimed cycle
     - ``top_latency_aligned_sim``
   * - Frames at full line rate on eight 1G ports, no drop
     - 2,056 in, 2,104 out
     - ``top_line_rate_sim``
   * - Residence drops in the selection race, 81 gate openings
     - 70 counted, 70 predicted
     - ``top_dr4_race_sim``
   * - Init done after the core reset, seen by polling ``LQ_STATUS`` about
       every 55 cycles
     - 4,103 to 4,154 core cycles
     - every test
   * - METER drops of 1,200 back-to-back uplink frames on one meter
     - 865 counted, at least 635 predicted, 1,148 colours free; on drained
       buckets 40 green, 30 yellow and 230 red a burst, as predicted
     - ``top_psfp_meter_b2b_sim``
   * - METER drops of 300 frames on four meters
     - 89 counted, 89 predicted, 180 colours free
     - ``top_psfp_meter_rates_sim``
   * - SGATE drops over two lists, an extended cycle and a latch
     - 57 counted, 57 predicted, 2 of 102 gated frames free
     - ``top_psfp_sgate_list_sim``
   * - SDU, SGATE and METER drops at the highest commit rate of the Ethernet
       ports, 40 filters
     - 81, 160 and 160 counted, as predicted
     - ``top_psfp_sdu_counters_sim``
   * - METER drops with colour-aware, coupled and mark-all-red meters
     - 15 counted, 15 predicted, none of 100 colours free
     - ``top_psfp_meter_modes_sim``
   * - SGATE drops around a backward time step of 50 us
     - 102 counted, 102 predicted, 1 of 190 gated frames free
     - ``top_psfp_sgate_step_sim``
   * - Uplink egress rate under full load (72 frames each, 25.5 us)
     - port 8 10.0008 Gb/s, mean gap 12.000 bytes; port 9 9.9998 Gb/s,
       mean gap 11.972 bytes; widest gap 15 bytes
     - ``top_load_sweep_sim``
   * - THRESH drops on port 7 with 65-byte uplinks and seven 1G ports
       flooding it
     - With ``LQ_BUF_DT_SHIFT`` at -6, 93 of 125 group frames, 79
       predicted as sure at the register comparison and all 93 once the
       buffer read idle, every one of the 20 class 7 frames delivered, no
       overflow
     - ``top_load_corner_sim``
   * - Uplink egress rate with random lengths (47 and 50 frames)
     - port 8 9.9994 Gb/s, port 9 9.9996 Gb/s, mean gaps 12.064 and 11.980
       bytes, 39 of 39 class 7 frames delivered
     - ``top_load_mix_sim``
   * - 65-byte frames on port 8 with gaps of 5 to 11 bytes
     - 1,500 of 1,500 delivered, no overflow
     - ``top_short_gap_xgmii_sim``
   * - Multicast copies removed by their bound at line rate
     - 5,304 of 884 frames to six ports, as predicted
     - ``top_dr13_expiry_sim``
   * - Stamp error against the true SFD instant, receive, 1G, FIFO and
       ``m_axis``, 192 stamps
     - -2.41 to +1.37 ns, means -0.45 and -0.26
     - ``top_time_accuracy_sim``
   * - The same, receive, 10G, 48 stamps
     - -1.57 to +1.94 ns, means +0.42 and +0.49
     - ``top_time_accuracy_sim``
   * - The same, transmit, 1G, 144 stamps
     - -2.13 to +1.27 ns, mean -0.48
     - ``top_time_accuracy_sim``
   * - The same, transmit, 10G, 36 stamps
     - -2.05 to +1.43 ns, mean -0.52
     - ``top_time_accuracy_sim``
   * - Event stamp error, 52 events
     - -1.75 to +1.90 ns, mean +0.05, spread 3.65
     - ``top_time_events_sim``
   * - ``pps_out`` rise after the model's second boundary
     - 0.02 core cycles
     - ``top_time_rollover_sim``, ``top_time_step_sim``

5.1 Long runs
-------------

The runs of ``dv/tests_long.list`` below were made on the simulator with
the seeds of the list, three at a time on a machine loaded four to six
times over, so each run had about a third of a processor. The later runs of
the time base and of ``top_load_mix_long_sim`` had about two thirds. Their
results are given in the following table.

.. list-table:: Long runs
   :header-rows: 1
   :widths: 28 52 20

   * - Run
     - Result
     - Wall and processor time
   * - ``top_load_corner_long_sim``
     - passes on the tree with the done-count sweep: 770 group frames (102
       of class 7) in 400 us, 180 frames sent on port 7 when the quiet wait
       ended, 587 THRESH drops counted against 321 sure in the model and
       587 after the idle buffer, the buffer read idle at 701.0 us. Port 7
       still sent class 0 frames that the model left free until 681.7 us
       (lq_buf as built, section 18). Earlier trees failed the end check
       with ``LQ_BUF_FREE`` at 16,350 and 16,313
     - 20 min 3 s, 466 s, on one processor shared with other runs
   * - ``top_load_mix_long_sim``
     - fails: with each uplink offered 10.64 to 11.57 Gb/s, in every round
       one uplink sends below 9.9983 Gb/s (by round, port 8 9.9958, 9.9935,
       10.0007 and 9.9971 Gb/s, port 9 9.9993, 9.9991, 9.9969 and 9.9978
       Gb/s), widest gap 84 bytes, every gap over 15 bytes before a class 1
       host frame. No drop, no overflow, 824 of 824 class 7 frames
       delivered, idle at the end
     - 9 min 25 s, 566 s
   * - ``top_load_sweep_full_sim``
     - passes: port 8 sends 10.0009 Gb/s and port 9 9.9992 Gb/s against at
       least 9.9985 Gb/s, over 3,077 frames and 1.89 ms each, mean gap
       12.000 bytes, widest 15. No drop, no overflow, 1,455 of 1,455 class 7
       frames delivered, 8,218 frames in and 8,317 out
     - 1 h 16 min, over 1,620 s
   * - ``top_sched_line_10g_long_sim``
     - passes: over 14,756 waiting frames and 997.4 us, port 8 sends
       10.0008 Gb/s and port 9 9.9992 Gb/s against at least 9.9990 Gb/s,
       mean gap 12.000 bytes, widest 15, no idle byte beyond 12 a gap,
       backlogs of 24 to 29 frames. 14,782 frames sent each way, no drop,
       29,622 frames in and 29,702 out
     - 23 min 8 s, 979 s, two runs sharing a machine loaded twice over
   * - ``top_sched_ppm_slow_long_sim``
     - passes on the tree with the quiet-point end check (section 1.1), run
       two at a time on a machine loaded about twice over. The 7 held
       launches on each port kind left 92.287 to 97.448 ns after window
       open on 1G (worst error 3.948 ns against 93.5 ns, target 5.513 ns)
       and 39.102 to 43.651 ns on 10G (worst error 3.198 ns against
       42.3 ns, target 4.708 ns). The quiet point came 88 us after the
       drain, 3,482 frames in and 3,167 out, 2.28 ms simulated
     - 44 min, 1,799 s
   * - ``top_time_slew_long_sim``
     - passes: the +3 ns slew took 199,357 cycles (at least 196,611) and
       moved the mean ingress time error by -0.222 ns (1G) and -0.032 ns
       (10G), the -2 ns slew took 132,629 cycles (at least 131,074) and
       moved it by -0.082 ns and -0.077 ns, each mean of 200 stamps with a
       standard error of the move of 0.089 to 0.094 ns, against at most
       0.5 ns. Every stamp lay within -2.424 and +2.205 ns
     - 38 min 19 s, 1,436 s
   * - ``top_time_accuracy_long_sim``
     - passes: 10,010 PTP frames in 143 rounds under the three clock plans
       (ports at +100 ppm, -100 ppm or swept between them, random phase),
       no stamp beyond ±3 ns. Receive 1G -2.463 to +1.489 ns (9,152
       stamps, mean -0.49), receive 10G -1.627 to +2.268 ns (2,288, mean
       +0.32), transmit 1G -2.443 to +1.500 ns (6,864, mean -0.55),
       transmit 10G -2.414 to +1.509 ns (1,716, mean -0.48), FIFO and
       ``m_axis`` stamps together. The run started before the idle check of
       section 1.1 item 7 was added
     - 1 h 40 min, 3,196 s
   * - ``top_sched_ppm_fast_long_sim``
     - passes with the slow run. The held launches left 92.201 to
       96.535 ns after window open on 1G (worst error 3.035 ns) and 37.794
       to 44.048 ns on 10G (worst error 4.506 ns). 36 frames were still
       owed when the 200 us drain ended, and the quiet point came 245 us
       after that, 3,444 frames in and 3,409 out, 2.51 ms simulated
     - 48 min, 1,941 s
   * - ``top_sched_train_core_*_sim``, nine runs
     - all pass, every train whole in the window it fills, no launch,
       class 7 or gate error. The figures are in section 10.2
     - 2 min, 116 to 128 s each
   * - ``top_sched_launch_long_sim``
     - passes with the flows bounded (section 10.1). The 555 held launches
       on 10G (90 of them class 7 frames right behind a frame of 1,000
       bytes or more) left 37.983 to 46.819 ns after their windows opened,
       worst error 4.519 ns, and the 132 on 1G 88.305 to 98.398 ns, worst
       error 5.195 ns. The queues drained, the end check found every chunk
       free and no charge, 3,737 frames in and 3,817 out, 1.236 ms
       simulated. While the wire plan took a stamp less only the preamble,
       one held 89-byte class 7 frame on port 9 left 59.452 ns after its
       window opened, 17.152 ns off 42.3 ns. The same seed with
       ``+flow_queue=0`` had no late launch then (10G worst error 4.519 ns
       over 633, 1G 5.195 ns over 138) and failed the idle check with 41
       and 118 class 0 frames still queued on ports 1 and 9
     - 5 min, 288 s (unbounded 6 min, 329 s)
   * - ``top_sched_launch_reduced_long_sim``,
       ``top_latency_aligned_long_a_sim``, ``top_latency_aligned_long_b_sim``,
       ``top_latency_aligned_long_c_sim``
     - not started for lack of time. The first runs 920 us at full load,
       the second 352 rounds (about 1.4 ms), the other two 128 rounds of up
       to 13.5 us each
     - see below
   * - ``top_psfp_meter_idle_sim``
     - not started: its 31.5 ms of idle alone take about 10.5 million core
       cycles. A time set or step cannot shorten it, because the meters
       follow the monotonic count, and crossing the count's wrap takes at
       least 2^31 / 256 core cycles (about 8.39 million)
     - see below

The initialization after the core reset costs about 1.9 ms of processor
time per core cycle, and full load about 0.93 s per simulated microsecond
(``top_load_mix_long_sim``). The two scheduled traffic runs took more than
twice the processor time of the mix run, so these figures are lower
bounds. On that basis ``top_psfp_meter_idle_sim``
needs at least 20,000 s of processor time, ``top_time_accuracy_long_sim``
about 3,000 s and ``top_time_slew_long_sim`` at least 1,000 s. With a third of a
processor each, the wall time is about three times as long.

Before selection preferred the heads that can start (section 11.1 of the
interface specification), the full sweep failed with port 8 at 9.9997 Gb/s
and port 9 at 9.9984 Gb/s, widest gaps 88 and 73 bytes. Each of the 13 gaps
over 15 bytes in that run lay between 1.7 and
11.5 us after the uplinks' gates open, just before a host frame of class 1
and 82 to 106 bytes whose last beat was taken about 300 ns before the gap
began. A class 0 frame from the other uplink had then been waiting for more
than 5 us. The gaps fit an egress that held the wire for the class 1
head until that frame could be presented, which the earlier selection rule
allowed. The gaps cost 121 ppm of the rate on port
8 and 85 ppm on port 9. The same pattern gave two of the 15 long gaps of
the first two rounds of the earlier ``load_mix_long``, where a class 0 frame
had waited 0.9 and 3.3 us. Each of the other 13, up to 895 bytes, came before
a frame that arrived at most 301 ns before the gap began, with no earlier
arrival among the next 16 frames, so the queue was empty or held only that
frame.
Each uplink was offered only about 0.7 % over line rate in that run, and
its queue could drain within a round of 150 us. The test now sends every
fourth 1G frame to an uplink. In its run, made before the selection rule
changed, every one of the 11 gaps over 15 bytes came before a class 1 host
frame whose last beat was taken 273 to 333 ns before the gap, while a class
0 frame had waited 3.9 to 23.8 us. It has not been run on the new rule.

6 Failures found
================

The failures below were found by the top-level tests. Each was settled
either in the design, in the reference model or testbench, or in the
specification where it left the outcome open. The failures still open are
in the known issues document.

.. list-table:: Failures found by the top-level tests
   :header-rows: 1
   :widths: 30 70

   * - Failure
     - Settled by
   * - Register transfers in the first cycles after a core reset
     - the specification allows transfers from the third cycle
   * - Idle free chunk count
     - the specification states 16,362
   * - MAC table flush starved by learning
     - a design fix
   * - Preamble faults
     - the specification states the preamble rule of section 4.1
   * - Frames lost at a receive reset release
     - the specification says they are not counted
   * - MAC core frame when its port goes down
     - a design fix, the MAC core ends the frame as the egress does
   * - Latency 120.2 core cycles, 1G to 1G
     - a shorter receive, commit and launch path (105.7 now). The 10G to
       1G figure of the twelve-frame pair run is still over the limit
   * - Shared pool boundary (``dr3_shared``)
     - three reference model faults, each checked against section 8 of the
       interface specification
   * - ``s_axis_tready`` high at the first core edge from a random start
     - the readies are gated by the reset itself, and the core reset
       synchronizer asserts from its input (``csr_power_on_sim``)
   * - Host frames in uplink order
     - section 9.3 takes the arrival of a host frame as its last accepted
       beat, and the host receive path is paced by chunk
   * - Queue charges left after multicast expiry at line rate (DR-13)
     - the discard walker releases the copies of one frame together and
       walks one chunk every second cycle; no charge had been lost
   * - Counter RAM enable with an address past its depth in reset
     - a design fix, the address is reset
   * - Every second XGMII frame lost after a 3-byte gap
     - a frame may start in the word of the previous terminate, and
       section 4.1 gives the 5-byte minimum gap. Shorter gaps are counted in
       ``RX_PREAMBLE``
   * - Timestamps about 2 ns early, and the receive edge unnamed
     - section 12.1 names the edge that drives the SFD in both directions,
       and the compensation reset values were changed. The 2 ns offset is
       listed in the known issues
   * - Edge at which a time set takes effect
     - PPS is accepted one edge either side of the model's boundary, because
       section 16 does not name the edge
   * - Receive reset early in a frame not counted as RX_ABORT
     - a design fix, every frame cut by a receive reset ends with ABORT
   * - Slew moves of 0.3 to 0.5 ns against the model
     - noise of 20-stamp means. With 200 stamps the +3 ns slew moved
       -0.04 ns (1G) and -0.15 ns (10G) at a standard error of 0.09 ns
   * - PPS set at power-up, and ``LQ_IRQ_MASK`` keeping reserved bits
       (``regs_map``)
     - design fixes
   * - Transmit reset counts (``regs_reset_gmii_tx``)
     - the model lets a frame that egress was handing to the MAC be lost
       and counted in ``LQ_EGR_ABORTS``, as section 3 allows
   * - Held launches 46 to 52 ns (10G) and up to 102.7 ns (1G) after window
       open, launch pulses closer than seven cycles
     - a shorter launch path, launch pulses kept apart, launches counted in
       the GMII transmitter, held frames started at their fit start
   * - A held frame sent after a forward step instead of being discarded
     - a design fix, no held frame starts in a step cycle
   * - Port 1 stopped sending under a shaper and a gate list
       (``shaper_gate``)
     - a design fix, held frames start at their fit start
   * - ``sched_far``: a held launch at 102.0 ns, and a best-effort frame
       chosen before a set that starts after it
     - the launch pulse one cycle earlier. The rest of the delay is the lag
       of the time base after a set, listed in the known issues. Section
       11.3 lets an unheld frame chosen before a time step leave once the
       wire is free, and the model follows it

7 lq_buf unit testbench
=======================

The unit testbench ``tb_buf`` drives every port of lq_buf directly. The
units around it are replaced by models written from the interface
specification and the unit interface contract, and the bound checker of
lq_buf is compiled into every run. All stimulus comes from the testbench's
own xorshift generator seeded by ``+seed=N``, so both simulators see the same
frames. A test is chosen with ``+test=NAME``. A cycle watchdog
(``+max_cycles=N``, 3,000,000 by default) ends a hung run as a failure, and
the last line of every run is ``TEST PASSED`` or ``TEST FAILED``.

7.1 Models
----------

The models that stand in for the neighbouring units are given in the
following table.

.. list-table:: Neighbour models
   :header-rows: 1
   :widths: 20 80

   * - Model
     - Behaviour
   * - Receive streams
     - One per port. Frames of 60 to 1,518 bytes, a quarter of them 60 to
       70 bytes, paced at line rate (0.375 bytes a cycle on ports 0 to 7,
       3.75 on ports 8 and 9, one word a cycle on port 10) with 24 bytes of
       preamble, gap and FCS between frames. Each payload byte is a hash of
       the frame number and the byte offset, so a chunk of any other frame
       or a stale chunk cannot match.
   * - Header pipeline
     - One record per frame once its third word is accepted. A record is
       granted every fourth cycle, ports 8 to 10 first and ports 0 to 7
       round-robin, and reaches ``hdr_valid`` after a fixed latency of 6 to
       24 cycles drawn per run.
   * - Commit answer
     - ``pcm_rsp_valid`` exactly ``LQ_PSFP_CM_LAT`` cycles after
       ``pcm_valid``, with a meter drop drawn at random. A frame with a
       filter carries a filter number unique among the frames in flight.
   * - Output queues
     - Every enqueued copy is kept per port and class. A descriptor is
       returned with ``free_valid`` at each dequeue and at each discard that
       the unit accepts. Random heads are removed by residence and offered
       on ``disc_valid``.
   * - Egress read side
     - A frame is requested from a random non-empty class. The model keeps
       ``LQ_RD_CREDITS`` chunk places per port and returns each one 0 to 3
       cycles after its chunk, with a 3 % chance of a stall of up to 300
       cycles. A port can be held so that its queues fill, or read at the 1G
       line rate with strict priority among its classes.
   * - Register bus
     - One request at a time, ``rb_ack`` expected within 20 cycles.

7.2 Reference model
-------------------

Admission is predicted from the rules of the interface specification,
section 8. The model keeps each queue's charged chunks, reserves and
descriptors, and S and U. Charges, releases and the walker's returns are not
seen at the ports, so every decision is evaluated twice: on the committed
state alone, and with every admitted frame not yet committed, every copy
handed to the walker and every frame that may still be dropped charged in
addition. A copy admitted in both is expected, a copy refused in both is an
expected refusal, and any other copy may go either way and is counted as
uncertain. Partial packet discard is predicted against the state at the
decision, and is taken as uncertain whenever another port has a frame in
flight, because the check is made at the frame end. The deterministic
admission steps send one frame at a time and wait until
``LQ_BUF_SHARED_USED`` equals the model's U, so there both evaluations agree
and every outcome is exact.

The checks are given in the following table. The source column names a
section of the interface specification, of the unit interfaces, of lq_buf
as built, or a case of the design review.

.. list-table:: Checks
   :header-rows: 1
   :widths: 25 55 20

   * - Check
     - Rule
     - Source
   * - Enqueue
     - Frames of one ingress port are enqueued in arrival order. A frame
       skipped by the enqueue stream must have a drop reason. The mask and
       every record field except FIRST are compared with the frame.
     - interface 8.2, 9.1, 9.3
   * - Append order
     - No frame is appended to a queue after a frame of another port whose
       last byte came more than 24 cycles later. The last byte at the pins
       is taken as the last word at the unit less 10 cycles for ports 0 to
       7, 11 for ports 8 and 9 and 1 for the host port.
     - interface 9.3
   * - Drop reasons
     - Reason by commit precedence. ``LQ_BUF_DROP`` and
       ``LQ_BUF_COPY_DROP`` are read at the end and must equal the model,
       or lie within its uncertain count.
     - interface 8.2, 8.3, 9.2
   * - Commit requests
     - ``pcm_valid`` for every frame with a filter or meter and no reason
       before SDU, with length, meter and ``pcm_drop``. No two requests for
       one meter in consecutive cycles. ``learn_valid`` per port in order,
       with source address and VID, for every frame with LEARN and good
       status.
     - unit interfaces 4
   * - Read data
     - Every chunk byte for byte against the frame, ``rd_last`` on the last
       chunk, no chunk beyond the port's credits, copies of a queue in
       enqueue order.
     - unit interfaces 10, DR-1, DR-2
   * - Bus ownership
     - ``rd_valid`` of port p only in the cycle after one of p's read slots.
       The calendar offset is narrowed at every ``rd_valid`` and must never
       become empty.
     - lq_buf as built 2
   * - 10G start
     - The first chunk of a copy to port 8 or 9 is read in a slot after the
       ingress port's first write slot at or after the frame's last word.
     - unit interfaces 10
   * - Idle state
     - After drain ``LQ_BUF_FREE`` reads 16,362, ``LQ_BUF_SHARED_USED`` 0
       and every ``LQ_BUF_Q_CHUNKS`` 0.
     - interface 8.1
   * - Reset
     - ``rx_ready``, ``rreq_ready`` and ``disc_ready`` low in reset, a
       register access in the first cycle after release returns reset
       values, counters read 0.
     - interface 3

7.3 Tests
---------

The tests of ``dv/tests.list`` named ``buf_tb_*`` run each of the following
on Verilator and on the simulator, with their own seeds.

.. list-table:: lq_buf unit tests
   :header-rows: 1
   :widths: 15 65 20

   * - Test
     - Stimulus
     - Covers
   * - ``random``
     - 1,500 frames on all eleven ports (800 on the simulator), 20 % with 2
       to 10 copies, header and receive errors, filters and meters, slow
       readers, a few residence discards.
     - payload, order, counters
   * - ``multicast``
     - The same with 70 % multicast and frequent residence discards, so
       copies of one frame are read in different orders and some are walked.
     - done counts, walker
   * - ``phase``
     - Frames of 60 to 70 bytes started in each of the 42 slot phases, in
       two variants: 1G to 1G, host to 1G, 1G to 10G, 10G to 1G and 10G,
       10G to 10G, each read as early as the egress allows.
     - DR-1, DR-2, 10G start
   * - ``admission``
     - Register window, reset values and ``rb_err``. With a held egress
       port: the threshold at k = -2, a 500-chunk reserve then the
       threshold at k = -3, partial packet discard of 10-copy frames at
       k = 7 followed by residence discards of every held copy, and 1,030
       frames against 10 reserved and 1,014 shared descriptors. Refused
       1,518-byte frames are refused while they arrive (early packet
       discard).
     - interface 8, DESC, THRESH, PPD
   * - ``reserve``
     - Queue 15 has 600 reserved chunks. Six ports flood two held ports at
       k = 7 for 90,000 cycles while port 0 sends to queue 15, which is
       read at full rate. Every reserved frame must arrive and best effort
       must be refused.
     - DR-3, DR-16
   * - ``reset``
     - Core reset after 30,000 cycles of random traffic, then 800 frames of
       clean traffic.
     - interface 3
   * - ``errors``
     - Every receive status, every header reason, an empty destination
       set, SDU, meter drops and a 2,100-byte frame on ports 0, 8 and 10.
     - drop reasons
   * - ``queue_sdu``
     - Maximum SDUs of 59 to 1,518 bytes on every class but 7 of every
       port. Ports 0, 8 and 10 send 120 frames each at, just over, far over
       and at random distance from the limit of one destination, to one
       port or to two to ten, with random tags and untagged sets, so that
       every tag edit meets the check and copies are refused alone, beside
       enqueued copies and all together. Then the limits are cleared and
       long frames pass. Every charge and chunk must come back.
     - section 9.5, walker with partial copy counts
   * - ``expiry``
     - Both 10G ports send short frames to ports 0 to 5, which hold every
       copy. The copies are then handed to the walker in groups of ports,
       each group once the previous one is taken: 240 65-byte frames in one
       group, 120 200-byte frames in two, 120 65-byte frames in six, all
       timed with the bus otherwise idle, then 200 frames in three groups
       while ports 6 and 7 exchange unicast. After each round the free
       count, U and every queue charge must be back at their idle values. A
       timed round must end within two cycles per chunk walked, counting
       one walk per frame and group, plus 200 cycles per group.
     - DR-13, walker rate, merged and partial releases, charge return
   * - ``flood``
     - Ports 0 to 6 send at line rate to a group of port 7 for 120,000
       cycles, one frame in four also to port 10, every eighth frame class 7
       with 192 reserved chunks on every queue of class 7, at k = -4. Port 7
       sends to port 0, and the uplinks send 65-byte frames to each other.
       Port 7 is read at the 1G line rate. For the second half ports 7 and
       10 are held and half the uplink frames go to the group of ports 7 and
       10. At least 100 THRESH drops and no lost class 7 frame are required,
       and the idle state must return after the drain.
     - threshold at k < 0, early packet discard, walker, first invariant
   * - ``drop_burst``
     - Twice, every port sends frames of 2,040 bytes (64 chunks) with a bad
       FCS, one on each 1G port from the same cycle, ten on each uplink and
       two on the host port, so that their last bytes arrive close together.
       At least eight frames must wait on the drop path when the buffer goes
       quiet, and the bound checker's ``a_drop_free_bound`` must see them
       walked within 2,400 cycles.
     - release bound of dropped frames
   * - ``order``
     - With a header latency of 170 cycles, a 64-byte frame is decided
       long after its end, and a frame of another port to the same queue,
       decided before its end, has its last word held back so that the two
       last bytes lie 23, 25, 28 and 32 cycles apart. The pairs are port 2
       then the host, port 8 then the host, port 9 then port 8, and the
       host then port 3. A last round of port 2 then the host, with a
       header latency of 900 cycles, puts the last bytes 640 cycles apart,
       more than half the end instant count. Thirteen of the 17 rounds are
       more than 24 cycles apart and must be appended in arrival order.
     - interface 9.3, order hold

7.4 Results
-----------

The ``buf_tb_*`` lines were run through the test runner on both simulators
after the merged walk of removed copies was added. After the queue maximum
SDU, the hold of multi-copy walks and the 16-entry write-back queue were
added, every line was run again on the simulator, and ``multicast``,
``expiry`` and ``queue_sdu`` on Verilator. After the chunk counts of the
bound checker (the empty-buffer rule of lq_buf as built, section 16) and
``flood`` were added, every line and every ``buf_smoke_*`` line was run
again on both simulators. After the release bound of the bound checker
and ``drop_burst`` were added, every ``buf_*`` line of ``dv/tests.list``
was run again (``make test``), ``admission`` and ``errors`` on both
simulators and the others on the simulator only. In these runs only
``drop_burst`` began a quiet period with more than two frames on the drop
path (11, emptied in 1,287 cycles). After the order hold of commit, the
append order check and ``order`` were added, every ``buf_*`` line was run
again in the same way. The results are given in the following table.

.. list-table:: lq_buf unit test results
   :header-rows: 1
   :widths: 20 15 15 50

   * - Test
     - Verilator
     - Simulator
     - Failure
   * - ``random``
     - pass
     - pass
     - none
   * - ``multicast``
     - pass
     - pass
     - none
   * - ``phase``
     - pass
     - pass
     - none
   * - ``admission``
     - pass
     - pass
     - none
   * - ``reserve``
     - pass
     - pass
     - none
   * - ``reset``
     - pass
     - pass
     - none
   * - ``errors``
     - pass
     - pass
     - none
   * - ``expiry``
     - pass
     - pass
     - none
   * - ``queue_sdu``
     - pass
     - pass
     - none
   * - ``flood``
     - pass
     - pass
     - none
   * - ``drop_burst``
     - not run
     - pass
     - none
   * - ``order``
     - not run
     - pass
     - none

7.5 Limits
----------

* Write slots are not observable at the ports, so the 10G start check only
  requires the first read to follow the ingress port's first write slot at
  or after the last word. A 1G or host egress is checked through the
  content of every chunk.
* Partial packet discard is predicted exactly only for a frame that is alone
  in the unit. Under concurrent traffic it may go either way, and the
  reserve test then checks only that the reserved class loses nothing and
  that the counters agree with the frames missing.
* Copy refusals of uncertain frames are checked against a range only.
* ``BUF_LOW`` in ``irq_evt`` and ``LQ_BUF_LOW_MARK`` above its reset value
  are not exercised.
* No run starts from a random initial state.

8 Flow meter unit testbench
===========================

``tb_psfp_meter_model`` (``dv/unit/psfp``, test ``psfp_meter_model_sim``)
drives ``lq_psfp_meter`` at the ports of the unit interfaces, section 16, and
compares every answer with ``lq_ref_meter_update`` of the reference model over
DPI, with t taken from ``time_mono`` in the request cycle. The monotonic count
starts 200 us before it wraps, and the model's time does not wrap. Requests
follow the unit's rules: none in the cycle after ``hold``, none for the meter
of the previous cycle's request.

.. list-table:: Meter unit test phases
   :header-rows: 1
   :widths: 30 70

   * - Phase
     - Checks
   * - Reset
     - Six meters spread over the 256 read back as zeros.
   * - Register extremes
     - 30 meters with rates 0, 1, 127, 128, 1,000,000 and 16,777,215 kbit/s
       and bursts 0, 1, 64, 1,522 and 16,777,215 bytes, every mode bit
       combination, 3,000 requests of 1 to 2,047 bytes.
   * - Random configurations
     - 30 meters with rates and bursts drawn over every range, 4,000
       requests at 90 % load, 600 short requests back to back on two meters.
   * - Busy
     - A write while a read command is busy is ignored.
   * - Idle
     - The count runs at 255 ns a cycle for more than 2^31 ns, past its
       wrap, then 300 requests on three meters find their buckets as the
       unbounded model does.
   * - Read-back
     - Configuration, marked flag and all three colour counters of every
       meter used, and colour 3 reading 0.

The run answers 8,100 requests (1,064 green, 595 yellow, 2,839 red, 3,602 not
metered) with no difference. A copy that feeds the model CIR + 1 fails with
178 differences.

9 Registers, interrupts and resets at the top level
===================================================

These tests are in ``dv/top/lq_top_tests_regs.svh``. The register walk reads
``dv/tests/cases/reg_map.txt``, which ``dv/scripts/gen_reg_map.py`` writes
from ``sw/lq_regs.h``. Run the script again after a change of the header and
commit its output with it. The table has one row for every register
instance, with its access, field bits, writable bits and reset value. A reset
value that the header does not give is taken from the specification, with
the section named in the row, or is left unchecked with the reason.

9.1 Tests
---------

The tests are listed below.

.. list-table:: Register, interrupt and reset tests
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Checks
   * - ``regs_map``, both builds
     - Every row read after power-up: OKAY, reserved bits 0 and the reset
       value where one is given. Write-one-to-clear of ``LQ_IRQ_STATUS``.
       Every write-only register written with a read or lookup operand.
       Every writable bit written both ways and read back, with reserved bits
       written as ones. Partial strobes write the whole word. SLVERR for
       reads and writes of the word after every register block, 16 random
       unused words of each unit window and 20 words from 0xB000 up, and for
       every register of a feature missing from the build. The writable
       registers are read again after the unused writes, restored, and
       frames are then checked against the model.
   * - ``regs_irq``, both builds
     - Each cause raised by its own event: INIT_DONE by power-up, TIME_STEP
       by a step of zero and by a set, PPS by a set to 5 us before a second,
       EVENT_TS by a rising edge of ``evt_in[2]``, PTP_TS by a PTP frame,
       LEARN_FAIL by a source whose set holds four static entries, BUF_LOW
       by one frame with the mark at the idle free count, RESIDENCE by a
       bound of 1.024 us behind a closed gate, GATE_SWITCH by a one-entry
       list, GATE_ERROR by a change with a cycle time of 0, PSFP_DROP by a
       frame over its filter's maximum SDU (default build) and SLEW_DONE by a
       slew of 1 ns. The slew is started after INIT_DONE and lasts 2^16 core
       cycles, so every other cause is raised and cleared while it runs, and
       SLEW_DONE is awaited last. For each, ``irq`` low with the mask clear, high with only
       that bit set, low with every other bit set, then the cause cleared by
       writing one and ``irq`` low again. Frames are checked against the model.
   * - ``regs_reset_gmii_rx``, ``regs_reset_xgmii_rx``
     - The receive domain of each port of the kind, one at a time, reset in
       the middle of a 1,200-byte frame while frames flow between all other
       ports and the host, released on its own clock with a frame queued and
       a register access in the first core cycle. Both domains read up 2 us
       later. Frames, drops (RX_ABORT) and counters against the model.
   * - ``regs_reset_gmii_tx``, ``regs_reset_xgmii_tx``
     - The transmit domain of each port of the kind, one at a time, reset
       after 100 bytes of a 1,000-byte frame on the wire, held for 3 us,
       released on its own clock, with a register access in the first core
       cycle. The cut frame is given to the model as aborted, and every
       frame queued to the port may be lost whole behind it. Frames, drops
       (TX_ABORT) and counters against the model, and every lost frame
       counted in ``TX_ABORT`` or ``LQ_EGR_ABORTS``.
   * - ``regs_race``
     - Twelve rounds in which a learn and a software insert need the last
       free way of one set, the insert written 0 to 1.1 us after the frame.
       Exactly one of the two keys must be in the table, and
       ``LQ_FWD_LEARN_FAIL`` must count the learn only when the insert took
       the way. A receive frame counter read while 40 frames arrive never
       goes back and ends at the number sent.

The specification gives the host port no reset of its own, so the host
stream is reset with the core. The table below gives, for every reset
domain, the tests that reset it alone in mid-traffic and make an access in
the first cycle after the release.

.. list-table:: Reset coverage
   :header-rows: 1
   :widths: 16 34 30 20

   * - Domain
     - Traffic at the reset
     - First cycle after the release
     - Tests
   * - core
     - frames from ports 0 to 6 to every port and the host
     - register read and write, a GMII frame
     - ``reset_core``
   * - core and host stream
     - a host frame half accepted on ``s_axis``, another half delivered on
       ``m_axis``, frames on every Ethernet port
     - register read and write, a direct host frame offered on ``s_axis``,
       ``m_axis`` ready
     - ``verify_reset_core_host``
   * - host stream held
     - none, a beat offered from power-up
     - none
     - ``host_held``
   * - GMII receive, each port
     - a 1,200-byte frame cut, frames between all other ports
     - a frame on the port, register read and write
     - ``regs_reset_gmii_rx``, ``reset_rx`` (port 2)
   * - GMII transmit, each port
     - a 1,000-byte frame cut after at least 100 bytes, frames behind it
     - register read and write, a frame to the port
     - ``regs_reset_gmii_tx``, ``reset_tx`` (port 4)
   * - XGMII receive, each port
     - a 1,518-byte or 1,200-byte frame cut, the other uplink at line rate
     - a frame on the port, register read and write
     - ``regs_reset_xgmii_rx``, ``reset_xgmii_rx``
   * - XGMII transmit, each port
     - a frame cut on the wire, both uplinks loaded
     - register read and write, a frame to the port
     - ``regs_reset_xgmii_tx``, ``reset_xgmii_tx``

``verify_reset_core_host`` (``dv/top/lq_top_tests_verify.svh``) stops the
host source with ``tvalid`` low at the reset, so no stale beat is offered
after the release. From the release it reads ``LQ_STATUS`` back to back and
fails if ``s_axis_tready`` rises before the start of the last read that
found init done clear. After the reconfiguration the tables are clear, so
the direct frame must leave port 1 with a C-tag of VID 1 inserted, and it
must be the only frame sent on any port before the switch is set up again.

9.2 Results
-----------

The figures below are from the logs of one ``make test`` run. The wall
times were taken with other simulations sharing the machine.

.. list-table:: Register, interrupt and reset runs
   :header-rows: 1
   :widths: 34 40 26

   * - Run
     - Result
     - Wall time
   * - ``top_regs_map_sim``
     - 17,600 checks, no error
     - 239 s
   * - ``top_regs_map_reduced_sim``
     - 13,749 checks, no error
     - 143 s
   * - ``top_regs_irq_sim``
     - every cause but RX_OVERFLOW, 4,307 checks, no error
     - 266 s
   * - ``top_regs_irq_reduced_sim``
     - every cause but RX_OVERFLOW and PSFP_DROP, 4,189 checks, no error
     - 183 s
   * - ``top_reset_gmii_rx_sim``
     - RX_ABORT counted on all 8 ports, 8 predicted, 3,132 checks, no error
     - 311 s
   * - ``top_regs_reset_xgmii_rx_sim``
     - RX_ABORT counted on both uplinks, 2,940 checks, no error
     - 164 s
   * - ``top_regs_reset_xgmii_tx_sim``
     - one frame cut on each uplink, ``TX_ABORT`` and ``LQ_EGR_ABORTS`` 1
       each, 2,962 checks, no error
     - 174 s
   * - ``top_regs_race_sim``
     - 2,682 checks, no error
     - 97 s

``top_reset_gmii_tx_sim`` cuts a frame after 101 to 158 bytes on all eight
ports and sends four long frames to each. It takes about five minutes of
processor time, so it is in ``dv/tests_long.list``. Section 3 of the
interface specification lets a frame that egress was still handing to the
MAC be lost and counted in ``LQ_EGR_ABORTS``, so the model lets every frame
that selection may have taken before the reset be lost, settles it as lost
once a later frame of its queue leaves, and checks that each lost frame is
counted in ``TX_ABORT`` or ``LQ_EGR_ABORTS``.

10 Scheduled traffic
====================

10.1 Schedule count and gate check
----------------------------------

The scheduled traffic tests set the time base first. The testbench counts
the addend of section 16 of the interface specification on every core
edge from the write cycle of that set, taken at the AXI4-Lite pins, adds
the offset of each step at its write cycle, and hands the count to the
model every 256 core cycles and at each step or set. A capture command
after the set and after each step compares ``LQ_TIME_CAP_SCHED_*`` with the
testbench's count at the write, within 60 ns.

The model follows every gate list from the register writes and checks each
frame seen on an Ethernet port while a list runs: its preamble, SFD, frame
and FCS, planned from its start time (SFD less the launch latency of
section 12.3 of the interface specification), must lie inside one open
window of its class within the launch band of the reference model
document, section 3.1. This is the invariant "no byte
of a class is on the wire while its gate is closed, and no frame starts
that cannot end before the gate closes", and it runs in every test that
runs a gate list. A held frame whose window opened at least 1 us after its
commit, and before which the wire was idle for more than 15 byte times and
two port clocks, must in addition have its SFD within that band of
window open plus the launch latency. ``sched_late_window`` runs a short
class 7 window 1 ns below an 809-byte frame's occupancy followed by a late
one on ports 8, 9 and 1, and checks each SFD against the second window. The
model leaves out a held frame that follows another after no more than a
gap, so ``sched_fill`` and ``sched_fill_ppm`` check their class 7 frames
themselves. The model has no gate check on the host port, and
``sched_host_gate`` checks every beat on ``m_axis`` against its window
itself. ``sched_fit_*`` also polls ``LQ_GATE_STATUS`` through a cycle
and compares the gate states with the model wherever the model's state is
the same over the whole read.

In ``sched_change`` the best-effort flow sends its next frame only while
fewer than four frames are owed at its egress port, so the gated egress
stays busy in every open window but has no long backlog to drain at the
end. ``sched_launch`` bounds its flows at 24 frames. A flow refills at the
line rate of its egress, and while one frame of up to 1,542 byte times
comes in at most 19 of the shortest frames can leave, so the queue never
runs dry. Every best-effort window holds the longest frame, so it passes at
least one frame, and the end check waits up to 27 cycles of the longer list
(414 us) for the owed frames, the two in the ingress PHY and the class 7
frame. Without the bound the backlog reached the admission threshold, the
model left those frames free, and they were still queued when the idle
check ran. ``+flow_queue=N`` sets this bound in any of these tests (0 for
none).
``top_sched_tx_enable_bounded_sim`` runs ``tx_enable`` with the bound. Its
best-effort frames on port 8 come from a 10G port, and the first two of
each best-effort window are held. While selection counted every frame
received within a few microseconds as possibly unwritten and the planned
end of such a held frame carried the 270 ns write wait, the second frame
launched that much after the first had ended, with the wire idle. The model then reported
33 of them as held frames launched late, the worst 1,491.5 ns off its
window open plus the launch latency. ``gate_past`` keeps its flows
unbounded.

10.2 Results
------------

The figures below are from the logs of one ``make test`` run, seeds as in
``dv/tests.list``. The launch target is the spread of section 12.3 of the
interface specification (5.5 ns on 1G, 4.7 ns on 10G) around its fixed
latency plus the port clock to the sampling edge, 93.5 ns on 1G and 42.3 ns
on 10G, as the reference model document gives it in section 3.1.

.. list-table:: Scheduled traffic results
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Result
   * - ``top_sched_fit_1g_sim``
     - the 100-byte frame in its 929 ns window 87.5 ns after the cycle
       start, the 101-byte frame in the second window of the next cycle
       (3,087.3 ns), the class 5 pair at 8,087.4 and 9,015.4 ns, back to
       back; 5,317 gate states agree with the model
   * - ``top_sched_fit_10g_sim``
     - the 102-byte frame in its 97 ns window 37.7 ns after the cycle start,
       the 103-byte frame at 3,037.5 ns of the next cycle, the pair at
       8,037.1 and 8,133.1 ns; 5,286 gate states agree
   * - ``top_sched_step_sim``
     - both steps discard the held frame, port 5 counts 2 time step drops
       as the model predicts, held launches 93.3 to 97.4 ns (1G), schedule
       count captured within 1 ns of the testbench's count. It passes again
       (3,524 checks) with the model's check that the wire does not idle
       while a head could start.
   * - ``top_sched_step_handoff_sim``
     - pass, 85 frames discarded by the six steps, two at once on 33
       port-steps, as counted and as the model predicts, worst launch
       error 5.000 ns (1G) and 4.264 ns (10G), 142 s of processor time
   * - ``top_sched_step_handoff_reduced_sim``
     - pass, 85 frames discarded, worst launch error 5.245 ns (1G) and
       4.049 ns (10G), 135 s of processor time
   * - ``top_sched_change_sim``
     - 26 held 1G launches at 89.3 to 96.6 ns, worst error 4.2 ns (70 at
       89.6 to 98.2 ns, worst error 4.7 ns, before the run was shortened)
   * - ``top_sched_line_10g_sim``
     - 136 frames of 64 and 65 bytes each way in 10 us and 24 from the GMII
       ports to each uplink, no drop. Port 8 sends 9.9988 Gb/s against at
       least 9.9961 Gb/s over 121 waiting frames (8.2 us), port 9 10.0003
       Gb/s against 9.9958 Gb/s over 110 (7.4 us), with 2 and -1 idle bytes
       beyond 12 a gap and backlogs of 21 to 29 frames. The last frames
       left 1,870.6 and 1,932.3 ns after their arrival
   * - ``top_sched_ppm_slow_sim``
     - held launches at -100 ppm: 1G 88.6 to 96.0 ns (worst error 5.0 ns),
       10G 40.8 to 45.9 ns (worst error 3.6 ns)
   * - ``top_sched_ppm_fast_sim``
     - held launches at +100 ppm: 1G 89.9 to 96.3 ns (worst error 3.6 ns),
       10G 39.2 to 44.1 ns (worst error 3.1 ns)
   * - ``top_sched_launch_sim``
     - with best-effort frames of 64 to 1,522 bytes on every port and a
       1,522-byte frame seen leaving ports 1, 8 and 9, held launches (class
       7 and best-effort frames held for their windows): 1G 20 at 88.9 to
       97.3 ns (worst error 4.6 ns), 10G 63 at 37.8 to 46.6 ns (worst
       error 4.5 ns), nine held class 7 frames on port 9 right behind a
       frame of 1,000 bytes or more; 529 frames in, 609 out, 93 s of
       processor time. Without the flow bound it took 98 s, with 100 held
       10G launches, because the longer backlog drained through more
       windows
   * - ``top_sched_phase_sim``
     - passes (3,800 checks, 39 s of processor time). Window opens by
       third of the core cycle 71, 71 and 66. 1G 128 held launches at 88.7
       to 98.4 ns, mean 93.571 ns, standard deviation 2.504 ns, standard
       error 0.221 ns, 0.071 ns off 93.5 ns against a bound of 0.665 ns.
       10G 80 at 38.0 to 46.6 ns, mean 42.382 ns, standard deviation
       2.074 ns, standard error 0.232 ns, 0.082 ns off 42.3 ns against
       0.690 ns
   * - ``top_sched_launch_reduced_sim``
     - with the same traffic in the build without stream filtering and
       shaper, held launches: 1G 21 at 89.0 to 97.4 ns (worst error 4.5 ns),
       10G 68 at 38.4 to 46.1 ns (worst error 3.9 ns), ten held class 7
       frames on port 9 right behind a frame of 1,000 bytes or more; 525
       frames in, 605 out, 82 s of processor time. An earlier run failed only its stimulus check,
       because no frame of 1,500 bytes or more had left port 1, so the test
       now posts one 1,522-byte frame into each scheduled port and uplink.
   * - ``top_sched_tx_enable_sim``
     - passes (3,597 checks). The mid-frame clears cut port 3 after 432
       bytes and one ``gmii_tx_er`` byte, 1.27 us after the clear, and port
       8 after 304 bytes, seven error characters and a terminate, 166 ns
       after it. The clears 64 and 65 ns before a window cut the staged
       frame after 56 bytes, with its SFD 3.9 ns (port 3) and 3.2 ns (port
       8) off its launch. 40 held 1G launches leave 90.1 to 98.0 ns after
       their windows open (worst error 4.5 ns) and 82 10G launches 39.8 to
       46.1 ns (worst error 3.8 ns). ``TX_ABORT`` reads 2 on both ports and
       ``LQ_EGR_ABORTS`` 2 on port 3 and 4 on port 8, two frames discarded
       at a clear
   * - ``top_sched_tx_enable_bounded_sim``
     - passes (3,241 checks). The mid-frame clears cut port 3 after 432
       bytes and port 8 after 480, the clears before a window cut the staged
       frame after 56 bytes on both ports. 26 held 1G launches leave 89.1 to
       96.5 ns after their windows open (worst error 4.4 ns) and 50 10G
       launches 38.2 to 44.5 ns (worst error 4.1 ns). ``TX_ABORT`` reads 2 on
       both ports and ``LQ_EGR_ABORTS`` 2 on port 3 and 4 on port 8. With
       the write wait still in a held frame's planned end it failed with 34
       errors in 3,218 checks (section 10.1)
   * - ``top_sched_gate_past_sim``
     - passes with 14,067 checks: both requests take R + 36,864 ns, the
       pending flag is clear 500 ns after each new list starts, 0 of 82,292
       compared gate states differ from the model, 2,806 of them between
       the latest change time and the new list's start, and the held frames
       of the new lists' first three windows leave 89.9 to 93.2 ns (1G) and
       39.3 to 44.9 ns (10G) after their windows open
   * - ``top_sched_fill_sim``
     - passes with 3,578 checks. Worst class 7 launch error 4.6 ns (1G,
       sent before the launch) and 4.3 ns (1G, after the stamp), 3.4 ns
       (10G, after the stamp) and -2.4 ns (10G, before the launch)
   * - ``top_sched_train_sim``
     - passes with 4,015 checks, no frame refused from the window it
       fills. Worst class 7 launch error 1.940 ns after 1G trains,
       -3.042 ns after 1G chains, 3.121 ns after 10G trains, held first
       frames -4.023 ns (1G) and 4.535 ns (10G)
   * - ``top_sched_fill_reduced_sim``
     - passes with 3,491 checks. Worst class 7 launch error 4.3 ns and
       4.0 ns (1G), 3.9 ns and -2.5 ns (10G)
   * - ``top_sched_fill_ppm_sim``
     - passes with 5,034 checks in 83 s of processor time. With the core
       clock fast and the transmit clocks slow, port 1 sends ten of its
       eleven frames in the window and the eleventh at the next cycle's
       open, four drawn 1G trains sized at 100 ppm each leave their last
       frame for the later window, and every other train fits whole (69 1G
       and 24 10G frames in their windows, 5 refused, every one that could
       not fit). Worst class 7 launch error 2.9 ns (1G) and -3.0 ns (10G).
       The other way, 81 1G and 20 10G frames leave in their windows, four
       of them beyond the plan, and the worst class 7 error is 3.9 ns (1G)
       and -3.4 ns (10G)
   * - ``top_sched_fill_ppm_reduced_sim``
     - passes with 4,933 checks in 79 s. Core fast: 71 1G and 19 10G frames
       in their windows, 5 refused, worst class 7 error 3.6 ns (1G) and
       -0.3 ns (10G). Core slow: 78 1G and 19 10G frames, five beyond the
       plan, worst class 7 error 3.5 ns (1G) and -1.7 ns (10G)
   * - ``top_sched_host_gate_sim``
     - passes with 3,470 checks in 80 s of processor time. 12 gated frames
       leave in their windows and the 4 frames too many leave at the next
       window's open. No beat lies after a close at ``m_axis``, and every
       last beat lies at least 261.0 ns before it. The first beats of the
       10 held frames and the 6 class 7 frames lie 6.2 to 8.8 ns after
       their windows open, a worst error of 4.3 ns against 4.5 ns of the
       host band
   * - ``top_sched_host_gate_reduced_sim``
     - passes with 3,411 checks in 77 s. 13 gated frames in their windows,
       4 refused and sent at the next open, every last beat at least
       272.8 ns before its close, first beats 6.0 to 8.9 ns after window
       open (worst error 4.4 ns)

The long list runs ``sched_train`` at the nine pairs of core and transmit
clock offsets (``make test-long TESTS=top_sched_train_core_*_sim``, seeds
831 to 839). The table below gives the worst launch error of each kind of
held frame against window open plus the launch latency, the frames refused
from the window they fill and the widest gap before an unheld frame. A
clock at -100 ppm runs fast, so the wire lasts longest in the schedule
count with the core at -100 ppm and the transmit clocks at +100 ppm. Every
class 7 SFD lay within one port clock, and no frame ended later than
92.0 ns (1G) or 9.0 ns (10G) before its close plus the launch latency,
where the 12-byte gap of an exactly filled window takes 96 ns and 9.6 ns.

.. list-table:: Worst launch errors of sched_train by clock pair (ns)
   :header-rows: 1
   :widths: 16 14 14 14 14 14 14

   * - Core, transmit (ppm)
     - 1G class 7 after trains, chains
     - 1G held first frames
     - 10G class 7 after trains, chains
     - 10G held first frames
     - Frames refused, 1G and 10G
     - Widest gap before an unheld frame, 1G and 10G (bytes)
   * - -100, -100
     - 3.910, -4.082
     - 4.881
     - -3.516, -3.580
     - -3.916
     - 0, 0
     - 12, 20
   * - -100, 0
     - -4.958, 4.890
     - -4.728
     - -4.280, -3.529
     - -4.434
     - 0, 0
     - 12, 19
   * - -100, +100
     - 2.863, -3.903
     - -4.172
     - -4.213, 2.668
     - -4.210
     - 0, 0
     - 13, 23
   * - 0, -100
     - -4.667, -3.716
     - -4.892
     - -3.479, -1.619
     - -4.139
     - 0, 0
     - 13, 21
   * - 0, 0
     - 4.865, -5.102
     - -5.102
     - -4.169, -2.970
     - -3.969
     - 0, 0
     - 12, 23
   * - 0, +100
     - 3.132, 3.667
     - 4.751
     - 3.292, 3.959
     - 3.372
     - 0, 0
     - 12, 20
   * - +100, -100
     - -3.995, -4.276
     - -4.846
     - 2.633, 2.198
     - -3.750
     - 0, 0
     - 13, 22
   * - +100, 0
     - 3.728, -3.415
     - 4.976
     - 3.869, 1.505
     - 4.109
     - 0, 0
     - 13, 25
   * - +100, +100
     - 3.900, 4.975
     - -5.028
     - 4.074, 3.449
     - 3.304
     - 0, 0
     - 13, 19

The launch targets are 5.513 ns (1G) and 4.708 ns (10G). Every run passes.
Each run held 7 or 8 class 7 frames after 1G trains, 16 to 24 after 1G
chains, 56 to 83 held first frames on 1G, 13 or 14 class 7 frames after
10G trains, 4 or 5 after 10G chains and 23 to 29 held first frames on 10G,
and every train left whole in the window it fills. The first unheld frame
after a held 10G frame often left after a gap of more than the 15 byte
times that the deficit idle count allows (known issues, gap after a held
frame). These runs are
not in continuous integration. ``top_sched_train_sim`` of ``dv/tests.list``
runs the pair at -100 and +100 ppm with rounds of 100 us.

Two more runs of ``sched_phase`` outside the list gave the results in the
table below. Pooled over the three runs, the mean held launch lies
0.112 ns above the nominal latency on 1G (768 launches, standard error
0.089 ns) and 0.201 ns above it on 10G (480 launches, 0.093 ns). The
structural figures of section 12.3 of the interface specification therefore
hold at random window phases within about two standard errors, and the
measured deviation of one launch agrees with the one the section implies.

.. list-table:: Held launch means at random window phases
   :header-rows: 1
   :widths: 22 13 13 13 13 13 13

   * - Run
     - 1G launches
     - 1G mean
     - 1G deviation
     - 10G launches
     - 10G mean
     - 10G deviation
   * - seed 254 (``dv/tests.list``)
     - 128
     - 93.571 ns
     - 2.504 ns
     - 80
     - 42.382 ns
     - 2.074 ns
   * - seed 255
     - 128
     - 94.132 ns
     - 2.394 ns
     - 80
     - 42.198 ns
     - 2.208 ns
   * - seed 256, ``+cycles=16``
     - 512
     - 93.492 ns
     - 2.493 ns
     - 320
     - 42.606 ns
     - 2.010 ns

The seed 255 run passed with its 1G mean 0.632 ns off against a bound of
0.665 ns, and the seed 256 run with its 10G mean 0.306 ns off against
0.348 ns. The second run took 36 s of processor time and the third 57 s.

With the model checking that an Ethernet wire does not idle while a head
could start, ``top_sched_step_sim`` (3,524 checks), ``top_sched_launch_sim``
(3,871, held launches as above), ``top_load_sweep_sim`` (3,673) and
``top_load_mix_sim`` (3,642) pass on the integrated tree.

``top_sched_far_sim`` (``make test-long``, seed 246) requests a change 3 s
ahead and closes class 7 for 2.2 s. The time base is set close to each
interesting instant instead of simulating seconds, and the model solves
each span between two sets when it maps a schedule count to simulation
time. After the change takes effect, the class 7 frame leaves in the 50 us
window, the waiting frame stays through the closed 2.2 s entry and leaves in
the first cycle after the second set, and 35,428 gate states polled from
the first set to 100 us after the change agree with the model. The five
held launches of port 6 leave 93.97 to 99.13 ns after window open, a worst
error of 5.63 ns. The run takes about 7 minutes of processor time.

While the gates are closed for the restart after a set, the model accepts
a best-effort frame that follows the frame on the wire at the landing, or
another such frame, by less than 15 byte times and two port clocks, as
section 11.3 allows.

11 Credit shaper
================

11.1 Tests
----------

The shaper tests set the time base as the scheduled traffic tests do, write
the shaper registers of section 13.1 of the interface specification and read
each one back. The reference model checks every frame of a shaped queue
against the earliest and latest SFD that its due time allows (the reference
model description, section 9). On the ports that a test watches, every frame
that no shaper may hold back is checked against its arrival and the frames
before it on the wire. At the end every frame sent must have been checked.
The tests are listed in the following table.

.. list-table:: Credit shaper tests
   :header-rows: 1
   :widths: 20 45 35

   * - Test
     - Stimulus
     - Checks
   * - ``top_shaper_mix_vlt``
     - Port 2 (1G) shapes class 5 from port 0 (Ta 200 Mbit/s, Tp
       640 Mbit/s, M 400) and class 3 from port 1 (400, 640, 3,200). Port 9
       (10G) shapes class 4 from port 8 (1,000, 1,600, 3,000) and class 6
       from port 4 (500, no peak bucket, 600). Each class sends a burst of
       64, 65, 100 to 300 and 1,518-byte frames beyond M and a second one
       before its levels have drained. Classes 1 of port 2, 2 of port 9 and
       0 of port 7 carry unshaped frames throughout.
     - Every shaped frame within its window. No unshaped frame on ports 2,
       7 and 9 held back. The first burst of each class leaves its last
       frame at the largest of t_j + sum(L) x Ta - B over the frames j
       before it, within the spread of the departure estimate, and the rate
       is printed against Ta. A frame j after the first raises that time
       when the average level emptied before its charge.
   * - ``top_shaper_reduced_sim``
     - The stimulus of ``top_shaper_mix_vlt`` in the reduced build.
     - Every shaper register access answers SLVERR and no frame of any
       class on ports 2, 7 and 9 is held back.
   * - ``top_shaper_gate_sim``
     - Port 1 runs a 20 us cycle with class 3 open for 14 us and closed for
       6 us. Class 3 (400, 640, 1,500) is kept queued across several
       closings with 24 frames of 64 to 145 bytes and one of 1,518 bytes.
       Class 0 carries unshaped frames.
     - Every class 3 frame within its window, so the levels must drain
       while the gate is closed, and the gate check of section 10.1 on
       every frame.
   * - ``top_shaper_writes_sim``
     - Class 5 of port 2 stays queued while its Ta, Tp and M are raised and
       then lowered. Class 4 of port 9 is set to a Ta below its Tp and back.
       Class 3 of port 2 and class 4 of port 9 are disabled for 10 us with
       frames queued, then enabled, and a second burst follows.
     - Every frame within its window under the old, the new or mixed
       settings of section 13.7. No frame of a disabled shaper held back.
       The second burst against the kept levels and due time.

11.2 Results
------------

The figures below are from the logs of one ``make test`` run, seeds as in
``dv/tests.list``. The processor time is about two minutes for each test on
the simulator and 415 s for ``top_shaper_mix_vlt`` on the Verilator model
with coverage, most of it in the core reset sweep and the 60 us of set-up
before the traffic.

.. list-table:: Credit shaper results
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Figures
   * - ``top_shaper_mix_vlt``
     - Every shaped frame within its window, 144 of 144 shaped frames
       checked against their latest SFD. First bursts after the burst
       allowance: class 5 of port 2 at 199.3 Mbit/s and class 4 of port 9 at
       999.5 Mbit/s, each against its Ta. Steady rates of class 4 of port 9
       997.2 and 1,000.1 Mbit/s and of class 6 of port 9 500.0 and
       500.2 Mbit/s. These figures come from Verilator, whose random draws
       differ from the simulator's.
   * - ``top_shaper_reduced_sim``
     - Every shaper register answers SLVERR, and all 180 frames of ports 2,
       7 and 9 leave unheld.
   * - ``top_shaper_gate_sim``
     - 24 class 3 frames of port 1 shaped across the gate closings, 23
       checked against their earliest and all against their latest SFD
   * - ``top_shaper_writes_sim``
     - of 115 frames on the two ports, 88 checked as shaped; the rest were
       sent unshaped while disabled or met an enable change and are left
       unchecked

11.3 Out of reach
-----------------

The expiry of section 13.5 of the interface specification needs 2^30 ns,
about 1.07 s, without a departure, and the count wrap 2^32 ns. The
simulator runs the whole switch at 1 to 2 us of simulated time per second
of processor time, so neither can be reached at the top level. The model
computes in unbounded time and leaves the expiry sweep out, as section 13.5
allows, and every test keeps the levels far below 2^30 ns. The top-level
tests do reach the expired flags that the core reset sets, because the first
departure of every queue must start from empty levels. The unit testbench of
transmission selection moves the monotonic count ahead and covers expiry and
the count wrap.

12 Bus against pipeline, stamps and full FIFOs
==============================================

These tests are in ``dv/top/lq_top_tests_v3.svh``. They make a register
access meet the pipeline on one counter or table entry, and they pair
receive stamps with frames that the MAC loses or that a full FIFO refuses.

12.1 Tests
----------

The tests are listed below.

.. list-table:: Bus against pipeline and stamp tests
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Checks
   * - ``v3_counter_race``
     - Ports 0, 1, 4 and 5 send at 1G line rate and port 8 at 10G while 23
       counters are read in turn with no bus delay: RMON receive and
       transmit counters of five ports, drops for FCS, SDU and VLAN, the
       residence drops of queue 48 behind a closed gate, MATCH, PASS and SDU
       of two stream filters, the green count of a meter, and
       ``LQ_FWD_LEARNED`` and ``LQ_FWD_ENTRIES`` while port 1 sends from a
       new source in every frame. Each read must lie between the count due
       before the read started and the count of events that had begun by its
       response, no count may go back, every counter must move in at least
       two reads, and the final counts must be exact.
   * - ``v3_aging_period``
     - With learning off, eight dynamic entries with the age flag clear sit
       in sets 256 apart, and the sweep must remove one every 256 steps,
       where a step is ``LQ_FWD_AGE_STEP`` or 16 if that is smaller. The
       intervals are timed by back-to-back reads of ``LQ_FWD_AGED`` at steps
       1 and 21 (within 28 cycles), and by back-to-back lookups at step 1
       (within 40 cycles). Each removal must be of the next probe in order.
   * - ``v3_aging_race`` (``dv/tests_long.list``)
     - The sweep period is measured between two removals of one entry at
       ``LQ_FWD_AGE_STEP`` 1, timed by reads of ``LQ_FWD_AGED``. Before
       each round the visit is timed by back-to-back lookups of an entry it
       removes. In six later periods
       two keys of the visited set are inserted, one with the age flag set
       and one with it clear, the first at -60 to +60 cycles from the visit
       and the second right after it. With the flag set the entry must stay and
       nothing is aged. With it clear the entry is either kept with the flag
       clear or removed and counted once in ``LQ_FWD_AGED``.
       ``LQ_FWD_ENTRIES`` must agree, a later insert seen by the visit
       implies that the earlier one was seen too, a static entry of the set
       is never touched, and each key must meet the visit on both sides.
   * - ``v3_tsf_full_irq``
     - The receive FIFOs of ports 3 and 8 and the transmit FIFOs of ports 6
       and 9 each filled by eight PTP frames to or from the host. A ninth
       frame must leave ``PTP_TS`` clear and the irq pin low, because no
       entry is added. After one pop a tenth frame raises ``PTP_TS``, and the
       FIFO gives the seven older entries and the tenth with their own
       stamps.
   * - ``v3_stamp_losses``
     - Port 8 starts every frame in lane 4. A PTP frame with only its
       terminate as gap starts in the terminate's word, 2 to 4 bytes after
       it, and must be lost and counted in ``RX_PREAMBLE``. A frame after a
       gap of exactly 5 bytes must be received. Port 2 receives two bad
       preambles and a carrier without an SFD back to back between PTP
       frames, twice. Every FIFO entry and ingress time must be its own
       frame's, and ``RX_PREAMBLE`` must count every lost frame.
   * - ``v3_ptp_etype``
     - ``LQ_PARSE_PTP_ETYPE`` set to 0x88B6. Frames of that type between
       the uplinks, untagged and with a C-tag, from the host to port 9, from
       port 8 to the host and from port 1 to port 5 must be stamped in the
       receive and transmit FIFOs, and 0x88F7 frames among them must not.
       ``m_axis_tuser[39]`` must follow the programmed type. With 0x88F7
       written back, 0x88F7 frames are stamped again and 0x88B6 frames are
       not.

The specification gives no time from a frame's last byte to its RMON or
drop count. ``v3_counter_race`` therefore requires a count only 2 us after
the event, which is well above the commit latency and the 80-cycle rule of
the filter counters. A count may appear from the frame's last byte at the
ingress pins, or from two port clocks before the transmit model sees the end
of the frame. A residence drop is due from the SFD plus the bound and
required 2 us after that plus the same margin. Reads of the filter and meter
counters go around the model, so both are read again through it before the
end check.

12.2 Results
------------

The figures below were measured with two or three runs at once on a loaded
machine, so the wall times are upper bounds.

.. list-table:: Bus against pipeline and stamp runs
   :header-rows: 1
   :widths: 30 46 24

   * - Run
     - Result
     - Time
   * - ``top_v3_counter_race_sim``
     - 1,437 reads of 23 counters in 45.6 us of traffic, every counter
       seen moving, 8,817 checks, no error
     - 232 s wall, 110 s processor
   * - ``top_v3_aging_period_sim``
     - removals 4,095 and 4,100 core cycles apart at step 1 (4,096 due),
       5,375 and 5,375 at step 21 (5,376 due), 4,100 under lookups, 7,547
       checks, no error
     - 336 s wall, 120 s processor
   * - ``top_v3_aging_race_sim``
     - measured before steps below 16 acted as 16, not run since. Quiet
       period 8,195 cycles. Inserts 60 to 6 cycles before the visit
       were seen by it (removed or cleared), inserts 12 or more cycles after
       it were not, in either key order. 14,302 checks, no error
     - 12 min 49 s wall, 5 min 14 s processor
   * - ``top_v3_tsf_full_irq_sim``
     - 40 FIFO entries read, ``PTP_TS`` clear after each refused ninth
       frame, stamps within -2.3 to +1.1 ns, no error
     - about 5 min wall
   * - ``top_v3_stamp_losses_sim``
     - 6 frames lost to a gap of 2 to 4 bytes on port 8 and 6 preamble
       faults on port 2, each counted in ``RX_PREAMBLE``, 39 FIFO entries
       all paired with their own frames, no error
     - 359 s wall, 133 s processor
   * - ``top_v3_ptp_etype_sim``
     - 41 FIFO entries read, 10G receive and transmit stamps within -1.5 to
       +1.9 ns, no 0x88F7 frame stamped while 0x88B6 was programmed, no
       error
     - 311 s wall, 99 s processor

12.3 Failures
-------------

No test of this section fails. ``v3_aging_race`` times each visit by
lookups and aims at the next one a quiet period later, because a table
operation can delay a single visit by up to 16 cycles. It checks the order
of inserts and visits whatever the period is.

12.4 Specification
------------------

Section 15.1 of the interface specification now gives the outcome of a
counter read that meets an increment and the 2 us within which an event is
counted, which ``v3_counter_race`` checks. Section 6.5 orders a visit of the
aging sweep against a register operation on the same set as it orders a
learn request, and section 16 gives the entries that a full event FIFO
keeps.

13 Uplink lengths, XGMII errors, host and gate refusals
=======================================================

``top_v4_faults_sim`` (``dv/top/lq_top_tests_v4.svh``) runs four short
phases on one switch. Static MAC entries in VLAN 1 send the frames of port
8 to port 9 or to the host, so nothing is flooded, and port 3 carries no
frame while its gate list is changed. Each phase reports its errors under
its own name (``phase 1`` to ``phase 4``), besides the scoreboard, and the
end check drains for at most 20 us, so that a phase that failed costs
little.

13.1 Phases
-----------

The phases are listed below.

.. list-table:: Phases of top_v4_faults_sim
   :header-rows: 1
   :widths: 12 88

   * - Phase
     - Stimulus and checks
   * - 1
     - Port 8 with ``LQ_MAC_MAXLEN`` 2,047 (written between
       ``LQ_MAC_CTRL`` = 2 and 3) receives frames of 2,045, 2,046 and
       2,047 bytes that start in lane 0, the same lengths from lane 4 and
       lane 4 frames four bytes shorter, all with a good FCS and to port 9.
       With 1,526 it receives 1,525 and 1,526 bytes in the same three ways.
       Every frame must leave port 9 with its bytes unchanged and an FCS
       equal to the zlib CRC-32 of the bytes sent. The SFD lane of every
       frame is checked as stimulus.
   * - 2
     - Lane 4 frames of 64 to 200 bytes whose frame byte 0, 1, 2 or 3 (in
       the SFD's word) is replaced by the error character, four on port 8
       and two on port 9, then the error in bytes 4 and 7 of lane 4 frames
       and lane 0 frames. After each batch ``RX_PHY`` and
       ``LQ_BUF_DROP(p, 4)`` must move by the number of error frames of
       the port and ``RX_FCS``, ``RX_RUNT``, ``RX_FRAMES`` and the FCS and
       RUNT drops not at all (interface specification, section 4.1).
   * - 3
     - ``LQ_HOST_CTRL`` = 0x1, four frames of 64 to 200 bytes from port 8 to
       the host, and 0x3 again 5 us after the last. Nothing may appear on
       ``m_axis``, ``LQ_EGR_ABORTS`` of port 10 must move by 4, the step,
       copy and residence drops of port 10 not at all, queue 80 must be
       empty with no charge, and every chunk free (section 14.2). A frame
       sent after the enable must reach ``m_axis``.
   * - 4
     - Port 3 with ``LQ_GATE_CTRL`` = 1 and a one-entry list (mask 0xFF,
       interval and cycle 1,000 ns, change time 0). Bases of the captured
       count plus 2^62 + 2^40, 2^62 + 2^60 and 2^63 - 2^40 ns must be
       refused: ``LQ_GATE_STATUS[0]`` clear and GATE_ERROR raised 400
       cycles after ``LQ_GATE_CMD`` = 1, and the administrative registers
       answer OKAY. A base of plus 2^62 - 2^40 ns must be pending and
       raise no GATE_ERROR (section 10.2).

13.2 Results
------------

The run below was made with two runs at once on a loaded machine.

.. list-table:: Fault phase run
   :header-rows: 1
   :widths: 30 46 24

   * - Run
     - Result
     - Time
   * - ``top_v4_faults_sim``
     - Fails in every phase: 10 of the 15 frames of phase 1 leave 8 bytes
       short with a new valid FCS (every frame at 2,045 to 2,047 and 1,525
       to 1,526 bytes, from lane 0 and lane 4, while the lane 4 frames four
       bytes shorter leave whole), the six lane 4 frames with the error in
       bytes 0 to 3 are counted as FCS, the four copies to the disabled host
       port are counted nowhere, and all three far bases are taken and
       leave the change pending. 77 errors.
     - 127 s wall, 43 s processor
