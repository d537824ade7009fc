============================
lq_gate and lq_tsel as built
============================

1 Function
==========

lq_gate runs the IEEE 802.1Qbv gate control list of every port and shows
lq_tsel, for every queue, the current or next open window of its class as
absolute open and close times in the schedule count. lq_tsel picks at most
one frame at a time per port: the highest class whose head fits its window,
with its start time, and hands it to lq_egr. Both units run on the core clock
and hold eleven per-port instances.

The units are split into these modules.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Contents
   * - ``lq_gate``
     - eleven ports, register decode, interrupt causes
   * - ``lq_gate_port``
     - change and restart sequencer, static states
   * - ``lq_gate_regs``
     - registers of one port, list bank access
   * - ``lq_gate_walk``
     - look-ahead walker, segment pieces, cut and extension
   * - ``lq_gate_fetch``
     - list banks, the walker's reads ahead and its three-entry queue
   * - ``lq_gate_win``
     - current and next window per class
   * - ``lq_gate_rem``
     - shared cycle-start engine, one quotient bit per cycle
   * - ``lq_tsel``
     - eleven ports
   * - ``lq_tsel_regs``
     - registers, calendar position copy, written-up-to marks
   * - ``lq_tsel_port``
     - strict priority, dequeue handshake, hand-off, wire plan and re-anchor
   * - ``lq_tsel_queue``
     - per queue: window lead, occupancy, fit check, hold decision
   * - ``lq_tsel_shaper``
     - per port: departure-event-driven shaper of the eight queues

All times in both units are in the schedule count (``time_sched``, the PTP
time in ns modulo 2^64) unless stated, and two times are compared by the sign
of their 64-bit difference.

2 Gate lists
============

Each port has two banks of 128 entries (eight-bit gate mask, 32-bit interval
in ns), each an ``lq_ram_1p`` of 128 x 40 bits. One bank is operational and
the other administrative. A change request installs the administrative list
by swapping the banks, so after a switchover the administrative bank holds
the previous operational list and software rewrites it before the next
change.

A cycle runs the entries in order from the cycle start. The rules below
decide the gate state inside one cycle.

.. list-table:: Cycle rules
   :header-rows: 1

   * - Case
     - Gate state
   * - entry of interval 0
     - skipped, its mask never applies (the last entry is the exception)
   * - last entry of the list
     - holds until the end of the cycle, whatever its interval
   * - intervals sum to more than the cycle time
     - the entry that crosses the cycle end is cut there, later entries are
       not used in that cycle
   * - intervals sum to less than the cycle time
     - the last entry's mask holds to the cycle end

``GATE_CTRL[0] = 0`` shows the static states of ``GATE_CTRL[15:8]``
immediately: a class with its bit set gets a window opening at the
previous cycle's time and closing ``HORIZON`` ahead, which moves with the
time. The list keeps running in the background, so setting ``GATE_CTRL[0]``
switches to the list windows in the next cycle. This bit is not a scheduled
change. After reset the gates are disabled and all open. With the gates
enabled and no list ever installed, every gate is closed.

3 Look-ahead walker and windows
===============================

The walker reads the operational bank one entry per cycle into a three-entry
queue and turns each entry into a segment (start, end, mask) of the schedule
count. The entry read, the offset arithmetic within the cycle (one 33-bit add
and compare), the conversion to absolute times (two 64-bit adds) and the
window update are separate pipeline stages. At every cycle end the walker
restarts its reads at entry 0, which costs three cycles per list cycle, and
spends three cycles on the next cycle start. The queue shifts at every pop,
so its head is always the same register and the compares on the room left
in the cycle start at a flop.

A segment longer than ``PIECE`` (512 ns) is emitted as pieces of ``PIECE``
and a last piece of the rest, one piece a cycle, and so is the final state
that an extension holds (section 4). The entry stays at the head of the queue
until its last piece. The pieces of one segment join into one window,
because none of them starts a new one. The piece limit carries a 33rd bit,
so a cycle that ends near 2^32 ns never wraps it. A cut (section 4) never
ends a cycle before the pieces already emitted, and a rest of zero length
after a cut is not emitted.

For every class ``lq_gate_win`` keeps a current and a next window. A segment
with the class's bit set extends the window that is growing, or opens a new
one in the first free slot. A segment without it ends the growing window. Both
windows are outputs, so selection sees the next window while the current one
is still open. The current window is retired, and the next one takes its
place, one cycle after the time reaches its close (two cycles after the
close at most). The walker stops in these cases:

* its last segment end is ``HORIZON`` (32,768 ns) or more ahead of the time,
  which stops it two cycles later, so the scanned range ends less than
  ``HORIZON`` plus three pieces (34,304 ns) ahead,
* a class needs a third window while its current and next are both held,
* a change request is being computed (section 4).

A window that is still growing closes at the end of the scanned range, so an
always-open class has a close at least about ``HORIZON`` ahead. A frame whose
occupancy plus ``LQ_TSEL_LEAD`` exceeds ``HORIZON`` can never fit an
always-open class, so ``LQ_TSEL_LEAD`` must stay below about 16 us. The
two-slot stop limits the scan on short cycles: with every class opening once
per cycle the walker is about two cycles ahead, which can only refuse frames.

``gate_state`` is the registered state of the current or next window at the
previous cycle's time, so it lags the time by two cycles.

A frame that does not fit the rest of the current window is judged against
the next one at once, so it is chosen and held before the current window
closes and starts on time after a closed gap of any length. The next window
must be scanned before the frame is due at the egress (about 210 ns before it
opens on a 1G port with the read slot just missed). Only a stop of the walker
can delay that: the walker stops when some class needs a third window, which
is at least three of that class's windows and gaps ahead of the time. Lists
whose windows and closed gaps all last 80 ns or more therefore never delay a
scheduled frame.

4 Switchover
============

A write of ``GATE_CMD[0]`` samples the change time and takes
``F = now + LEAD`` (``LEAD`` = 36,864 ns, ``now`` the time of the cycle
before the write). In the next cycle a valid configuration (section 6) has
its administrative length, base, cycle time and extension sampled, and the
change is marked pending. The administrative registers are locked in that
cycle too. The sequencer then freezes
the walker at the end of the range it has scanned (``P0``), and computes

* ``T = max(change time, F, P0, now + SETTLE)``, with ``SETTLE`` = 8,192 ns,
* ``S = base`` if ``base >= T``, else the first ``base + n x cycle`` at or
  after ``T``.

``LEAD`` lies 2,560 ns above the largest ``P0`` (section 3), which covers
the cycles from the write to the freeze, also the up to 68 cycles in which a
replaced request's result is still computed while the walker runs on. ``P0``
and ``now + SETTLE`` therefore stay in the maximum only for a request made
just after a restart (section 5), when the walker starts at the restart
point, which can lie more than ``HORIZON`` ahead. A time step sets ``F`` to
the time of the step cycle plus ``SETTLE``, so that a floor in the old time
scale never delays a pending change. Such a change keeps its change time
unless that lies less than ``SETTLE`` after the computation that follows the
restart.

``S`` is found by the shared remainder engine, which takes 68 cycles per
request and serves the eleven ports round robin, so a request waits at most
about 2.3 us. The walker then resumes and treats ``S`` as the switchover.

Until ``S`` the old list runs, also past the change time. When the walker
reaches the last cycle start ``B`` of the old list at or before ``S``, and
``0 < S - B < extension`` of the old list (the operational extension, taken
from the request that installed it), the old list has already run a full
cycle and ``B >= F - 2,048 ns``, the previous cycle is extended: its final
gate state holds from ``B`` to ``S``. Otherwise the cycle starting at ``B``
is cut at ``S``. At ``S`` the banks swap and the new list starts its first
cycle, and a window never spans ``S``: a class open on both sides gets one
window ending at ``S`` and a new one starting there.

The floor ``F - 2,048 ns`` (``ext_floor_q``, taken with the request) lies
above the largest ``P0``, so the walker meets every ``B`` that may be
extended at a boundary, after ``S`` is known. Without it a ``B`` that the
walker had passed before the freeze would be cut and a later one extended,
and which happened would depend on the scan position. A change computed
again after a time step (``ext_allow_q`` clear until the next request) is
never extended, because the restarted walker can lie anywhere up to the
restart point plus three pieces.

A change time in the past, or any change time nearer than ``LEAD``,
therefore takes effect at the first new-list cycle start at or after ``F``.
If the walker was already inside the last old cycle when ``S`` became known,
that cycle is cut at ``S``. If it was inside an extension, the extension
ends at the new ``S`` when that lies within it.

``GATE_IRQ_SWITCH`` (``LQ_IRQB_GATE_SWITCH``) pulses when the time reaches
``S``. The operational registers and banks change earlier, when the walker
reaches ``S``, up to ``HORIZON`` ahead. ``GATE_STATUS[0]`` stays set until the
interrupt. A new request while one is pending replaces it. If the walker is
still inside the cycle that it cut for the replaced request, that cycle gets
its full length back when the new ``S`` lies beyond it, or is cut again at
the new ``S``.

A request made after the walker has reached ``S`` but before the time does
finds the pending list already in the operational bank. The request then
clears ``pend_swap_q``, and the walker installs the same list again at the
new ``S`` without swapping the banks. The first ``S`` stands, because its
windows are already built. Both ``S`` are cycle starts of the same list, so
the only trace of the second is a window break at the new ``S``. The switch
report waits while a request is pending, so ``GATE_IRQ_SWITCH`` pulses once,
at the new ``S``.

5 Time step
===========

In the cycle of ``time_step`` every window is cleared, so all gates close,
and the walker stops. If a list is running, the sequencer computes
``R = first operational cycle start at or after now + SETTLE`` and the walker
restarts the list at ``R``. A pending change is recomputed after the restart
with the same rule as section 4 and starts at its ``S`` if ``S <= R``. Gates
stay closed from the step until ``R``, which is at most one cycle time plus
about 8.2 us (with every port restarting at once, up to 11 us) later.

6 Configuration errors
======================

``GATE_ERROR`` (``LQ_IRQB_GATE_ERROR``) pulses in these cases.

.. list-table:: Gate errors
   :header-rows: 1

   * - Check
     - Action
   * - change request with list length 0 or above 128, or cycle time 0
     - request refused, nothing pending
   * - change request whose base lies 2^62 ns or more before, or more than
       2^62 ns after, the later of the change time and ``F``
     - request refused, nothing pending
   * - walker falls behind the time (its scanned end is before now), for
       example intervals too short for one entry per cycle
     - windows stay conservative (a growing window closes at the scanned
       end, so nothing fits), raised once per episode

The walker needs about one core cycle (3 ns) per entry plus six cycles per
list cycle, so a list whose cycle time is below ``3 ns x (entries + 6)`` can
fall behind.

7 Registers
===========

The gate window is ``LQ_GATE_PORT(p)`` of ``lq_regs.h``. Every register there
is implemented. The points below are not visible from the header.

* ``GATE_LIST_CMD`` starts a bank access and is acknowledged at once.
  ``GATE_LIST_STATUS[0]`` is busy for at most 3 cycles. A write command naming the
  operational bank (``GATE_LIST_ADDR[8] = 1``) is ignored. Writes to
  ``LIST_ADDR``, ``LIST_MASK`` and ``LIST_IVL`` while busy are ignored.
* An operational-bank read takes the bank from the walker for one cycle.
* ``GATE_CMD`` and ``GATE_LIST_CMD`` read as 0. Writes to read-only registers
  are ignored. Unmapped offsets and ports 11 to 31 answer ``rb_err``.
* Every register access is answered in the second cycle after ``rb_req``
  (one cycle in the port, one in the unit).

The selection window is ``LQ_TSEL_PORT(p)``. ``TSEL_LEAD`` resets to 2,000
ns. ``TSEL_CTRL`` and ``TSEL_SHAPER(c)`` exist only with ``LQ_HAS_CBS = 1``
and answer ``rb_err`` in the build without the shaper. Accesses are answered
one cycle after ``rb_req``.

8 Transmission selection
========================

A queue is eligible when its head is valid, its shaper allows it, and one of
its class's two windows (current, then next) is valid, opens at most
``TSEL_LEAD`` after now and satisfies

``max(EPT_MAX, wire_free, open) + occupancy <= close``

where every time is taken relative to the time at which the queue's pipeline
sampled its inputs. The current window is used when the head fits it,
otherwise the next. The occupancy of a frame of ``ELEN`` bytes after tag edit
is a count of bytes or chunks times the time of one, given below in ns
rounded up to 2^-16 ns, and the product is rounded up to a whole ns.

.. list-table:: Occupancy
   :header-rows: 1

   * - Port
     - Count
     - ns per count
   * - 1G (0 to 7)
     - ``max(ELEN, 60) + 24`` bytes
     - 524,393 / 65,536 (8 ns at +200 ppm)
   * - 10G (8, 9)
     - ``max(ELEN, 60) + 27`` bytes (3 bytes of DIC)
     - 52,440 / 65,536 (0.8 ns at +200 ppm)
   * - host (10)
     - ``ceil((max(ELEN, 60) + 4) / 32)`` chunks
     - 8,265,802 / 65,536 (one calendar turn, 42 core cycles of 3.003003 ns)

The 24 bytes are preamble and SFD (8), FCS (4) and gap (12). The host port
has one read slot per calendar turn (slot 41) and its egress holds two
chunks, so a host frame leaves at one 32-byte chunk per turn. A tag removal
makes the stored frame 4 bytes longer than ``ELEN``, and the chunk count is
taken from that length.

Two presentation times bound the point at which the egress can present a
chosen frame, measured as the start time that a held frame launched at that
instant would have. Both follow from the calendar position at the time
sample of cycle t. The frame is chosen in cycle t+3, asked for in t+5 and
loaded into the read engine in t+6. The first read slot of the port from
cycle t+8 on, d cycles later, brings its first word into the transmit FIFO
two cycles after the slot, 10 + d cycles after t. The MAC then reaches the
launch-equivalent point after the figures of the table below. The 10G
figures were measured with the stage probe of the design document's section
7. The 1G figures are the first-word-to-SFD time of an unheld frame on an
idle wire that the MAC unit testbench reports (88.4 to 96.0 ns, lq_mac unit
document, section 5), less the fixed launch latency of 85.5 ns. ``lq_tsel`` keeps a copy
of the buffer's slot counter (``cal_run`` is the buffer's ``init_done``, and
``lq_cal_mirror_chk`` asserts that the copies agree), and each port looks up
both times in two 42-entry tables built from ``rtl/include/lq_calendar.vh``.

.. list-table:: Presentation times
   :header-rows: 1

   * - Port
     - MAC to launch-equivalent point
     - ``EPT_MIN``
     - ``EPT_MAX``
   * - 1G
     - 2 to 11 ns (first word)
     - floor((10 + d) x 3.003) + 2 ns
     - ceil((10 + d) x 3.003) + 11 ns
   * - 10G
     - 44 to 56 ns (eight words, two read slots)
     - floor((10 + d) x 3.003) + 44 ns
     - ceil((10 + d) x 3.003) + 56 ns
   * - host
     - 0 to 6 ns (first beat)
     - floor((10 + d) x 3.003) ns
     - ceil((10 + d) x 3.003) + 6 ns

``EPT_MAX`` holds for a frame that is written far enough for its egress. It
is the start assumed by the fit check and the floor of an unheld frame in
the wire plan. A head is pending while a write mark of its ingress port
names its first chunk, which on a 10G port means that a chunk of its frame
is unwritten and on a 1G or host port that its chunk 0 is. The marks are
described with the start rule below. A pending head may still wait for one
more read slot (127 ns) on a 1G or host port, or for the write of the whole
frame (270 ns) on a 10G port, and is planned that much later. Its hold and
waiting thresholds are ``EPT_MAX`` plus the wait. If it is not held, it
fits only with its occupancy plus the wait, and its floor and planned end
move by the wait. A held head is surely written by its fit start and
launches exactly then, so it needs only its occupancy, and its planned end
is that start plus its occupancy. Padding that end would hold the next
frame held for the same window back by the wait, with the wire idle. A head
that is not pending carries no wait, however recently its frame arrived.

Both times assume that the port's read engine is idle, although a frame is
often chosen while the egress still reads the frame before it. The owed
reads are covered by the wire plan. A frame never starts before
``wire_free``, the planned end of the frame ahead, and the reads of that
frame run ahead of its wire time, because the two chunk places return a
credit as soon as the transmit FIFO takes a chunk and a chunk's wire time
(25.6 ns on 10G, 256 ns on 1G) exceeds the read slot period (21.0 ns and
126.1 ns). The last chunk of the frame ahead is therefore read about 24
words of wire time before that frame ends (the transmit FIFO and the MAC's
prefetch queue), and the first chunks of the next frame in the next slots,
well before a start at ``wire_free``. On the host port the reads set the
pace instead, and the occupancy counts them (section 10).

A chosen frame is held (``sel_hold``) exactly when its window opens later
than ``EPT_MAX`` (plus the write wait for a pending head), so it is in the
MAC before its start time and launches exactly then. A window that opens
after ``EPT_MIN`` but not after that threshold makes the queue ineligible
until the window has opened, so an unheld frame never starts before its
window opens. While the current window waits this way, the next window is
not used either. A held frame's
``sel_start`` is its fit start, the later of the window's open time and
``wire_free``. A frame held for a window that opens while the wire is still
busy therefore launches after the frame before it, and several frames held
for one window launch one after another. An unheld frame's ``sel_start`` is
``max(EPT_MAX, wire_free)``, for information. Whether a frame is held depends
only on its window, so back-to-back best-effort frames are never held and
leave at line rate.

Among eligible queues whose head can start, the highest class wins, and only
when no eligible head can start does the highest eligible class win. A head
can start when it is held (``sel_hold`` would be set) or when its frame is
written far enough for the egress: on a 10G port no open mark of lq_buf
names its first chunk (the whole frame is written), on a 1G or host port no
engine holds its first chunk as an unwritten number (chunk 0 is written).
lq_buf publishes the two held numbers and the two open marks of each write
engine. lq_tsel registers them once (in ``lq_tsel_regs``) and gives each
port the set its kind needs. Each port compares every head's first chunk
with the two marks of the head's ingress port, and the queue registers the
result in its head stage, so a write is seen two cycles after it happens.
Both sets only lose members of queued frames, so a late compare can only
keep a head waiting a cycle longer. This keeps a head that is still being written (a short host
frame just committed, for example) from taking the wire while a lower class
frame is ready, which cost line rate on a 10G port, because a 10G egress
starts a frame only once it is whole. The same flag makes a head pending for
the write wait.

The window arithmetic runs in
three pipeline stages whether a head is present or not (distances, clamp and
lead, start and room). A head's occupancy is one multiply and add from its
length, registered once, and is compared with the room of both windows in
the choice cycle, so a new head can be chosen in the cycle after it appears.
The choice is made only when the port is idle, ``tx_up`` is high,
``sel_ready`` is high and the wire plan has been stable for 7 cycles.

9 Dequeue and hand-off
======================

The cycle after the choice ``deq_valid`` names the class and descriptor, and
``lock`` of that queue is high in this cycle and the answer cycle. In the
cycle of ``deq_ack`` the frame is offered on ``sel_valid`` with the record
captured at the choice, and on ``deq_nak`` the port goes back to choosing
after 7 cycles. ``sel_start`` is the planned start from a register. A time
step after the choice does not move it, because lq_egr uses the start of
held frames only and discards every held frame offered within a
microsecond of a step or while such an offer waits.
A head that changed between the choice and the dequeue is caught by the
descriptor check in lq_oq. A choice is made only while ``sel_ready`` is high,
because the presentation budget counts from the choice, so lq_egr must keep
``sel_ready`` high until it takes the offer (2 cycles later).

10 Wire plan
============

``wire_free`` is the planned end (including the gap) of the last chosen
frame. On an acknowledged choice it becomes the frame's planned end, and the
frame is queued in an eight-entry plan queue with its floor, its start time
if it is held and ``EPT_MAX`` (plus the write wait of a pending head)
otherwise.

On every transmit SFD stamp the stamp's monotonic count is turned into the
schedule count as ``time_sched - (time_mono - stamp_mono)``. The oldest
planned frame is taken as the stamped one. Its planned start is the later
of its floor and the end of the frame stamped before it, which the port
keeps. The stamped frame's start becomes the earlier of that planned start
and the stamp less the least launch-to-stamp delay (section 12). Its end is
that start plus its planned occupancy, and the frames planned after it are
replayed from that end, each starting at the later of its floor and the
previous end. This takes two cycles per frame and blocks new choices
meanwhile.

Starts and windows are in the schedule count, while a stamp is a time at
the pins, which follow a launch by the fixed latency of the interface
specification, section 12.3. With the stamp's 3 ns tolerance a frame starts
77 to 94 ns (1G) or 28 to 44 ns (10G) before its stamp, so the stamp less
the least delay is never before the real start and at most the stamp's
spread, 17 ns (1G) or 16 ns (10G), after it.

The planned start is never before the real start either, because the plan
is never shorter than the wire. The schedule count advances by the addend
in every core cycle, so at the reset addend a core clock 100 ppm fast and a
transmit clock 100 ppm slow make the wire 200 ppm longer in the schedule
count than nominal. The occupancy of section 8 is lengthened by 200 ppm to
cover this, and on a 10G port its 3 extra bytes cover the deficit idle
count, which lengthens a gap by at most 3 bytes. A held frame starts at its
planned start. An unheld frame starts at the later of its presentation,
which its floor bounds (section 8), and the real end of the frame before
it, which the planned end of that frame bounds. Along the plan queue every planned start
therefore lies at or after the real start.

The replayed start of a stamped frame is thus never before its real start
and at most the stamp's spread after it, and for a held frame it is the
planned start. The wire-free time after the stamp is never before the
stamped frame's real end, and at most the stamp's spread plus the
occupancy's margin over the frame's wire time after it. That margin is 0 to
400 ppm of the wire time, the round-up to a whole ns, and on a 10G port the
part of the 3 bytes that the frame's gap did not use. A planned start
before the stamp less the longest delay shows a wire that ran later than
its plan, and the stamp less the least delay is used then. In every other
case the wire-free time is never later than without the stamp.

The head of the plan queue is copied into a register as it is written or
popped, and the planned start and its compare with the stamp are registered
every cycle from that copy. The replay's start register holds the chosen
start whenever no replay runs, and its occupancy register the head's
occupancy, so the replay's first end is the same add of two registers as
for the frames after it. This puts the choice of start two cycles behind
the plan queue. A stamp is therefore taken one cycle later than its arrival
would allow, and a replay waits until the head has been still for two
cycles.

No sum of the plan carries over more than 32 bits in one cycle. The planned
times of a choice add the relative start, floor or end to the lower half of
the sampled time, and the carry picks the upper half or that half plus one,
both registered with the sample. Each start of the replay likewise carries
its upper half plus one, so that the carry of the lower add picks the upper
half of its end. ``wire_free`` and the step sums are kept as two halves
whose lower carry joins the upper half a cycle later.

A time step reaches ``wire_free`` in the cycle after the step and its carry
one cycle later. An acknowledged choice sets ``wire_free`` to the frame's
planned end and adds the steps since the choice in the same way. The
settle count keeps the next choice at least 7 cycles away, and stamp
pairing does not resume while a step is still being added.

A step, ``tx_up`` low, a plan queue overflow or two stamps waiting at once
clear the plan queue and suspend the
pairing of stamps until the plan has ended at least 2,048 ns before now and
no frame is in flight. Until then the plan is only advanced by planned
occupancies.

The host port has no stamps and is planned only. Its plan counts the read
slots of the calendar, one per turn of 42 core cycles, which the schedule
count follows exactly at the reset addend, so its occupancy has no ppm
margin. A host frame's first chunk is read in the first host slot that its
presentation allows (section 8, with the write wait of a pending head), or
a turn after the last chunk of the frame ahead, whichever is later, and
each further chunk a turn after the one before. The occupancy of the frame
ahead covers that frame's turns, so along the plan every host frame's
first chunk is read before its planned start. With ``m_axis_tready``
high, its last beat then leaves a few cycles after its last chunk is read
and before its planned end, and the next frame's first chunk can be read a
turn after that chunk. A held host frame starts exactly at its planned
start. A host that holds ``m_axis_tready`` low stretches the stream beyond
the plan (section 14).

11 Credit shaper
================

With ``LQ_HAS_CBS = 1`` each port has the departure-event-driven shaper of
*Quality of service control in high-speed networks*, section 3.2.2, per
queue, with a sustainable bucket (interval ``TSEL_SH_TA`` per byte) and a peak
bucket (``TSEL_SH_TP``), both in ns x 2^-16. A departure is the dequeue
acknowledge, at the monotonic count of that cycle, and counts
``max(ELEN, 60) + 24`` bytes. On a departure of ``L`` bytes both levels
drain by the time since the last departure, never below 0, and rise by
``L x TA`` and ``L x TP``. The head may leave again at

``due = now + ceil(max(0, X_TA - B, X_TP))``

with the bucket size ``B = M x (TA - TP)`` (0 when ``TP >= TA``), computed in
hardware for one class per cycle from ``TSEL_SH_M`` (saturated at 65,535
bytes) and the two intervals, in three stages: the saturated burst and the
interval difference, the product in four 16 x 8 parts of the difference,
and their sum. The peak bucket has no tolerance, so
consecutive frames keep the peak spacing. A queue is blocked from the
acknowledge until its new due time is written, 7 cycles later. The update
runs in seven stages: the length products in 8-bit quarters with the level
read, the drain and the product halves, the lower 24 bits of both level
sums, their upper 24 bits with the saturation and the lower excess over the
bucket, the upper excess, the wait, and the due time with the wait's
round-up as a carry in. The drain stage registers the drained level as it
is and a flag where it would fall below 0, and the level sums read the
level as 0 under that flag.

Levels, departure times and due times are in 32-bit monotonic ns. As in
section 3.2.4 of the same book, a background sweep visits one queue per
cycle and marks a queue idle for 2^30 ns or more as expired. An expired
queue is eligible at once and its next departure starts from empty buckets.
The mark is set at a quarter of the range, so that the eight-cycle sweep
always comes before the half range at which the modular comparison breaks.
``TSEL_CTRL[c]`` enables the shaper of class c. A disabled class is never
held by it.

12 Numbers for verification
===========================

.. list-table:: Constants
   :header-rows: 1

   * - Name
     - Value
   * - ``HORIZON``, scan range and static close
     - 32,768 ns
   * - ``SETTLE``, earliest computed start after a request or step
     - 8,192 ns
   * - ``LEAD``, earliest change time after a request
     - 36,864 ns
   * - ``PIECE``, longest emitted segment
     - 512 ns
   * - remainder engine, cycles per request
     - 68
   * - window retire after its close
     - 1 to 2 cycles
   * - ``gate_state`` lag
     - 2 cycles
   * - selection pipeline, window inputs to choice
     - 3 cycles
   * - new head to choice
     - 1 cycle
   * - chunk write to a head that can start
     - 2 cycles
   * - choice to ``deq_valid``, to answer and ``sel_valid``
     - 1, 2 cycles
   * - time sample to first word in the transmit FIFO, read slot free
     - 10 cycles
   * - quiet time before stamps pair again
     - 2,048 ns
   * - plan queue
     - 8 frames
   * - least launch-to-stamp delay
     - 77 ns (1G), 28 ns (10G)
   * - longest launch-to-stamp delay
     - 94 ns (1G), 44 ns (10G)

13 Deviations from the architecture
===================================

* The change time is taken no earlier than the request plus ``LEAD``
  (section 4), because the walker never rewinds. A change time in the past
  starts at the first new cycle start at or after that point, not at or after
  now.
* A restart after a step starts at the first operational cycle start at or
  after now plus ``SETTLE``, not at the current position within the cycle.
* Banks are swapped, not copied, at a switchover.
* A pending head is planned with the longest write wait of its egress kind
  (270 ns on a 10G port), although a frame from a 10G ingress is completely
  written within 14 core cycles of its commit.
* The shaper's expiry mark is set at a quarter of the count range, not half.

14 Not built and known weaknesses
=================================

* After the stamp of an unheld frame that started before its planned
  start, the plan can restart up to 17 ns (1G) or 16 ns (10G) after the
  frame's real start (section 10), never later than without the stamp.
* A wire that runs later than the plan by less than the stamp's spread of
  17 ns (1G) or 16 ns (10G) is not seen by a stamp, and the plan keeps the
  planned start. The plan never runs behind the wire while ``EPT_MAX``
  bounds the presentation and the occupancy bounds the wire time. The
  occupancy bounds it while the schedule count runs at most 100 ppm faster
  than real time, which holds at the reset addend and for a count that
  follows a grandmaster within 100 ppm. A slew or a larger raise of the
  addend shortens the plan against the wire by the excess.
* The host port's plan counts the read slots of the calendar, so it is the
  stream with ``m_axis_tready`` high. A host that holds ``m_axis_tready`` low
  (interface specification, section 14.2) stretches the stream beyond any
  plan. A gated host class can then send after its gate has closed, and a
  frame held behind it starts late. The plan also assumes that the host
  reader is granted every read slot in which it has a written chunk and a
  credit, and it is counted in core cycles at the reset addend, so any
  addend above that value shortens it by the whole raise.
* A frame chosen before a step is offered with its start in the old time.
  If it is held, it is lq_egr's step discard that must drop it, or it
  launches while the restarted list keeps the gates closed.
* A new change request after the walker has finished a cycle that it cut
  for the replaced request, or has emitted the extension, leaves that cycle
  cut or extended.
* A stop of the walker for a class with very short windows and gaps can hide
  the next window of another class until too late (section 3).
* With the static states (gates disabled), an open class's close moves with
  the time, so a switch from disabled to enabled is not protected against
  frames already chosen.
* The remainder engine is shared, so eleven simultaneous restarts take up to
  about 4.6 us, within ``SETTLE``.
* A new request while ``GATE_STATUS[0]`` is still set, after the walker has
  already installed the pending list, cannot withdraw that change. The list
  starts at the first ``S`` and again at the new one (section 4).

15 Verification
===============

Both testbenches are in ``dv/unit/sched`` and check against models written in
the testbench. The gate testbench runs a behavioral gate-list model
(``lq_gate_model.svh``) of two ports through random lists (1 to 8 entries,
10% of intervals 0, cycle times above, below and equal to the interval sum),
eleven switchovers per port with the extension and cut cases, change times
in the past and inside ``LEAD``, also while the list runs entries of 40 to
250 us that the walker emits in pieces, a change that cuts the walker's
current cycle replaced by one beyond that cycle, backward and forward steps,
a step with a change pending, and a new request of the pending list made
after the walker has installed it but before its start. A separate case
(``+gate_change_gap``) requests two changes with past change times, timed
against a cycle start ``B`` of an old list with a 4 us extension: one
starts 600 ns after ``B``, with ``B`` beyond the extension floor, and must
extend the cycle before ``B``, the other starts 3,000 ns after ``B``, with
``B`` below the floor, and must cut the cycle from ``B``. Besides the model
comparison it samples the gate states between the change time and the new
start, where the old list must hold. It
checks every new or grown window against the model (open throughout, opens
on an opening edge, no window skipped, closes on a closing edge or a
switchover), ``gate_state`` against the model every cycle, every computed
start against the rule of section 4 (exactly, except for a replacing request,
which may start later), static states, read-back of both banks and the error
cases. Requests on a running port with the base 2^62 + 2^40, 2^62 + 2^60
and 2^63 - 2^40 ns after the time (change time 0), or 2^62 + 1 ns after or
2^62 ns before a change time 200 us ahead, must each be refused with one
GATE_ERROR while the old list runs on. A base 2^62 ns after the time
(change time 0), 2^62 ns after such a change time or 2^62 - 1 ns before it
must leave the request pending without an error, and the last of these
must start. In the installed-list case it reads the operational bank back after
the second start and requires one GATE_SWITCH, at that start. The request
time is taken from the register bus as the time of the cycle before the
``GATE_CMD`` write, and a pending request's from the step cycle. The selection testbench checks strict priority, line
rate at 10G without holds, exact fill (a held frame whose window is exactly
its occupancy long is sent, one ns shorter is refused) on a 1G, a 10G and the
host port, a frame that misses the rest of its window and is launched exactly
at the next window after closed gaps of 1, 10, 100 and 300 ns on the same
three ports, the hold rule, two frames held for one 10G window with the
first still marked by its write engine (the second must be planned from the
first's end, not from that end plus the write wait), re-anchoring with a
late and an early wire, no choice while ``tx_up`` is low, the shaper
against a dual-bucket model, random traffic on three ports with residence
removals racing the dequeues, and a head removed in the cycle of its
choice, whose dequeue is refused and after which the port sends the next
head. On the host port a held frame of 1,000 bytes and one of a drawn
length are each sent at the open of a window of their occupancy and
refused from one a calendar turn (126 ns) shorter, and two held host frames
of drawn lengths in one window of both occupancies must be planned at the
open and at the first one's planned end.
A further case gives a class 5 head the write mark of its port kind, on a 10G
and a 1G port with class 0 frames waiting: class 0 must leave while the
mark stands, class 5 next once it clears (one class 0 frame already chosen
allowed), class 5 alone must still be chosen, and the mark of the other
kind must not hold it back. A copy of the design that picks among all
eligible heads, as before the rule, fails it on both ports.
The write-wait case gives every frame a receive stamp of just now. On each
port kind, a frame committed 3 us before a window that it exactly fills and
a frame still marked must both be held and start at the open. On the 10G
port with ``TSEL_LEAD`` at 230 ns, a frame for a window that opens about
230 ns after its choice must be held and met while it is not marked, and
must not be held while port 9 still marks it. A class 7 frame held behind
an unheld 1500-byte frame must be planned from that frame's end, plus
270 ns only while the first frame is marked. A copy of the design that
counts a head as unwritten for 8 ns per byte plus 384 ns after its receive
stamp fails the case with 8 errors.
The shaper cases are a burst, an idle time across a whole wrap of the
monotonic count, a burst across the wrap, an average level that saturates,
rates and burst written under traffic, and the enable cleared and set again
with a due time pending. The testbench moves the monotonic count ahead in
steps of 2^30 ns to stand for long idle times.
Its egress model presents a frame at the figures of section 8 (2 to 11 ns
after the first word on a 1G port), and every hand-off fails the test if
the frame is presented more than 1 ns, the count's resolution, after its
planned start. Its MAC model keeps starts and ends in ps on a wire that
runs up to 200 ppm faster or slower than nominal in the schedule count
(random within that range in the random traffic), and fails the test if any
frame starts outside its window or ends after its close. The host stream
is modelled by read turns instead. The stored frame is taken as ``ELEN +
4`` bytes, each chunk's first beat leaves a turn (42 cycles of 3.003003 ns)
after the one before, the last chunk's beats follow one per cycle, at least
8 beats in all, and the next frame starts no earlier than a turn per chunk
after the first beat of the frame ahead. A copy of the design that plans
the host at 8 bytes per core cycle fails the host cases and the random
traffic. It stamps each
frame at a whole ns 77 to 94 ns (1G) or 28 to 44 ns (10G) after its real
start, the range of the launch latency to the SFD instant with the stamp's
3 ns either way. In the random traffic and the drift case below, every
replay of the 1G and the 10G port is checked: the replayed end of the
stamped frame must lie from its real end to the stamp's spread plus the
occupancy's margin over its wire time later, and the wire-free time after
the replay must not lie before the real end of any frame on the wire.
A further case holds a 1,333-byte class 0 frame that exactly fills its window
on the 10G port and queues an 89-byte class 7 frame, once the first frame's
stamp is in, for a window that opens 16 ns after the first frame's planned
end. The second frame must be held and planned at its open. On the RTL that
took the stamp less only the preamble, the case fails with the second frame
planned 11 to 17 ns late, and the early-wire re-anchor case fails as well.
In the stamp-anchor case every stamp of the port comes at the longest
delay, 94 ns (1G) or 44 ns (10G), on a wire 200 ppm long. A class
7 window opens exactly at the planned end of the stamped frame, and its
frame is queued once that stamp is in. The stamped frame is held for a
window that it fills, or sent unheld right behind such a frame. On the 1G
and the 10G port the class 7 frame must be held, planned at the open and
start there, no more than 3 ns per planned frame after the stamped frame's
real end. On the RTL that restarted the plan at the stamp less the least
delay, all four fail with the class 7 frame planned 12 to 17 ns late.
In the drift case a class 5 frame is held for its window's open and 7 to 11
more follow it back to back, unheld, on a 1G and on a 10G port, with the
wire 200 ppm longer than nominal in the schedule count and again 200 ppm
shorter. The frames carry 1,446 to 1,518 bytes after tag edits, and the
window is as many occupancies at +100 ppm long as there are frames, so on
the long wire the last 1G frame would end after the close and must be
refused. A class 7 frame for the window that opens at that close must be
held, planned at the open and start there. Besides the replay checks above,
only the first class 5 frame may be held, the train must have no gap, and
all but the last class 5 frame must be sent (exactly those on the long 1G
wire). On the RTL with the occupancy at +100 ppm, and the testbench's
occupancy set to match, seeds 114 and 1 to 6 all fail the long 1G run. The
replayed end lies up to 4.1 ns before the real end and the wire-free time
up to 4.6 ns before the end of the wire, and in five seeds the last frame
is sent and ends 4 or 5 ns after the close, with the class 7 frame planned
up to 20 ns after its open or starting 3.4 ns late. The stamp-anchor case
fails there too, with its 1G class 1 frame ending 1 ns after the close. The
runs on the short wire and on the 10G port pass there in the seeds that
reach them, because the short wire and a 10G frame's 3 bytes of idle count
keep the plan long.

.. list-table:: Results
   :header-rows: 1

   * - Test
     - Simulator and seeds
     - Result
   * - ``gate_lists_vlt``
     - Verilator, seed 111
     - pass, 14.9 million checks, 13 extensions and 20 cuts, 35 starts
       checked exactly, 6 of them at the request plus ``LEAD``. One
       boundary below the extension floor is now cut
   * - ``gate_lists_sim``
     - the simulator, seed 112
     - pass, 17.2 million checks, 14 extensions and 19 cuts, one replaced
       change, 35 starts checked exactly
   * - ``gate_replace_busy_sim``
     - the simulator, seed 113
     - pass, 1.3 million checks
   * - ``gate_change_gap_sim``
     - the simulator, seed 115
     - pass, 1.9 million checks, one extension and one cut after past
       change times
   * - none, outside ``make test``
     - Verilator, seed 113
     - pass
   * - ``tsel_select_sim``
     - the simulator, seed 114
     - pass, 351,877 checks, 777 holds and 509 checked replays up to the
       end of the random traffic, no refused dequeue there and one in the
       removal at the choice, 29 s of processor time
   * - ``tb_lq_tsel``, outside ``make test``
     - Verilator, seed 114, without coverage
     - pass, 351,986 checks, 485 checked replays in the random traffic

The gate test simulates 3.4 ms. On the RTL before the base time check of
section 6, ``gate_lists_sim`` fails with 45 errors. The five far requests
are left pending without GATE_ERROR, 29 writes after them are refused,
and three starts computed for them fail the start check of the model.

On the RTL before the fix of the request
made after the walker has installed the pending list, ``gate_lists_sim``
fails with 55,829 errors: the previous list's windows and gate states after
the second start, a GATE_SWITCH at the first start, and the previous list
read back from the operational bank. On the RTL before the extension floor
of section 4, ``gate_change_gap_sim`` fails with 4,413 errors, because the
second change extends the cycle before ``B``. The gate results above are those of the
RTL after the split into ``lq_gate_regs``, ``lq_gate_walk`` and the
sequencer. On the RTL before the change time rule of section 4 (walker
without pieces, change time taken no earlier than the scanned end), the same
testbench fails seed 111 with eight change starts off the rule, among them
both starts inside ``LEAD`` and the past change on the list of long entries,
and 546,485 errors in all. The replaced-change case fails with 292,623
errors on the earlier cut rule, and the hold-boundary case of the selection
test fails
when a frame is held only if its window opens after the latest presentation
time and is otherwise sent at once, as the first build did (frames start
before their window opens). With the write wait still added to a held
frame's planned end, the case of two frames held behind a frame just
received fails with the second planned 270 ns after the first has ended.
The selection results are those of the final RTL.

``formal/lq_gate_walk.sby`` proves ``lq_gate_walk`` with ``PIECE`` = 16 ns
and, in place of ``lq_gate_fetch``, an entry queue whose head holds until it
is popped and then takes any value. Every segment that reaches the window
builder is 1 to ``PIECE`` ns long, proven unbounded by k-induction at depth
3 with the piece registers, the cycle bounds and the split entry at the head
as further proven assertions. The only assumption is that a cut comes while
the walker is frozen, which ``lq_gate_chk`` asserts in simulation (the
bound checker carries the piece length as well). Two cover properties reach
a piece of a split entry and an extension piece. The proof found three
faults that the unit test had not hit, now fixed: an empty piece after a
replacing request gave a cut cycle its length back, a wrapped piece limit in
a cycle ending within ``PIECE`` of 2^32 ns, and an empty extension piece
after a cut at the pieces already emitted. On a copy with the first fault put
back, the induction fails. The bound on the scanned range (section 3) is not
proven.

``formal/lq_gate_win.sby`` proves that a window of a class covers only
time that a taken segment with the class's bit set covers, and
``formal/lq_tsel_fit.sby`` proves the eligibility rule of section 8 at the
choice of a 10G port with free write marks, for every start of an unheld
frame from the earliest presentation to the fit start plus the write wait,
and for a held frame at its fit start. Both are unbounded, at two classes.
On a copy in which an unwritten head that is not held needs only its
occupancy, the induction step of the selection proof fails.
The design description, section 8.4, gives their rules, results and what
they leave out. ``lq_gate_chk`` and ``lq_tsel_chk`` carry the same
properties for simulation.

Mutants of the fit compare, priority, hold, look-ahead, re-anchor,
extension, window growth, shaper burst and shaper drain were each caught by
these tests. Both units lint clean with Verilator ``-Wall`` and slang, the
selection unit in both builds.
