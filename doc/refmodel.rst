=======================================
Lacquer-TSN reference model
=======================================

1 Design
========

The reference model is two C files behind the DPI interface of
``dv/model/lq_ref.h``: ``dv/model/lq_ref.c`` for the switch and
``dv/model/lq_ref_psfp.c`` for stream filters, stream gates and flow meters,
which ``lq_ref.c`` calls through the hooks declared at the end of the header.
It is written from the interface specification, the register header and the
table set hashes alone. The
``dv/model/lq_ref.h``. ``dv/model/lq_ref.c`` holds frames, tables, admission
and queues, and ``dv/model/lq_ref_sched.c`` holds gate lists, time steps and
launch windows behind the internal interface of ``dv/model/lq_ref_sched.h``. It is written from the interface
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
its queue, which it could not have followed, was dropped. When such a copy
may have been refused by the threshold or admitted and then lost to partial
packet discard, the pins cannot tell the two apart, so THRESH and PPD both
stay free until another copy of the frame is seen on the wire.

A frame that no copy free to leave explains is looked for further back in
the queues of its port. It is matched to a copy with the same bytes, or else
to a copy of the same length with at most an eighth of its bytes changed.
The error names that copy's frame, the changed bytes, and every mandatory
copy that it passed without the freedom to. Those copies are marked
overtaken. They are no longer owed, no longer hold back their queue, are
never counted as surely held, and match without a further error if they
leave later. A lost, late or corrupted frame therefore gives one error, and
the later frames of its queue are still checked. A frame that matches no
copy is reported as unexpected and changes nothing.

Occupancy is bounded from both sides with the timing rules of the interface
specification, section 8.4. A copy surely holds its chunks from its frame's
last charge until its dequeue. A copy in a queue whose port cannot send
(transmit domain in reset, transmit disabled, or its class gate fixed closed)
is not dequeued, so tests that hold an egress port fill its queues with exact
predictions. A copy of a draining Ethernet queue is dequeued at most the most
lead before its SFD. From then on it has released at most 8 chunks (9 on a
10G port) plus one for every 32 bytes past its SFD, and at least one chunk
from its SFD plus one for every 32 bytes sent, so all of them once it has
ended. Its descriptor is free two core cycles after its dequeue, which lies
at least the least lead before its SFD. A copy not yet seen at the pins has
not ended, and it cannot start before the sure copies committed more than the
order window ahead of it in its queue have been on the wire. Its lower bound
therefore follows the bytes it can have sent since its earliest SFD, and a
long queue keeps all but a few chunks of each copy in its lower bound. The
most lead is not used for a copy whose port saw a time step or set, or a
change of its transmit hold, after the copy's commit, so such a copy of 8
chunks or fewer may be released from its commit. A free admission of a copy
still queued is decided again with these bounds whenever a copy of its queue
leaves. Copies of the host port's queues may be released from their
commit on, because ``m_axis`` may stall a frame for any time.

Every frame is charged as it is written (interface specification, section
8.3), so the upper bound of a frame's charge at an instant is the chunks of
the bytes that can have arrived by then at its port's line rate, and all of
its chunks from its last byte on. A frame dropped at commit for its receive
status, or by its stream filter, stream gate or meter, is decided and charged
to its admitted queues in the same way. Every frame that may be dropped at
commit, also one refused by every queue or dropped in the header pipeline,
counts once more in the upper bound of U from its last byte. Its chunks are
free 30,000 core cycles after its commit (section 8.4), and the model takes
them out of every upper bound then. A time step or set, or a transmit reset
or enable clear of a 1G port, close to the commit lifts the bound (section 5
gives the span), and the chunks then stay charged until the buffer is quiet. Dropped chunks never count in the lower bounds, because they may be
free at once. The 288 chunks held back are part of S and never charged. The
chunks of a PPD frame follow the same rules. Copies refused by their queue
maximum SDU while the frame is kept elsewhere, removed by their residence
bound, discarded at a time step or lost at a transmit reset stay charged
until the buffer is quiet, because the rules give them no time. An admission
near a full pool that such a charge could refuse is left free.

The threshold itself bounds what a queue can hold. At the decision of the
latest copy still charged to a queue, the queue held less than its reserve
or its shared occupancy o was below T, and U includes o, so o was at most
the largest value that stays below 2^k x (S - o). Since then the queue can only have
gained the rest of the copies whose charging spanned that decision. The
upper bound of a queue is therefore capped at its reserve, plus that
largest o, plus the largest sum of chunks of its copies whose spans from
decision to last charge overlap. The cap is applied only when every copy
in question was decided after the last change of ``LQ_BUF_DT_SHIFT`` or a
reserve. It keeps copies whose admission is free from piling up in the
upper bound of a queue that its own refusals hold at the threshold.

Section 8.3 of the specification also bounds the return once the buffer is
quiet, and the model applies it to every dropped chunk still charged. When no
frame has been received or committed and no copy has been queued or sent for
2,400 core cycles, and a frame that began in that spell would have been
reported by now, every dropped chunk is free from the end of the spell. When
the testbench reads the idle free count with every transmit pin quiet for
500 ns, no queue can hold a frame, so the model also settles every free copy
still in its queues as not queued, as a later frame of the queue would have
done.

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
   * - ``lq_ref_tx_losses``
     - Frames of a port cut by its transmit resets, and frames lost whole
       behind them, surely or not seen since.
   * - ``lq_ref_tx_cut``
     - A frame cut off by clearing ``LQ_MAC_CTRL[1]``, with the bytes sent
       before its error.
   * - ``lq_ref_buffer_idle``
     - The testbench read ``LQ_BUF_FREE`` at its idle value, so every dropped
       frame's chunks are free again.
   * - ``lq_ref_held``
     - Frames queued to a port, held or not.
   * - ``lq_ref_copy_drops``
     - Copy drops of one kind of ``LQ_BUF_COPY_DROP`` over all ports, sure
       and at most.
   * - ``lq_ref_mac_hash``, ``lq_ref_str_hash``
     - The table set hashes.
   * - ``lq_ref_tx_bytes``
     - ``lq_ref_tx_frame`` on a plain C array.
   * - ``lq_ref_psfp_tally``
     - Frames metered and frames at a stream gate, and how many of each the
       model left free.
   * - ``lq_ref_meter_update``
     - One meter update on exact state, for the meter unit testbench and for
       counts a test works out itself.
   * - ``lq_ref_sched_anchor``
     - The schedule count the testbench expects at a simulation time, every
       256 core cycles and at each step or set.
   * - ``lq_ref_sched_launches``
     - Held launches of a port kind: count, lowest, highest and mean SFD
       less window open.
   * - ``lq_ref_sched_launch_variance``
     - Sample variance of the held launches of a port kind (ps squared).
   * - ``lq_ref_sched_gate``, ``lq_ref_sched_window``
     - Gate state of a class at an instant, and the next window of a class.
   * - ``lq_ref_sched_occupancy``
     - Planned wire occupancy of a frame (interface specification, section 11.1).
   * - ``lq_ref_sched_ps_of``
     - Simulation time at which the schedule count reaches a value.
   * - ``lq_ref_shaper_update``, ``lq_ref_shaper_conforms``, ``lq_ref_shaper_bucket``, ``lq_ref_shaper_length``
     - One shaper update, the conformance test, the bucket size and the
       charged length, exact (section 9).
   * - ``lq_ref_shaper_watch``
     - Checks every frame of a port that no shaper may hold back.
   * - ``lq_ref_shaper_tally``
     - Frames of a queue checked against the shaper, and how.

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
       block-on-oversize, the five filter counters (PASS only for kept
       frames), counter reads as of the address write.
   * - Stream gates
     - Control word, lists unrolled into segments, change at S with the old
       cycle extended or cut, restart after a time step, invalid-receive
       latch and its clear, IPV as the frame's class, ``LQ_SG_STATUS``, pool
       and gate read-back. The ingress time is the SFD instant mapped to the
       schedule count from the last time set. A frame whose time window meets
       a segment boundary, a segment shorter than 1 us or a time step finds a
       free state.
   * - Flow meters
     - Derived values, colour rules, coupling credit and mark all red bit for
       bit (``lq_ref_meter_update``, also called by the meter unit
       testbench), colour and drop of every frame, DEI of yellow frames in
       every egress tag, the three colour counters and meter read-back. Commit
       instants are known to a window and frames of two ports close together
       commit in either order, so the TATs are kept as ranges and a colour is
       free where a range meets a limit. A frame is resolved once every frame
       that may commit before it has been reported.
   * - Admission
     - Reserved chunks, dynamic threshold, descriptors (reserved and the port
       pool), THRESH and DESC reasons, partial packet discard, charges as
       the bytes are written, releases as the bytes are sent, the charges of
       frames dropped at commit and their return 30,000 cycles after commit
       or after a quiet spell, the threshold's cap on a queue's charge, the
       order of draining queues. A
       copy refused at its decision counts in ``LQ_BUF_COPY_DROP(p, 0)`` or
       ``(p, 1)`` also when its frame is then dropped for its receive
       status, SDU or METER. Where the stream gate may drop the frame, or
       its destination set is free, the count is free.
   * - Queue maximum SDU
     - Each copy's egress length against ``LQ_BUF_MAX_SDU`` of its queue as
       written before the frame was reported. A refused copy is never
       expected on the wire, counts in ``LQ_BUF_COPY_DROP(p, 3)`` once it is
       surely admitted and the frame survives PPD, and a frame with every
       admitted copy refused counts in ``LQ_BUF_DROP(ingress, 19)``. Its
       chunks stay charged to its queue as those of a dropped frame. A
       refused frame still counts in PASS of its filter.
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
   * - Transmit enable
     - While ``LQ_MAC_CTRL[1]`` is clear the port's queues are held, as at a
       transmit reset. A frame cut off by the clear counts in ``TX_ABORT``
       and ``LQ_EGR_ABORTS`` and in no other transmit counter. At the clear
       the first two frames of every queue that could send (committed by
       the clear plus 10 cycles) may be discarded. Such a frame is
       discarded once a later frame of its queue leaves, and then counts in
       ``LQ_EGR_ABORTS`` only. Frames whole in the transmit FIFO are
       checked as any other frame, held ones against their launch time.
   * - Transmit reset
     - The frame cut on the wire counts in ``TX_ABORT`` and
       ``LQ_EGR_ABORTS``. Every frame that selection may have taken before
       the reset (committed by the assertion plus 10 cycles, in a queue
       that could send) may be lost whole, and each such loss may count in
       either counter. Such a frame is lost once a later frame of its queue
       leaves. The testbench checks at the end that every lost frame is
       counted at least once.
   * - Gate control lists
     - Administrative list, base, cycle, extension and change time mirrored
       from the register writes. Cycles at base + n x cycle, entries in turn,
       zero intervals skipped, the last entry held to the cycle end, entries
       cut at the cycle end. A change starts the new list at its first cycle
       start at or after the change time, and a change with cycle time 0, length 0 or a first cycle start
       more than 2^62 ns away is refused. The change time used is the later
       of the written one and R + 36,864 ns, where R is the count four core
       cycles before ``bvalid`` of the command write rose (section 3 for the
       range of R). The old list runs to the new list's first cycle start
       S, with its cycle from the last start B before S cut at S, or the
       cycle before B extended with its last states from B to S when S - B
       is below the old extension, B is not the first start of the old
       list's run and B lies at least 34,816 ns after R. Where R leaves S or
       the extension open, the gates are free from the earliest instant the
       outcomes differ up to the latest S. A request that replaces a pending
       one, or comes within 10 us of a restart, may start up to one more
       lead of 36,864 ns later, and the gates are free from the earliest
       instant either request could act. A change computed again after a
       step is never extended. After a step or set a
       running list is closed until its first cycle start at or after the
       new time plus 8,192 ns, and a pending change is computed again, with
       at least 8,192 ns after a computation up to 5 us after the landing.
   * - Schedule count
     - Taken from the testbench, which counts the addend on every core edge
       from the write cycle of the last set and adds each step's offset at
       its write cycle. The model maps simulation time to the count through
       these anchors, so gate windows are known in simulation time.
   * - Launch and gate check
     - Every frame seen on an Ethernet port while a list runs must have its
       bytes, planned from its start time (SFD less the launch latency) as
       preamble, SFD, frame and FCS, inside one open window of its class
       for some latency of the launch band of section 3.1. A held frame,
       whose window opened at least 1 us after its commit and which
       followed more than a gap of idle, must have its SFD within that band
       of window open. For a port whose queues were held (transmit disabled
       or in reset) the release counts as the commit of every frame queued
       before it. The model keeps the range of held launches for the
       report. A frame on
       the wire when a step lands completes. After the landing a frame is
       also free while its gate is closed if it follows the frame that was
       on the wire at the landing, or another such frame, by less than 15
       byte times and two port clocks, or if it starts within the
       presentation window of 1 us after the landing, because selection
       chose it before the step (interface specification, section 11.3).
   * - Selection between heads
     - The wire of an Ethernet port must not idle before a frame while
       another head of the port was surely presentable (1 us after its commit) and surely inside an open window
       of its class for its whole occupancy, from a point that leaves the
       longest choice-to-SFD time before the frame (265 ns on 1G and 124 ns
       on 10G after the dequeue, which comes two core cycles after the
       choice, plus the 25-cycle pause of section 13.4 of the interface
       specification). Idle time is counted from the end of the previous
       frame plus 15 bytes and two port clocks. The check is left out
       where any queued frame of the port may have been held for its window
       (its gate not surely open within 4 us before the idle time), a shaper
       is enabled on the port, or its transmitter was held or released
       within that time. Heads committed less than 86 core cycles before
       the choice are never counted, because the check waits 1 us after
       the commit, so the free order of section 11.1 of the interface
       specification is kept.
   * - Time step drops
     - A head's window at a step is the next window of its class when the
       class is closed, and the window after the open one when it is open.
       A queue head that is the only frame queued on its port is surely the
       held frame and is discarded with reason TIME_STEP when its window
       opens inside the look-ahead, at least 96 ns plus the step's landing
       time later. Where the class is open, the head must also have been
       committed inside the open window and be too long for the rest of it
       from its commit. Every other head among the first two of a queue on
       a running port whose window opens within the look-ahead plus 1 us
       may be discarded. A head of an open class may also be discarded when
       it was committed before the open window began and that window began
       less than two longest frames (2,047 bytes) before the step, because
       the wire may have set its start. ``LQ_EGR_STEP_DROPS`` is then a
       range. At a set every such head may be discarded.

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
     - Frames of two ports ending less than this apart may be appended in
       either order. Frames 25 or more cycles apart keep their arrival order.
   * - Commit
     - 80 cycles
     - Last byte to commit.
   * - Decision
     - 14 byte times to 96 byte times plus 100 cycles after the SFD
     - Admission decision and destination lookup.
   * - Charge
     - 24 cycles
     - Last byte to the last chunk charged. Before the last byte a frame
       has at most the chunks of its bytes at line rate (200 ppm fast)
       plus 8 bytes, and a host frame at most 8 bytes a core cycle.
   * - Quiet spell
     - from the latest commit (last byte plus the commit window) of a frame
       in, receive loss or end of a sent copy, with no copy that may be
       queued
     - Start of the 2,400 core cycles (200 ppm slow) of section 8.3 after
       which every dropped chunk is free.
   * - Frame in progress
     - 2,055 byte times at 1G (200 ppm slow) and 1 us
     - Longest time from a frame's SFD to its report, on every port. A
       quiet spell is used only once this long has passed after its end.
       Unlike the other rows, this one can narrow the free outcomes,
       because the specification does not bound a host frame's time on
       ``s_axis``. The testbench's source keeps within it (at most three
       idle cycles a beat).
   * - Dequeue rules
     - 200 ppm on the fixed part of the most lead, two port clocks on the
       recorded SFD, 64 core cycles around a step or a hold change
     - Margins on the rules of section 8.4 of the interface specification.
       ``LQ_TSEL_LEAD`` is taken as the largest value ever written.
   * - Transmit report
     - 1 us
     - Frame end at the transmit pins until the model has the frame.
   * - Host hand-over
     - 1 us after the write of ``LQ_HOST_CTRL``, then 2 us from the last
       byte for each host copy up to the frame's own
     - A copy to the host whose frame ended that long after host transmit
       was disabled is surely discarded, once the enable has stayed clear
       for the window. Other copies near an enable change are free.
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
   * - Meter instant
     - last byte to 300 ns later, plus 200 ppm since the meter was written
       and 1 ns
     - Commit time t of a metered frame (interface specification, 7.4.4).
   * - Time set or step
     - 40 cycles before the bus answer to the answer (set), 40 cycles either
       side (step)
     - Instant at which the schedule count takes the new value.
   * - Ingress time
     - the schedule count window of the SFD instant, 200 ppm, and 4 ns
     - Stream gate evaluation time.

The scheduling bounds below are the model's own in the same way.

.. list-table:: Scheduling windows
   :header-rows: 1
   :widths: 30 20 50

   * - Window
     - Value
     - Use
   * - Presentation
     - 1 us after commit
     - A frame committed this long before its window opens is held.
   * - Step landing
     - 10 cycles before to 41 cycles after the write seen by the model
     - Gate states are free while a step or set lands.
   * - Restart
     - first cycle start after the earliest and after the latest landing
     - Gate states between the two candidates are free.
   * - Gate enable, disable, fixed states
     - 1 us
     - Gate states are free after a write of ``LQ_GATE_CTRL``.
   * - Change request time
     - 4 to 14 core cycles before the mirrored write
     - R of a change request. The testbench mirrors the write when it
       takes the response, up to 10 cycles after ``bvalid`` rose. A cycle
       start of the new list inside the resulting range of change times
       is free.
   * - Later change time
     - one lead of 36,864 ns
     - Extra range of a request that replaces a pending one or comes
       within 10 us of a restart.

A destination lookup that meets a table change or an aging visit inside its
window cannot be predicted, and the model reports it through
``lq_ref_status``. Tests leave 3 us between a frame and the first frame that
depends on what it taught the table.

3.1 Launch band
---------------

The launch check takes a frame's start time as its SFD less a launch latency
from the band below, and the bounds of the band and of each window are
widened by the tolerance of the last row. The figures of the interface
specification, section 12.3, are to the edge that drives the SFD, and the
transmit models record the edge one port clock later that samples it, with
the lanes before the SFD on 10G.

.. list-table:: Launch band
   :header-rows: 1
   :widths: 22 16 16 46

   * - Figure
     - 1G
     - 10G
     - Reason
   * - Nominal latency
     - 93.5 ns
     - 42.3 ns
     - 85.5 ns and 30.3 ns of section 12.3, plus one port clock (8 ns,
       6.4 ns) to the sampling edge, plus seven lanes of 0.8 ns on 10G,
       because the SFD of a launched frame is in lane 7.
   * - Spread
     - ±5.5 ns
     - ±4.7 ns
     - Section 12.3.
   * - Crossing rounding
     - 3 ps
     - 3 ps
     - Section 12.3 gives the launch crossing as 0 to 3 ns late, and a core
       cycle is 3.003 ns.
   * - Clock drift
     - 100 ppm of the span
     - 100 ppm of the span
     - Every clock may run 100 ppm off nominal, and the model places
       bytes at nominal byte times. The span is the upper latency plus the
       frame's preamble, SFD, frame and FCS, rounded up to 1 ps (1.23 ns
       for a 1,522-byte frame on 1G, 0.13 ns on 10G). For a held launch it
       is the upper latency alone (10 ps on 1G, 5 ps on 10G).

A frame therefore passes when some latency of the band places its start
time at or after its window's open and the end of its FCS at or before the
window's close, each within the tolerance. A held launch is allowed
5.513 ns of error on 1G and 4.708 ns on 10G.

4 Not modelled
==============

Flow meters, stream gates, timestamps, the time base and the shaper
registers are not compared. Their registers are unknown to the model, so the
scoreboard never compares them, and the gate registers other than
``LQ_GATE_CTRL`` are not compared either. A frame that reaches a stream gate
or a flow meter, and a residence bound behind an enabled shaper, are reported
through ``lq_ref_status``, which fails the test.

The model does not predict which window a frame that is not held takes, nor
the order of classes, only that it lies inside an open window of its class.
The fit rule of the interface specification, section 11.1, is checked by
directed tests that size windows with ``lq_ref_sched_occupancy``. The
host port has no gate check. Gate states are free where the specification
leaves them open (section 5): where the request time leaves the start of a
change or its extension open, before the first change after the gates are
enabled, and while a step lands.

Of the per-stream functions, these are reported through ``lq_ref_status``
rather than predicted: a meter written while one of its frames may be on the
way, a stream gate command while its change may be completing, a stream gate
whose change or restart instant falls in its time window, a class that a
free gate state leaves free, a time set while a stream gate list is
installed, and a running stream gate before the time base was set. A
stream gate's pool entries are assumed unchanged while a list uses them.
The filter counters of a filter with frames in the last 2 us, and the
interrupt causes PSFP_DROP, GATE_SWITCH and GATE_ERROR, are not predicted.

Also not predicted are ``LQ_BUF_FREE`` (the write engines' prefetched chunks
are not specified), the interrupt status, the time base and timestamp FIFO
registers, the learn queue running full, and receive FIFO overflow.

A frame lost to a receive reset (RX_ABORT) or a receive FIFO overflow
reaches the model without its bytes, so its charges are not modelled. A
frame dropped for its receive status is charged to the queues of its
destination set and of its class from the PCP. Stream identification is not
run for it, so a stream gate's internal priority value does not move its
charge to another class.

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
     - It keeps them, as a transmit reset does. The host port is not held,
       because section 14.2 of the interface specification has the egress
       discard each frame it hands over while ``LQ_HOST_CTRL[1]`` is clear.
     - ``LQ_REF_TX_DISABLE_HOLDS`` (1)
   * - Which base of a port gate change is refused for lying more than
       2^62 ns away (section 10.2)?
     - One more than 2^62 ns after the change time used, the difference
       taken modulo 2^64. A base in the past is rolled forward and taken.
     - none
   * - Is U the sum over queues of their shared occupancy, or physical chunks
       (a multicast frame counted once)?
     - Sum over queues, as in the dynamic threshold literature.
     - none
   * - How long after its last byte are a frame's chunks charged? How long
       from commit to a learned entry?
     - The windows of section 3.
     - constants
   * - Which events lift the release bound of a dropped frame, those in
       the 6,000 cycles before its commit or before the end of the bound?
     - Both. Any such event from 6,000 cycles before the commit to the end
       of the bound lifts it.
     - none
   * - Do the chunks of an admitted frame dropped at commit leave its
       queues when they go to U?
     - Either. They stay in the upper bound of each admitted queue and
       count once more in U until they are free.
     - none
   * - Is a copy refused by admission counted in ``LQ_BUF_COPY_DROP`` when
       its frame is dropped at commit by its stream gate?
     - Either, because the gate's frame may never be decided. Section 8.2
       settles receive status, SDU and METER: the copy is counted.
     - none
   * - Is a frame that its stream gate drops (SGATE, a header pipeline
       reason) decided and charged?
     - Either. Its copies count in the upper bounds only.
     - none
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
   * - Does ``LQ_SG_CMD`` with bit 2 alone (latch clear) also read the gate
       into the data registers, as bit 0 clear would say?
     - Yes, it clears the latch and reads.
     - none
   * - Where the restart after a time step looks for the first cycle start at
       or after X + 65,536 ns and that lies before the base time, is it the
       base time or a cycle start before it?
     - Not predicted.
     - none
   * - Section 12.1 defines the true SFD instant as the edge at which the
       SFD is presented at the pins, and section 12.3 takes the edge that
       drives it, one port clock before a PHY samples it. Which one do the
       timestamp target and the launch target refer to?
     - The launch latency is to the driving edge, so one port clock is added
       for the sampling edge the transmit models record, and seven lanes on
       10G.
     - ``LAUNCH_1G_PS``, ``LAUNCH_10G_PS``
   * - Which cycle extension applies at a change, and what runs between a
       change time and the new list's first cycle start?
     - Answered by section 10.2 of the interface specification: the old
       list runs up to the new start, and the old list's extension applies.
     - none
   * - What runs when the gates are enabled before any change?
     - Free until the first change takes effect.
     - none
   * - Does a set discard held frames as a step does?
     - It may. Every head that may be held is a free discard.
     - none
   * - How is the planned occupancy rounded to the count's nanoseconds?
     - As the design rounds it: the byte times of section 11.1 in 2^-16 ns,
       the sum rounded up to the nanosecond. The model's figure is that
       of the design.
     - none
   * - Which frames can a clear of the transmit enable discard?
     - Up to two that selection had handed to the egress. The model cannot
       tell which, so the first two of every queue that could send are
       free, and ``LQ_EGR_ABORTS`` takes the range.
     - ``tx_disable_losses``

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
     - 256 frames to the threshold with k = 7, the refused frame's chunks
       in U up to 30,000 cycles after its commit, reserve admitting past the
       threshold, PPD, a fill of the shared pool whose PPD is free while the
       dropped chunks may be charged, ordered drain.
   * - Descriptors
     - Port pool exhausted by a class 7 reserve, DESC drops.
   * - Threshold boundary
     - Occupancy equal to T is refused. A frame that starts 4.5 us before
       the last one and ends after it makes the last outcome free and is
       itself admitted, because bytes not yet received are not charged.
   * - Aging
     - Entries alive within one period, free between one and two, gone after.
   * - Stream filter
     - Destination and source streams, maximum SDU, blocking and unblocking,
       filter counters.
   * - Meter arithmetic
     - Derived values at the register extremes, green at D + L x I = T,
       yellow, red, colour aware, mark all red, and the coupling credit of
       200 ns of committed overflow, each against values worked out by hand.
   * - Meter frames
     - Four frames through a 1 Mbit/s meter: green, green at the limit, a
       yellow frame whose inserted tag carries DEI, and a red drop, with the
       filter and colour counters.
   * - Order and residence
     - Free order of two ports, strict order of one 10G port and of two ports
       1 us apart, the window's edges (25.0 cycles strict, 24.9 free), one
       error for a misordered frame and its overtaken frame taken late,
       removal of a held frame, send inside the tolerance settling the count.
   * - Host port
     - Host copy with its tuser, double-tagged PTP frame, direct frame,
       host runt.
   * - Host transmit off
     - Two frames to the host while ``LQ_HOST_CTRL[1]`` is clear are not
       owed and are counted in ``LQ_EGR_ABORTS`` of port 10 once the
       hand-over window has passed. A frame after the enable is owed, and
       one queued before a clear is free and settled as discarded when the
       buffer reads idle.
   * - Transmit reset
     - A frame cut by a reset and the frame behind it lost, seen as lost once
       a later frame of its queue leaves, and a second reset whose frame
       behind the cut one leaves after the release. ``TX_ABORT`` and
       ``LQ_EGR_ABORTS`` ranges and the loss tally.
   * - Draining order
     - Ten frames from an uplink into a 1G queue that drains, then k = -4:
       the next frame is surely refused, because copies 3 to 9 cannot have
       left yet, and the ten leave in order.
   * - Sending release
     - Ten frames from an uplink into a 1G queue, seven of them sent, then
       k = -4: the next frame is surely refused, because the three copies
       left have released at most 8 chunks each ahead of their bytes.
   * - Dropped release
     - A frame with a bad FCS next to a held frame is in U for 30,000
       cycles after its commit and free after them. A second one followed
       by a time step stays charged until the buffer is quiet.
   * - Dropped charge
     - A frame with a bad FCS next to a pool 88 chunks short of full makes
       the PPD of a good frame from another port free, the good frame seen
       on the wire settles PPD to 0, and the bad frame's chunks are free
       once 30,000 cycles have passed.
   * - Idle settles
     - A frame whose refusal is free and that nothing follows is settled as
       refused, with its THRESH drop, once the buffer reads idle.
   * - Quiet release
     - A frame with a bad FCS is charged, its chunks are free after 30 us of
       quiet buffer, and 22 held frames of 48 chunks then fill a shared
       pool of 1,096 with the 23rd surely lost to PPD.
   * - Refused then dropped
     - With no descriptor for class 0 of port 3, the refused copies of a
       frame with a bad FCS and of one over its stream filter's maximum SDU
       count in ``LQ_BUF_COPY_DROP(3, 1)``, and their frames count only
       their own reason.
   * - Threshold cap
     - Twenty 16-chunk frames into a 1G queue that drains unseen at
       k = -8: a charge of 77 chunks is accepted and one of 78 refused,
       for the queue, and for the shared use once the refused frames'
       chunks are free.
   * - Queue maximum SDU
     - A tagged flood to a port that removes the tag and one that keeps it:
       a copy at its limit sent, a copy one byte over refused, a frame with
       both copies over counted once with reason QUEUE_SDU, and a class
       without a limit.

``dv/model/lq_ref_sched_selftest.c`` does the same for gate lists and
launch, built from ``dv/model/lq_ref_sched_selftest.f``. Its cases are
listed below.

.. list-table:: Scheduling self-test cases
   :header-rows: 1
   :widths: 25 75

   * - Case
     - Checks
   * - Gate states
     - Free states before the first change, entries, the last entry held to
       the cycle end, fixed states of a port without a list, the next
       window, planned occupancy on 1G and 10G.
   * - Change
     - A change cut in mid-cycle, a change 2,500 ns after an old cycle
       start that cuts that cycle, and one 600 ns after it that extends the
       cycle before with its last states, all requested more than 36,864
       ns ahead.
   * - Launch
     - Held frames at window open plus the 1G launch latency and 5.5 ns
       either side accepted, 5.6 ns either side refused, a best-effort
       frame inside its window, one ending at its gate's close at the
       upper latency accepted, one ending 2 ns later and one across the
       close refused.
   * - Step
     - A frame held for a window 1.2 us after a step is surely discarded and
       counted; with a second frame queued the count is 0 or 1.
   * - Step in an open window
     - Class 0 is open at a step 100 ns before its close. A lone frame
       committed 1.8 us before the close with 2.16 us of occupancy is held
       for the next window and surely discarded. With a second frame queued
       the count is 0 to 2, and a step early in the window discards nothing.
   * - Step behind a held frame
     - Two short class 0 frames are committed before their window opens.
       The first leaves at the open, and a step written after its SFD may
       discard the second, so the count is 0 or 1.
   * - Step and wire
     - A best-effort frame on the wire at a step completes, two frames that
       follow it back to back while the gates are closed for the restart
       are accepted, and one that starts there after 2 us of idle wire is
       refused.
   * - Past change
     - A change requested with its time 26 us in the past starts at the
       first cycle start at or after R + 36,864 ns, the old list runs up to
       that start, also after the change time, and its next window after it
       never opens. A cycle start inside the range of change times is free
       from there, and the list starts at the next one.
   * - Far base
     - Changes whose base lies 2^62 + 2^40 ns and 2^63 - 2^40 ns after the
       change time are refused and the old list runs on. A base 2^62 -
       2^40 ns after it is taken.
   * - Set with a change pending
     - A change 3 s ahead is pending when the time is set 30 us before its
       change time, once requested 1 us after the old list started and once
       21 us after. The gates are closed up to the old list's restart 20 us
       before the change time, the old list runs from there, and the new
       list starts at the written change time.
   * - Enable cut
     - A frame queued while the transmitter is disabled is held, not owed,
       and owed again once enabled. Its cut prefix counts in ``TX_ABORT``
       and ``LQ_EGR_ABORTS`` and not in ``TX_FRAMES``, and a prefix of other
       bytes is refused. A frame queued before the clear may be discarded,
       and once the frame behind it has left at its window it counts in
       ``LQ_EGR_ABORTS`` and not in ``TX_ABORT``.
   * - Selection
     - With the gates fixed open, a class 1 frame that leaves 3 us after the
       previous frame while a class 0 head had waited is refused, and the
       class 0 head right behind the previous frame is accepted.

``dv/model/lq_ref_shaper_selftest.c`` covers the credit shaper, built
from ``dv/model/lq_ref_shaper_selftest.f``. Its cases are listed below.

.. list-table:: Shaper self-test cases
   :header-rows: 1
   :widths: 25 75

   * - Case
     - Checks
   * - Bucket
     - Bucket sizes at 100 and 400 Mbit/s, a burst above 65,535 bytes, a
       peak interval above the average one, charged lengths.
   * - Burst
     - The example of the interface specification, section 13.3: five
       100-byte frames with M = 300, due times and levels by hand.
   * - Rounding
     - A level with a fraction of 1 u a byte, the wait rounded up, the
       fraction kept over a drain.
   * - Saturation
     - Twenty charges of 1,600 bytes at the largest interval below
       2^47 - 1, the twenty-first saturating.
   * - Wrap
     - A due time past 2^32 ns, the modular conformance test on both
       sides of it and 2^31 - 1 ns after it, a drain across the wrap.
   * - Pins
     - The same burst as seen at the pins: no error at the due times, a
       frame 400 ns early refused, a frame 2 us late refused once it had
       arrived and accepted when it arrived late, and an unshaped frame on
       a watched port held 4 us refused.

7 Weaknesses
============

Meter ranges are widened, never narrowed by what is seen later, so a long
run of frames near a bucket limit from two ports leaves most colours free,
and only the counters' ranges check them. In the back-to-back uplink test
880 of 900 colours were left free, and that test checks exact colour counts
on drained buckets instead. Stream gate windows are about 300 ns wide after
a time set, so a frame within that distance of a segment boundary is free.
Free outcomes are tracked one frame at a time. Two overlapping frames near a
threshold may both be accepted as sent, although at most one of them can be
admitted. The lower bound of a draining Ethernet queue stays within about 8
chunks a copy of its charge, because a copy releases its chunks only as its
bytes leave. The threshold's cap keeps the upper bound of a queue that its
own refusals hold at the threshold near T plus the frames being written. A
free admission of a copy still queued is decided again each time a copy of
its queue leaves, for up to 900 us, but a free outcome that ends up refused
or settled later does not tighten the decisions made after it. Such a queue
therefore keeps part of its refusals free until the idle buffer settles
them. In ``top_load_corner_long_sim`` (``make test-long``) 380 of the 587
THRESH drops were sure before the buffer read idle, against 321 when free
admissions were decided only once. A copy of 8 chunks or
fewer whose port saw a time step or a hold change after its commit, and the
chunks of a frame dropped near a time step or a 1G transmit reset or enable
clear, are bounded only by a quiet buffer. A decision left free between
THRESH and PPD stays free even then. A dropped copy whose reason stays free
between THRESH and PPD is given zero to one of each, so the check does not
require exactly one. The pending check covers only queues that drain, so a
held queue is checked through ``LQ_OQ_DEPTH`` alone. A register operation and a learn
request on one set are applied in the order the testbench reports them,
although the specification leaves their order free. Inter-class order,
latency and the departure time of frames that are not held are outside the
model. A change that
replaces a pending one, and a step close to a change, are modelled only
roughly (the running list is taken from the last change two cycles past).

The idle-wire check of selection has wide exemptions, so it finds an idle
wire only where no frame of the port may have been held and no shaper runs.
It does not check the host port. A frame discarded at a clear of the
transmit enable is settled only when a later frame of its queue leaves, so
a discard from a queue that then stays empty is checked through the
``LQ_EGR_ABORTS`` range alone.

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

9 Credit shaper
===============

``dv/model/lq_ref_shaper.c`` predicts the due time of every shaped frame
from the interface specification, sections 13.2 to 13.6. ``lq_ref.c``
passes it every completed write of the selection unit and every frame seen
on an Ethernet port, with the frame's class and the instant its last byte
entered the switch. The arithmetic of section 13.3 is exact: 48-bit levels
in 2^-16 ns, 32-bit times in whole nanoseconds, the drain before the charge,
saturation at 2^47 - 1 and the wait rounded up. Core reset sets every
expired flag, so the first departure starts from empty levels. The expiry
sweep is not modelled, because 2^30 ns cannot pass in a simulation, and
section 13.5 allows the model to compute in unbounded time.

9.1 Bounds
----------

The departure instant of a frame is known at the pins only to a window, so
every queue runs the exact shaper twice. The low copy takes each departure
at the start of its window, the monotonic count 200 ppm fast and the
smallest charges and largest bucket a register write allows. The high copy
takes the opposite. A due time never falls when a departure comes later, a
charge grows, the bucket shrinks or the count runs slower, so the true due
time lies between the two copies. The window widens a due time by at most
the widest departure window it depends on, and the error does not grow over
a run. The rules of the window are given in the following table, where the
SFD instant is the one of the interface specification, section 12.1, one
port clock before the edge that the transmit models record.

.. list-table:: Departure window of a frame
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Window
   * - Frame whose SFD lies more than 600 ns plus the longest dequeue
       latency after its last byte entered
     - SFD less 265 to SFD less 120 ns (1G), SFD less 124 to SFD less
       84 ns (10G)
   * - Frame closer to its arrival, which may have waited for its last
       chunks
     - From its arrival
   * - Frame that started within 20 byte times and 100 ns of the end of
       the previous frame on its port, or whose gate was not surely open
     - Start lowered by ``LQ_TSEL_LEAD`` and the occupancy of a 1,546-byte
       frame
   * - Frame on a port running a gate list
     - End at SFD less 80 ns (1G) or 26 ns (10G), the launch latency
   * - Every frame
     - Not before its arrival, ten core cycles after the start of the
       previous window of its port, and 6 ns after the low due time of an
       enabled shaper

The 600 ns from the last byte to the last chunk written is the model's own
bound, like those of section 3.

9.2 Checks
----------

A frame of a queue whose shaper is surely enabled over its window is
checked against both copies before they are updated. The bounds are given
in the following table.

.. list-table:: Shaper checks
   :header-rows: 1
   :widths: 25 75

   * - Bound
     - Value
   * - Earliest SFD
     - Low due time plus 6 ns plus 120 ns (1G) or 84 ns (10G), or plus
       the launch latency on a port running a list, less 2 ns of
       rounding. Not checked while the low copy is expired.
   * - Latest SFD
     - The latest of: high due time plus 85 ns plus 265 ns (1G) or
       124 ns (10G); arrival plus 120 core cycles, 75 ns and two port
       clocks; end of the previous frame on the port plus 20 byte times,
       85 ns and 265 ns or 124 ns; the end of the last instant at which the
       gate was not surely open, plus the same. Not checked once a
       departure was lost.

A frame of a watched port whose shaper is surely disabled, or of the
reduced build, is checked against the latest SFD without the due time, and
with the write that disabled its shaper as a further term. Every other frame
only moves the wire end and the departure bound of its port.

9.3 Register writes
-------------------

A write of ``LQ_TSEL_SH_TA``, ``LQ_TSEL_SH_TP`` or ``LQ_TSEL_SH_M`` is
taken at its response. A departure window that reaches from 200 ns before
the response to ten core cycles after it may use the old or the new value of
each, so the low copy takes the smaller intervals and the largest bucket of
the eight combinations and the high copy the reverse. A change of an enable
bit inside a departure window leaves that frame unchecked. The low copy
leaves the departure unrecorded and the high copy records it, because a
recorded departure never lowers a due time.

9.4 Not modelled
----------------

The host port, for which only the departure instant is specified, is not
checked. A departure that never reaches the pins, as a frame cut off at
transmit, leaves the high copy unknown and its queue's latest SFD unchecked
for the rest of the run. Held frames discarded by a time step are not
passed to the shaper. A residence bound behind an enabled shaper is still
reported through ``lq_ref_status``.
