=======================================
Lacquer-TSN reference model
=======================================

1 Design
========

The reference model is one C file (``dv/model/lq_ref.c``) behind the DPI
interface of ``dv/model/lq_ref.h``. It is written from the interface
specification, the register header and the table set hashes alone. The
testbench mirrors every completed register write into it, reports every frame
it drives in once the last byte has entered the pins, and hands over every
frame it sees leave. The model answers whether each frame was expected on that
port in that order, and it predicts the counters. Expected frame checks
sequences come from zlib's ``crc32``, which the model loads at run time, so a
file list needs no linker option.

The model keeps no cycle state. A frame is processed when it is reported, at
its end time, and every decision that depends on when something happened
inside the switch is evaluated over a time window. Where every instant in the
window gives the same outcome, the outcome is predicted. Where they differ,
the outcome is free: the frame may be sent or not, and each counter it would
touch is predicted as a range. A later observation settles a free outcome. A
copy seen on the wire was admitted, and a copy overtaken by a later frame of
its queue, which it could not have followed, was dropped.

Occupancy is bounded from both sides. A copy surely holds its chunks once its
frame's last byte is charged and while it cannot have been released. A copy in
a queue whose port cannot send (transmit domain in reset, transmit disabled, or
its class gate fixed closed) cannot be released, so tests that hold an egress
port fill its queues with exact predictions. A copy in a draining queue may be
released from its commit until it is seen on the wire.

The scoreboard class ``lq_scoreboard`` (``dv/tb/lq_scoreboard.svh``) wraps the
DPI calls for the testbench. Its ``final_check`` task waits for every expected
frame, then reads every register the model knows over the register bus and
compares each with the model.

1.1 Interface
-------------

The functions below are the model's interface. Those after
``lq_ref_drops`` were added to the fixed set for the scoreboard and the
self-test.

.. list-table:: DPI functions
   :header-rows: 1
   :widths: 30 70

   * - Function
     - Use
   * - ``lq_ref_init``
     - Build (stream filtering, shaper) and reset of all state.
   * - ``lq_ref_reg_write``
     - Mirror of a completed register write, table commands included.
   * - ``lq_ref_reg_known``, ``lq_ref_reg_expect``
     - Whether a register is predicted now, and its lowest predicted value.
   * - ``lq_ref_time``
     - Advances time (picoseconds). Runs residence bounds and aging.
   * - ``lq_ref_rx_frame``
     - A frame in, with FCS on Ethernet ports, PHY error flag, SFD and end time.
   * - ``lq_ref_tx_frame``
     - A frame out. Returns 0 on a match, else an error with its text.
   * - ``lq_ref_pending``
     - Frames that must still leave a port (held queues and free outcomes excluded).
   * - ``lq_ref_drops``
     - Sure drops of one reason over all ports.
   * - ``lq_ref_reg_check``
     - Whether a read value is acceptable (ranges, free fields).
   * - ``lq_ref_status``, ``lq_ref_status_text``
     - Count and first text of conditions the model does not predict.
   * - ``lq_ref_rx_lost``
     - A frame lost before the core: receive reset, preamble fault, early start.
   * - ``lq_ref_tx_hold``, ``lq_ref_tx_abort``
     - A transmit domain held in reset, and a frame cut off by that reset.
   * - ``lq_ref_held``
     - Frames queued to a port, held or not.
   * - ``lq_ref_mac_hash``, ``lq_ref_str_hash``
     - The table set hashes.
   * - ``lq_ref_tx_bytes``
     - ``lq_ref_tx_frame`` on a plain C array.

2 Coverage
==========

The model predicts the functions in the table below.

.. list-table:: Predicted functions
   :header-rows: 1
   :widths: 25 75

   * - Function
     - Prediction
   * - Receive checks
     - Status order PHY, OVER, RUNT, FCS. Host frames: RUNT below 60, OVERSIZE
       above port 0's maximum less 4. Receive RMON counters and drop counters.
   * - Classification
     - Untagged, C-tag, S-tag (``LQ_PARSE_STAG_TPID``), double tag, priority
       tag, PVID and default PCP, PCP to class map, PTP EtherType.
   * - Forwarding
     - MAC table with the set hash and lowest-way rule, learning at commit for
       good frames, moves, static entries, set full, all table operations,
       aging between one and two sweep periods, VLAN membership and ingress
       filtering, forwarding state, group masks, flooding, source pruning,
       direct host frames.
   * - Stream filtering
     - Stream identification by destination then source, maximum SDU,
       block-on-oversize, filter counters match, pass and SDU.
   * - Admission
     - Reserved chunks, dynamic threshold, descriptors (reserved and the port
       pool), THRESH and DESC reasons, partial packet discard.
   * - Queues
     - Order per queue with the free order of the interface specification,
       section 9.3. Classes of one port have no order.
   * - Residence bound
     - Removal between the bound and the bound plus 2 us, sending allowed
       while selection may have chosen the frame first.
   * - Egress
     - Tag removal and insertion, PCP rewrite, padding to 60 bytes, new FCS,
       host ``m_axis_tuser`` bits 63 to 32, transmit RMON counters, transmit
       aborts.

3 Timing windows
================

The windows of the table below are the model's own bounds where the
specification gives none. Each widens the set of free outcomes, never the
set of predicted ones.

.. list-table:: Timing windows
   :header-rows: 1
   :widths: 30 20 50

   * - Window
     - Value
     - Use
   * - Order window
     - 25 cycles
     - Frames of two ports ending this close may be appended in either order.
   * - Commit
     - 80 cycles
     - Last byte to commit.
   * - Decision
     - 14 byte times to 96 byte times plus 100 cycles after the SFD
     - Admission decision and destination lookup.
   * - Charge
     - 24 cycles
     - Last byte to the last chunk charged.
   * - Free after PPD
     - 128 cycles per 64 chunks
     - A dropped frame's chunks stay charged.
   * - Learn
     - 2 us
     - Commit to the table update.
   * - Aging slack
     - 200 ppm of the period, one step, the learn window
     - Around one and two sweep periods.
   * - Residence
     - bound plus 200 ppm, plus 2 us, plus selection (lead time and one
       longest frame; unbounded on the host port)
     - Latest send or removal.

A destination lookup that meets a table change or an aging visit inside its
window cannot be predicted, and the model reports it through
``lq_ref_status``. Tests leave 3 us between a frame and the first frame that
depends on what it taught the table.

4 Not modelled
==============

Flow meters, stream gates, the credit shaper, timestamps and the time base,
and gate control lists are not modelled in the C model. The time base and
the timestamps are predicted by the testbench's own time model
(``dv/tb/lq_time_model.svh``, section 8). Their registers are unknown to the
model, so the scoreboard never compares them. A frame that reaches a stream
gate or a flow meter, a running gate list, and a residence bound behind an
enabled shaper are reported through ``lq_ref_status``, which fails the test.
Launch windows are checked nowhere yet. The hook is ``launch_window`` in the
model, called for every frame seen, where the window (gate open time plus the
fixed latency of the port kind, within one port clock) is to be computed once
gate lists are modelled. After a time step or set the step drop counters are
no longer predicted.

Also not predicted are ``LQ_BUF_FREE`` (the write engines' prefetched chunks
are not specified), the interrupt status, the time base and timestamp FIFO
registers, the learn queue running full, and receive FIFO overflow.

5 Assumptions
=============

The specification leaves the questions below open. Each assumption is a
compile switch of the model, so a different answer is a rebuild.

.. list-table:: Questions and assumptions
   :header-rows: 1
   :widths: 35 40 25

   * - Question
     - Assumption
     - Switch (default)
   * - Which chunk count does the reserve test of section 8.2 use, given that
       the frame length is unknown at the decision?
     - The frame's own chunk count.
     - ``LQ_REF_RESERVE_MAX_FRAME`` (0)
   * - How is T = 2^k x (S - U) compared for negative k?
     - o < (S - U) shifted right by -k.
     - ``LQ_REF_SHIFT_EXACT`` (0)
   * - Which counter takes a copy refused by both the threshold and the
       descriptors?
     - The threshold.
     - ``LQ_REF_DESC_BEFORE_THRESH`` (0)
   * - Does a frame of a non-forwarding port issue its learn request?
     - Yes, as the frames dropped for VLAN do.
     - ``LQ_REF_LEARN_WHEN_PORT_OFF`` (1)
   * - Do filter counters count identified frames dropped earlier (PORT_OFF,
       VLAN, NO_DEST)?
     - No.
     - ``LQ_REF_FILTER_COUNT_AFTER_HEADER`` (1)
   * - What does a disabled transmit MAC do with its queues?
     - It keeps them, as a transmit reset does.
     - ``LQ_REF_TX_DISABLE_HOLDS`` (1)
   * - Is U the sum over queues of their shared occupancy, or physical chunks
       (a multicast frame counted once)?
     - Sum over queues, as in the dynamic threshold literature.
     - none
   * - How long after its last byte are a frame's chunks charged, and after a
       PPD drop freed? How long from commit to a learned entry?
     - The windows of section 3.
     - constants
   * - Does a direct host frame pass stream identification?
     - Yes. The specification settles it in section 6.4.
     - none
   * - Is a disabled receive's frame counted anywhere?
     - No.
     - none
   * - Is a preamble byte other than 0x55 a preamble fault?
     - No, only a missing SFD or an empty preamble.
     - scoreboard
   * - Does insert take the valid bit from ``LQ_MACT_DATA``?
     - No, an inserted entry is always valid, and its other fields come from
       the data register.
     - none
   * - What is ``LQ_MACT_STATUS`` index after a failed insert, a delete that
       found nothing, or a flush?
     - Unspecified, not compared.
     - none

6 Self-test
===========

``dv/model/lq_ref_selftest.c`` drives the model with hand-built frames and
compares with values worked out by hand from the specification. The MAC table
hash there is computed bit by bit from the key layout, apart from the model's.
It is built with the host C compiler against zlib and the ``svdpi.h`` of
Verilator, and its last line is TEST PASSED or TEST FAILED. Its cases are
listed below.

.. list-table:: Self-test cases
   :header-rows: 1
   :widths: 25 75

   * - Case
     - Checks
   * - Registers
     - Reset values, masks, capability of both builds, unknown stub registers.
   * - Flood and learn
     - Flood, learning, unicast, move, NO_DEST, group source, RMON counters.
   * - VLAN
     - Ingress filtering drops, filtering off, forwarding state, PORT_OFF.
   * - Receive checks
     - Runt, FCS, runt with bad FCS, oversize, PHY error, no learning from
       bad frames, a 1,522-byte frame.
   * - Tag edits
     - Double tag with the outer tag removed and a new FCS, C-tag insertion,
       PCP rewrite, padding after tag removal.
   * - Set full
     - Hash values by hand, five keys of one set (four learned, one refused),
       read, insert into a full set, delete and lowest way, static entry kept
       by learning and flush.
   * - Reserve and threshold
     - 256 frames to the threshold with k = 7, reserve admitting past the
       threshold, PPD, an exact fill of the shared pool, ordered drain.
   * - Descriptors
     - Port pool exhausted by a class 7 reserve, DESC drops.
   * - Threshold boundary
     - Occupancy equal to T is refused, and two overlapping ports make the
       last two outcomes free.
   * - Aging
     - Entries alive within one period, free between one and two, gone after.
   * - Stream filter
     - Destination and source streams, maximum SDU, blocking and unblocking,
       filter counters.
   * - Order and residence
     - Free order of two ports, strict order of one 10G port, removal of a
       held frame, send inside the tolerance settling the count.
   * - Host port
     - Host copy with its tuser, double-tagged PTP frame, direct frame,
       host runt.

7 Weaknesses
============

Free outcomes are tracked one frame at a time. Two overlapping frames near a
threshold may both be accepted as sent, although at most one of them can be
admitted. A free outcome settled later does not tighten the decisions made
after it. The pending check covers only queues that drain, so a held queue is
checked through ``LQ_OQ_DEPTH`` alone. A register operation and a learn
request on one set are applied in the order the testbench reports them,
although the specification leaves their order free. Inter-class order and
every timing (launch windows, latency) are outside the model.

8 Time base model
=================

The time base is predicted by a SystemVerilog model of its own, written from
section 16 of the interface specification. It needs the core clock edges,
which the transaction-level C model does not see. The model counts the edges
and decodes the completed register writes at the AXI4-Lite pins, and it
answers with the PTP time at any instant, interpolated between two edges.
``dv/tb/README.rst`` describes its use. Its rules are given in the following
table.

.. list-table:: Time model rules
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Rule
   * - Every core edge
     - The time advances by the addend, ``LQ_TIME_ADDEND_NS`` plus
       ``LQ_TIME_ADDEND_FRAC`` / 2^32 ns. Seconds are the time over 10^9 ns.
   * - Set
     - The time equals the operand, fraction zero, at the edge that completes
       the write of ``LQ_TIME_CMD``. Before the first set the time is unknown.
   * - Step
     - The offset is added. Either time is accepted from 64 edges before the
       write to 41 after it.
   * - Addend write
     - The new addend takes over at an unknown edge within 64 edges.
   * - Slew
     - The time lies between the unslewed time and the unslewed time plus the
       offset, and moves from the former by at most ``LQ_TIME_SLEW_RATE`` /
       2^32 ns per edge, until the switch reports the slew done. From then on
       it is the unslewed time plus the offset.
   * - Core reset
     - The time is unknown again.

The model predicts no stamp latency. The tests compare each stamp with the
model's time at the true SFD instant or event edge.
