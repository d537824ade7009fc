==============================================
Time base and register slave (lq_time, lq_csr)
==============================================

1 Time base
===========

1.1 Counts
----------

lq_time keeps one fraction register and three counts, all advanced in every
core cycle by the same effective addend. The effective addend is the
programmed ``{ADDEND_NS, ADDEND_FRAC}`` plus the slew adjustment of
section 1.4. ``ADDEND_NS`` must be at least 1.

The counts on the time bus are listed below.

=================  ======  =====================================================
Signal             Width   Content
=================  ======  =====================================================
``time_sec``       48      PTP seconds
``time_ns``        30      PTP nanoseconds, 0 to 999,999,999
``time_sched``     64      schedule count, PTP time in ns modulo 2^64
``time_mono``      32      monotonic ns count, never stepped or set
(internal)         32      fraction of a nanosecond, shared by every count
=================  ======  =====================================================

The schedule count is advanced by the addend, never computed by a multiply,
and equals ``time_sec x 10^9 + time_ns`` modulo 2^64 in every cycle (checked
by an assertion). A step shifts the PTP time and the schedule count by the
same amount and leaves the monotonic count alone, so in every cycle without
``time_step`` the schedule and monotonic counts advance by the same number of
nanoseconds.

1.2 Pipeline
------------

The addend passes two register stages before it reaches the counts: the
effective addend (programmed value plus slew adjustment) and the increment
registers. The increment registers hold the nanosecond increment in three
forms, less 0, less 10^9 and less 2 x 10^9, so that the count stage adds the
fraction (32 bits), then adds each form to the nanoseconds with the fraction
carry (32 bits) and keeps the largest non-negative result. The seconds take
the matching increment of 0, 1 or 2 from three 48-bit adders that run in
parallel. The schedule count is a carry-select pair of 64-bit adders chosen by
the fraction carry. The longest path is thus two 32-bit additions and a
select.

The latencies that a verifier needs are the following.

===============================================  ==================================================
Event                                            Effect
===============================================  ==================================================
core reset released                              counts are zero and first advance at the 3rd edge
write to ``ADDEND_NS`` or ``ADDEND_FRAC``         first used at the 3rd edge after the write's edge
``CMD[1]`` step or ``CMD[2]`` set written         applied in the 36th cycle after the request cycle
``CMD[0]`` capture written                        time bus of the request cycle is captured
PPS, step, slew and stamp causes                 on ``irq_evt`` one cycle after the event
===============================================  ==================================================

Here the write's edge is the clock edge that ends the register request cycle.

1.3 Step and set
----------------

A step adds the signed offset ``{SET_SEC, SET_NS[29:0]}``, negative when
``SET_NS[31]`` is set, to the PTP time and the schedule count, and leaves the
fraction unchanged. A set makes the PTP time equal to ``{SET_SEC, SET_NS}``,
fraction zero, in the cycle before the request cycle of the command write.
That is the cycle after the write completes at the AXI4-Lite pins, because
lq_csr registers the request once. The unit snapshots the time in the request
cycle and the increment of the cycle before, and turns the set into a step by
the operand less the snapshot plus that increment. The whole nanoseconds of
this offset take the step path. Its fraction is added to the effective addend
in the cycle before the step applies, so every count moves by the exact offset
at one edge. The monotonic count shares the fraction and so gains that
fraction, below 1 ns, at a set.

Both run a sequence of 34 cycles. An operand with ``SET_NS`` of 10^9 or
more is reduced by 10^9 with a carry into the seconds, the seconds are
multiplied by 10^9 one constant bit per cycle (30 cycles, the product kept as
a sum and a carry row), the nanoseconds are added, and the offset is brought
into the form of whole seconds (modulo 2^48) and nanoseconds below 10^9. The
product is resolved in two 32-bit halves in the last two cycles, and the
seconds offset and its neighbours are formed in 24-bit halves while the
product runs, so no cycle of the sequence holds a carry chain over 32 bits.
The offset
then enters the increment registers for one cycle, so the counts move in one
step in the 36th cycle after the request cycle. In that cycle ``time_step``
pulses and ``time_step_delta`` holds the signed change of the schedule count
in nanoseconds (exactly the offset), and the TIME_STEP cause follows one cycle
later. No PPS pulse is started by a step or a set, even one that changes the
seconds.

``STATUS[0]`` is set from the command until the cycle in which the new time
appears. A step or set command written while it is set is ignored. When
``CMD[1]`` and ``CMD[2]`` are written together, the set is done.

1.4 Bounded slew
----------------

``CMD[3]`` loads the remaining offset with ``SLEW_NS`` (signed, ns) in units
of 2^-32 ns, replacing any offset still left. In every cycle the adjustment is
the remaining offset limited to ``±SLEW_RATE``, and it is added to the addend
fraction and taken off the remaining offset. The advance per cycle therefore
never differs from the programmed addend by more than ``SLEW_RATE`` x 2^-32 ns,
the time is never stepped, and the offset is absorbed exactly after
``ceil(|SLEW_NS| x 2^32 / SLEW_RATE)`` cycles. ``STATUS[1]`` is set while an
offset remains, and SLEW_DONE is raised when it reaches zero. A slew of 0 ns
raises no cause, and a ``SLEW_RATE`` of 0 never ends. The monotonic count uses
the same effective addend, so durations follow the slewed rate.

The remaining offset keeps its sign for the whole run, so it is held as that
sign and a word that only shrinks: the offset itself when positive, its
complement when negative. The word is cut into parts of 16, 24 and 24 bits,
and the borrow out of each part is taken from the next part one cycle later.
Whether the offset exceeds the rate is decided by equality tests on the
parts and their borrows and a 16-bit compare, so no cycle holds a carry
chain over 24 bits.

1.5 Pulse per second
--------------------

While ``PPS_CTRL[0]`` is set, ``pps_out`` rises in the cycle in which the
seconds count increments by counting through 10^9, and stays high for
``PPS_CTRL[31:8]`` core cycles (a width of 0 gives one cycle). A new second
restarts the pulse. Clearing the enable drops the output in the next cycle.
The PPS cause is raised for each such second, also while the output is
disabled, so software can count seconds without driving the pin.

1.6 SFD stamps
--------------

An ``rx_sfd[p]`` or ``tx_sfd[p]`` pulse in cycle t gives ``*_stamp_valid[p]``
and the stamp in ``LQ_STAMP`` layout in cycle t + 2. The stamp is the time of
the edge that ends cycle t, at which lq_time samples the pulse, less the
compensation of the port kind and, on ports 8 and 9 only, plus 0.8 ns per
lane before the SFD's lane. The lane input of ports 0 to 7 is ignored.
Receive and transmit stamps are formed the same way.

The stamp channels see the time bus of cycle t, which is one effective addend
older than the sampling edge, so the addend is added back. The edge is where
lq_mac measured its latencies (lq_mac unit document, section 5).

The stamps are computed as follows.

=========  ===================================================================
Stamp      Value
=========  ===================================================================
receive    time + addend - ``COMP_RX_1G`` or ``COMP_RX_10G`` + 0.8 ns x lane
transmit   time + addend - ``COMP_TX_1G`` or ``COMP_TX_10G`` + 0.8 ns x lane
=========  ===================================================================

The time is taken to 1/16 ns (nanoseconds and the top four fraction bits,
truncated). The effective addend less the compensation plus half a
nanosecond is kept in one register per stamp kind, with the addend rounded to
1/16 ns, and is one cycle behind a register write. The lane term is
0.8 ns x lane rounded to 1/16 ns (0, 13, 26, 38, 51, 64, 77 and 90
sixteenths), and the result is rounded to the nearest nanosecond, halves
upward. The stamp is thus within 0.62 ns of the exact value. A result below
zero borrows a second, one of 10^9 or more carries one. The monotonic part of
the stamp is moved and rounded the same way, modulo 2^32.

The compensation registers hold ns in bits [15:0], and bits [31:16] read as
zero. They include the synchronizer delay of lq_mac. Their reset values come
from ``sw/lq_regs.h`` (``LQ_TIME_COMP_*_RESET``) and are listed below with
the mean latency from the SFD instant of the interface specification,
section 12.1, to the core event. A receive instant lies one port clock
before the edge at which the MAC samples the SFD. Each reset value is the mean
latency rounded to the nearest nanosecond, halves upward.

===============  ============  =====
Register         Mean latency  Reset
===============  ============  =====
``COMP_RX_1G``   26.5 ns       27
``COMP_RX_10G``  23.3 ns       23
``COMP_TX_1G``   10.5 ns       11
``COMP_TX_10G``  10.5 ns       11
===============  ============  =====

1.7 Event inputs
----------------

Each of the four ``evt_in`` inputs passes a two-flop ``lq_sync_bit`` and an
edge detector (rising, or falling when ``EVT_CTRL[1]`` is set, only while
``EVT_CTRL[0]`` is set). An edge is seen between one and two cycles after it
happened, so the stamp is the time bus of the detect cycle less 1.5 times the
effective addend, rounded to the nearest nanosecond with a borrow across the
second where needed. The stamp is within half a core cycle plus 0.5 ns (2.0 ns
at the default addend) of the true instant. Stamps enter a FIFO of four
entries (seconds [31:0] and ns). An edge that finds the FIFO full is dropped,
and the EVENT_TS cause is raised only for an edge whose stamp was stored.
``EVT_SEC`` and ``EVT_NS`` show the oldest entry, ``EVT_NS[31]`` is its valid
bit, and a read of ``EVT_NS`` removes it. Both read 0 when the FIFO is empty.

1.8 PTP timestamp FIFOs
-----------------------

Each Ethernet port has a receive and a transmit FIFO of eight entries of
seconds [31:0], nanoseconds, message type and sequence id. A receive record
from lq_parse (``rx_ts_valid``) is written to the FIFO of ``rx_ts_port``.
Records for port 10 are ignored.

Every frame handed to a MAC (``tx_ts_valid[p]``, PTP or not) enters a pending
FIFO of eight entries of the port, and every transmit SFD stamp of the port
enters a stamp FIFO of eight entries beside it. lq_egr hands a frame over
with its last word, so a frame's stamp can come before or after its entry.
Whenever both FIFOs hold an entry, the two oldest leave together, and when
that frame is a PTP frame (``tx_ts_ptp``), the stamp with its message type
and sequence id is written to the transmit FIFO. A pair leaves in the cycle
after its later half arrives. While ``tx_up[p]`` is low, both FIFOs of the
port are held empty, so a frame cut by a transmit reset cannot shift the
pairing. An entry that finds its pending or stamp FIFO full is dropped.

A record that finds its FIFO full is dropped. The PTP_TS cause is raised for
every record that is stored, never for a dropped one. ``TSF_SEC``,
``TSF_NS`` and ``TSF_ID`` show the oldest entry, ``TSF_ID[31]`` is its valid
bit, and a read of ``TSF_ID`` removes it. All three read 0 when the FIFO is
empty.

1.9 Register window
-------------------

Every request is acknowledged in the cycle after ``rb_req``. Reads of
``CMD`` return 0. Writes to read-only registers are ignored and acknowledged
without error. Offsets not in the map, including offset 0xC of each event and
each timestamp FIFO window, answer ``rb_err``. Reads that remove an entry do
so at the clock edge that ends the request cycle.

2 Register slave
================

2.1 AXI4-Lite
-------------

lq_csr holds one write and one read. AW and W are accepted in either order or
together, each into its own slot, and the write starts once both are held.
``awready`` and ``wready`` are low while their slot is full or a write
response waits, and ``arready`` is low while a read is held or its response
waits. ``bvalid`` and ``rvalid`` rise in the cycle after the access ends.
Write strobes and the protection bits are ignored, so every write stores all
32 bits.

The address selects a 4 KiB window by bits [15:12]. Window 0 holds the global
registers inside lq_csr, windows 1 to 10 are the units in the order MAC,
PARSE, FWD, PSFP, BUF, OQ, TIME, GATE, TSEL, EGR, and windows 11 to 15
(0xB000 to 0xFFFF) answer SLVERR without a register bus request. Read data
is 0 with SLVERR.

2.2 Register bus
----------------

One request is open at a time. ``rb_req[unit]`` pulses in the cycle after the
request is issued, and ``rb_wr``, ``rb_addr`` (address bits [11:0]) and
``rb_wdata`` are held until the answer. ``rb_ack`` of that unit ends the
access, with SLVERR when ``rb_err`` is set. ``rb_req[0]`` is never raised.

When a read and a write both wait to be issued, the write goes first. A
read that waits together with a write to the same offset thus returns the
written value. A master that issues writes without a gap can hold a read back
for as long as it does so.

A watchdog ends a request that gets no ``rb_ack`` with SLVERR in the 64th
cycle of the request, counting the ``rb_req`` cycle as the first. An ack in
that cycle still counts. The register bus has no request tag, so a unit that
missed the watchdog is marked silent until its late ack arrives, and that ack
is discarded. An access to a silent unit is answered SLVERR in the cycle it
is issued, with no bus request, and has no effect. Accesses to other units
are served as usual. A unit that never answers stays silent until the core
is reset.

2.3 Global registers
--------------------

The registers of window 0 are listed below. Other offsets of the window
answer SLVERR.

===========  =======  ====  =========  =================================================
Register     Offset   Kind  Reset      Content
===========  =======  ====  =========  =================================================
ID           0x000    RO    4C510100   fixed
CAPABILITY   0x004    RO    build      [0] filtering and policing, [1] credit shaper,
                                       [15:8] 11 ports, [23:16] 8 classes
STATUS       0x008    RO    0          [0] ``core_ready``
SCRATCH      0x00C    RW    0          any value
IRQ_STATUS   0x010    W1C   0          [15:0] sticky causes
IRQ_MASK     0x014    RW    0          [15:0] 1 = cause drives ``irq``
IRQ_RAW      0x018    RO    0          [15:0] causes in the cycle the read is done
HOST_CTRL    0x020    RW    3          [0] host receive enable, [1] host transmit enable
===========  =======  ====  =========  =================================================

2.4 Interrupts
--------------

The causes are ``irq_evt`` together with the INIT_DONE cause, which lq_csr
raises itself in the cycle after ``core_ready`` rises. A cause sets its
``IRQ_STATUS`` bit at the next edge. A write of ones to ``IRQ_STATUS`` clears
those bits at the edge of the cycle in which the write is done, and a cause
that arrives in that same cycle leaves its bit set. ``irq`` is a flop that
holds the OR of ``IRQ_STATUS & IRQ_MASK`` of the cycle before.

2.5 Host receive
----------------

Beats of ``s_axis`` become words of the port 10 receive stream through a
two-entry register slice, so a word can leave in the cycle after its beat is
accepted. ``s_axis_tready`` is high when the slice has room and either a frame
is in progress or ``core_ready`` and ``HOST_CTRL[0]`` are both set. A frame in
progress is thus always finished, and the port closes only between frames.

The buffer takes a host word only while its write engine has an open chunk,
and it can stop only after a word that closes a 32-byte chunk (the fourth
word of a chunk or the last word of a frame). After such a word is accepted,
``s_axis_tready`` stays low until the slice is empty and the buffer's ready is
high again. No beat therefore waits in the slice for a write slot, and the
last beat of a frame reaches the buffer one or two cycles after it is
accepted. The pause costs about three cycles a chunk, far below the one write
slot in 42 cycles that the host port has.

Each word carries the following.

=============  ==============================================================
Field          Value
=============  ==============================================================
``rx_sof``     first beat of a frame
``rx_eof``     ``tlast``, or the word that makes the frame longer than 1,518 bytes
``rx_nbytes``  8, or on the last word the position of the highest ``tkeep`` bit plus 1
``rx_status``  RUNT for a frame of 1 to 59 bytes, OVER for one longer than 1,518, else OK
``rx_stamp``   time bus (seconds, ns, monotonic) of the cycle the first beat is accepted
``rx_meta``    ``tuser`` of the first beat
=============  ==============================================================

Host frames carry no FCS, so 1,518 bytes is the default maximum of 1,522
less the FCS and 60 bytes is the smallest frame that is stored. Frames shorter
than 60 bytes are not padded. They end with RUNT and are dropped like runts
from a MAC, because the schedule and fit checks take the stored length as the
wire length. Software pads them. A frame longer than 1,518 bytes is ended with
OVER at the word that crosses the limit, and its remaining beats are accepted
and discarded up to ``tlast``. ``tkeep`` must be contiguous from bit 0 on the
last beat and is ignored on other beats.

2.6 Host transmit
-----------------

Words of the port 10 transmit stream pass a two-entry register slice to
``m_axis``. ``m_axis_tkeep`` has the low ``tx_nbytes`` bits set,
``m_axis_tlast`` is ``tx_eof``, and ``m_axis_tuser`` carries the
``tx_tuser`` of the frame's first word on every beat of the frame.
``m_axis_tready`` back-pressures ``tx_ready``. ``HOST_CTRL[1]`` is sampled at
each first word, and a frame that starts while it is clear is taken from
egress and dropped whole, so egress never stalls on a disabled host. Each
dropped frame raises ``tx_discard`` for one cycle after its first word, and
lq_egr counts it in ``LQ_EGR_ABORTS`` of port 10 (drop reason TX_ABORT). A
frame whose first word was taken while the enable was set is sent whole even
if the enable clears during it, and is not counted.

Frames shorter than 60 bytes are padded with zero bytes to 60. The end word
is filled with zeros (bytes beyond ``tx_nbytes`` are cleared), and zero beats
follow up to the eighth beat, which carries 4 bytes and ``m_axis_tlast``.
``tx_ready`` is low while the zero beats are sent. Bytes beyond ``tx_nbytes``
of the end word of a frame of 60 bytes or more are passed unchanged and
lie outside ``m_axis_tkeep``.

2.7 Reset
---------

In core reset and in the first cycle after it, ``s_axil_awready``,
``s_axil_wready``, ``s_axil_arready`` and ``tx_ready`` are low, and a
transfer can be accepted from the second cycle. Register accesses are thus
served while the units sweep their tables, so software can poll
``STATUS[0]``. ``s_axis_tready`` stays low until ``core_ready``. A reset drops
the words held in both register slices and any open register access.

The three AXI4-Lite readies and ``s_axis_tready`` are also gated by the reset
input itself. A flop with an asynchronous reset is cleared by an edge of the
reset, so a reset that is already low at power-up clears it only at the first
clock edge, and a ready made of flops alone could be high until then.
``lq_rst_sync`` gates its output with its input for the same reason, so the
core reset is low from the start.

3 Verification
==============

Two unit testbenches in ``dv/unit/timecsr`` run on Verilator and on the
simulator with the bound checkers of ``dv/checkers`` enabled.

``tb_lq_time`` compares the time bus in every cycle with an exact model that
keeps the time as an integer count of 2^-32 ns and derives seconds,
nanoseconds and the schedule count by division. It covers register reset
values (the compensation resets taken from the mean latencies of the lq_mac
unit document), unmapped offsets, capture, 34 rollovers at 10^9 under random
fractional addends of 100 to 255 ns, 42 steps forward and back (zero ns,
operands of 10^9 ns or more, across the second), sets, two slews (per-cycle
bound, exact absorbed offset, duration), PPS width and timing including a
step across a second and the PPS cause with the output disabled, 200 rounds
of random SFD pulses on all 20 stamp channels with random compensation and
lanes against the model time of the sampling edge (within 0.62 ns), event
edges at random points inside a cycle (within 2.05 ns) with FIFO overflow,
and the receive and transmit timestamp FIFOs with overflow. The transmit
pairing is checked with stamps both before and after their frames, with a
lone stamp lost in a ``tx_up`` low period, and after the stamps left over by
the SFD test are cleared the same way. The EVENT_TS and PTP_TS causes are
counted against the entries the model stores, also for a full receive FIFO.

``tb_lq_csr`` drives AXI4-Lite with random delays and the three AW and W
orders against unit models with ack delays of 1 to 16 cycles. It covers every
global register, SLVERR for unmapped offsets and windows (with no bus
request), overlapping reads and writes, a write served ahead of a read that
waits together with it (after a read and after a write), the watchdog, a
unit that answers after the watchdog (no request to it and SLVERR until its
late ack, other units served meanwhile),
sticky interrupts with a cause in the clear cycle, the irq output, host
frames both ways with random back-pressure including the length limits and
the padding of frames of 1 to 59 bytes to 60, the receive and transmit
enables (also changed during a frame), one ``tx_discard`` event for each frame
dropped at a clear transmit enable and none for a frame sent, and a core
reset in mid-traffic
followed by a read accepted in the first ready cycle. ``tb_lq_time`` also
resets the unit during a slew and reads a register in the first cycle after
the reset.

The results are given below.

=========================  ======================  =============================
Test                       Simulator, seeds        Result
=========================  ======================  =============================
``tb_lq_time``             Verilator, 41           passed
``tb_lq_time``             simulator, 42           passed
``tb_lq_csr``              Verilator, 43           passed
``tb_lq_csr``              simulator, 44           passed
``tb_lq_csr_power_on``     Verilator, 46           passed
``tb_lq_csr_power_on``     simulator, 45           passed
=========================  ======================  =============================

``tb_lq_csr_power_on`` holds the reset pin low from time 0 with no edge,
loads the flops behind the host and register ports with the values that open
them, offers a host beat and every AXI4-Lite channel throughout, and checks
after every edge and between edges that no ready is high and no transfer is
taken. It then resets six times in mid-frame with the stream still offered
and checks the first frame after each release.

The same testbenches were run (seeds 41 and 43) against the RTL without the
stamp, pairing, cause, order and padding rules of sections 1.5 to 1.8, 2.2
and 2.6, and failed on each of them: compensation reset values, receive stamps
off by the addend and the lane sign, transmit stamps off by twice the
compensation, transmit entries missing where the stamp came first, PTP_TS and
EVENT_TS counts above the stored entries, no PPS cause with the output
disabled, the read served ahead of the waiting write, and unpadded short
frames.

One-line faults, each applied to a copy of the RTL, were caught by these
tests (seed 1). They are listed below with the failing test.

==========================================  =====================================
Fault                                        Failing test
==========================================  =====================================
clear taking precedence over a new cause     ``tb_lq_csr``
stamp rounding removed                       ``tb_lq_time``
nanosecond wrap select ignoring the carry    ``tb_lq_time`` (``a_ns_range``)
runt limit at 58 bytes                       ``tb_lq_csr``
watchdog after 41 cycles                     ``tb_lq_csr``
event delay of one cycle                     ``tb_lq_time``
non-PTP frames written to the FIFO           ``tb_lq_time``
slew limit applied with the wrong sign       ``tb_lq_time``
host transmit enable not sampled per frame   ``tb_lq_csr``
==========================================  =====================================

Both units are free of lint warnings (Verilator ``-Wall`` and slang, lq_csr in
both builds) and pass the synthesis lint. Synthesized alone against the
slow-corner RVT cells at a 3.0 ns clock, lq_time (61,400 cells, 22,700 of them
flops) met the clock by 58 ps at area-optimized sizing and lq_csr (3,400
cells) by 692 ps, both by the synthesis estimate of the layout. No layout was
run. Most of the flops of lq_time are the 20 timestamp FIFOs (13,100 bits) and
the 20 stamp channels (4,500 bits).

4 Deviations and limits
=======================

- The compensation registers implement bits [15:0] only.
- The transmit pairing assumes that every frame handed to a MAC while
  ``tx_up`` is high yields one transmit SFD, and the reverse. A frame that
  the MAC discards whole while its transmit is disabled (``MAC_CTRL[1]``
  clear) sends no SFD, and shifts the pairing of that port until ``tx_up``
  falls or the core is reset.
- The compensation registers take whole nanoseconds, so the rounding of the
  18.5 ns and 10.5 ns latencies leaves a bias of 0.5 ns.
