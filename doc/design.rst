==========================================
Lacquer-TSN design description
==========================================

1 Block structure
=================

Lacquer-TSN is a store-and-forward, output-queued switch built around one
shared packet buffer. Frames enter through eleven port front ends, are
classified once in a shared header pipeline, are written to the buffer in
32-byte chunks by a time-division calendar and are queued per egress port and
class. Each egress port selects frames by gate state, fit and priority, reads
them back in its own calendar slots and launches them at a computed time.

The units of the top level ``lq_top`` are listed below. Their interfaces are
specified in ``doc/unit_ports.rst`` and the records in
``rtl/include/lq_defs.vh``.

.. list-table:: Units
   :header-rows: 1
   :widths: 12 20 68

   * - Unit
     - Instances
     - Contents
   * - lq_mac
     - 8 GMII, 2 XGMII
     - PHY framing, FCS check and generation, padding, gap, receive and
       transmit clock crossings, SFD toggles, RMON counters
   * - lq_parse
     - 11 captures, 1 classifier
     - header capture, tags, PCP to class, stream identification table
   * - lq_fwd
     - 1
     - MAC table, learn engine, aging, VLAN table, group masks
   * - lq_psfp
     - 1
     - stream filters and their counters
   * - lq_buf
     - 1
     - calendar, packet, link, free and done-count RAMs, 11 write and 11 read
       engines, discard walker, admission, commit
   * - lq_oq
     - 11
     - eight linked-list queues per port, head prefetch, residence drops
   * - lq_time
     - 1
     - time base, step, slew, PPS, event stamps, SFD stamps, timestamp FIFOs
   * - lq_gate
     - 11
     - administrative and operational gate lists, change, window look-ahead
   * - lq_tsel
     - 11
     - eligibility, fit, strict priority, start time, hold
   * - lq_egr
     - 11
     - frame reads, tag edits, launch
   * - lq_csr
     - 1
     - AXI4-Lite slave, register bus, interrupts, host stream port

Common wrappers sit beside the units: ``lq_ram_1p``, ``lq_ram_1r1w``,
``lq_sync_bit``, ``lq_sync_toggle``, ``lq_async_fifo``, ``lq_cdc_guard`` and
``lq_rst_sync``. No other module holds a RAM, a synchronizer or a reset
synchronizer.

Both RAM wrappers keep an array of up to 4,096 bits in flops. A larger array,
in synthesis (``LQ_ASAP7_MACROS``), is tiled from the platform's macros, the
kind picked by the least estimated area. ``lq_ram_1p`` has one access per
cycle and uses the single-port fakeram7 macros. ``lq_ram_1r1w`` has one read
and one write per cycle and uses the fakeregfile register files, several side
by side for width and in rows for depth. Its read of the word written in the
same cycle returns an undefined word, as the macro models do, so a user must
bypass it.

Arrays that stay in flops outside the wrappers are listed below from 2,048
bits up, with the meter flags. The list was taken from the elaborated
default build (every unpacked array and every register wider than 1,024
bits, counted in bits), on the tree with the flow meter state in RAM. No
array outside the wrappers exceeds 4,096 bits.

.. list-table:: Flop arrays outside the RAM wrappers
   :header-rows: 1
   :widths: 26 10 14 50

   * - Array
     - Bits
     - Unit
     - Why flops
   * - ``sh_avg_q``, ``sh_peak_q``, ``sh_burst_q``
     - 2,816 each
     - lq_tsel
     - Shaper settings of the 88 queues, wired to every port's shaper at
       once.
   * - ``bound_q``
     - 2,112
     - lq_oq_regs
     - Residence bounds, compared with the eight heads of every port in
       every cycle.
   * - ``expc_q``, ``expe_q``, ``marked_q``
     - 256 each
     - lq_psfp_meter
     - Meter flags, set and cleared by the sweep and the commands as well as
       by commits, beside the state RAM (header pipeline unit document,
       section 4.5).

2 Clocks, resets and crossings
==============================

The core clock runs at 333 MHz. Each Ethernet port has an independent
receive and transmit clock, which makes 21 domains. Every domain has its own
reset, released through ``lq_rst_sync``.

Every crossing is an ``lq_async_fifo`` or an ``lq_sync_toggle``, each side
guarded by an ``lq_cdc_guard``. A guard is cleared asynchronously only by its
own domain's reset. It sees the other domain's reset through a two-flop
synchronizer and clears its side synchronously. While either side is held,
the FIFO shows full on its write side and empty on its read side, and a
toggle neither accepts nor delivers a pulse. A side that is reset alone is
usable again at the 17th edge of its own clock after its synchronized reset
is released, and the other side 2 or 3 of its own edges later. Pointers and
toggles cross through three flops, hold flags through two. The scheme holds
while neither clock is more than three times faster than the other.

The receive FIFO of each Ethernet port, built with ``KEEP`` set, departs
from this rule in one way. After a reset of its write side alone, its read
side keeps offering the words written before the reset while the core holds
``rd_keep`` high, and withholds its answer to the hold until then, so the
write side stays held and overwrites nothing. A second toggle of every receive frame start is
cleared only while both of its domains are in reset, so that no frame
started before a receive reset goes uncounted. The lq_mac unit description
(section 2.5) gives the sequence.

3 Calendar
==========

The 42-slot calendar of ``rtl/include/lq_calendar.vh`` gives each 10G port a
write and a read slot every 7 slots and each 1G and host port one write and
one read slot, 21 slots apart. Every slot belongs to one port and one
direction. The slots are listed below.

.. list-table:: Calendar
   :header-rows: 1

   * - Slots
     - Owner
   * - 0, 7, 14, 21, 28, 35
     - write, port 8
   * - 1, 8, 15, 22, 29, 36
     - write, port 9
   * - 3, 10, 17, 24, 31, 38
     - read, port 8
   * - 4, 11, 18, 25, 32, 39
     - read, port 9
   * - 2, 5, 6, 9, 12, 13, 16, 19, 20
     - write, ports 0 to 7 and 10 in that order
   * - 23, 26, 27, 30, 33, 34, 37, 40, 41
     - read, ports 0 to 7 and 10 in that order

A 10G port needs a chunk every 7.55 cycles at 65-byte frames and is granted
one every 7. A 1G port needs one every 75 cycles and is granted one every 42.

4 Units as built
================

Each unit is described as built, with its pipeline, latencies, RAMs and
their port schedule and every deviation from the plan, in its own document.

.. list-table:: Unit descriptions
   :header-rows: 1

   * - Document
     - Units
   * - ``doc/units/mac.rst``
     - lq_mac
   * - ``doc/units/hdr.rst``
     - lq_parse, lq_fwd, lq_psfp
   * - ``doc/units/buf.rst``
     - lq_buf
   * - ``doc/units/oq.rst``
     - lq_oq
   * - ``doc/units/timecsr.rst``
     - lq_time, lq_csr
   * - ``doc/units/sched.rst``
     - lq_gate, lq_tsel
   * - ``doc/units/egr.rst``
     - lq_egr

5 Buffer protocol models
========================

The chunk and descriptor life cycle was model-checked before the buffer RTL
was written. ``doc/buffer_protocol.rst`` gives the models, their sizes, what
they leave out, the state counts and run times of ``make model``, and the
rules the RTL follows.

The runs of ``make model`` gave the results below, with two verifier
threads each.

.. list-table:: Model runs
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
     - Result
   * - ``lq_buf_msg``
     - 1,255,596
     - 5,854,178
     - 134 s
     - no violation
   * - ``lq_buf_pipe``
     - 417,374
     - 8,648,349
     - 129 s
     - no violation

7 Budgets
=========

The header pipeline takes a header every fourth cycle, 0.25 headers a cycle
against a worst load of 0.14, and commit takes one frame a cycle. The
latency budget of the plan, from last ingress byte to egress SFD with the
gate open and the queue empty, is 112 core cycles for 1G to 1G and 116 for
1G to 10G against a limit of 120.

The path from enqueue to the first word in the transmit FIFO was shortened
by seven cycles against the first build. A new head can be chosen in the
cycle after it appears instead of four cycles later (three cycles), the offer
to the egress goes out in the dequeue answer cycle and the egress issues its
read request in the same cycle (one), an idle read engine loads the request
at once (one), and the egress emits a source word in the cycle it consumes
it (one). The stage times measured with the probe ``dv/top/lq_lat_probe.sv``
(``dv/top/tb_lq_top_probe.f``, ``+lat_probe``) on the worst 64-byte frames
are given in the table below, in core cycles.

.. list-table:: Measured stages
   :header-rows: 1

   * - Stage
     - Budget, 1G to 1G
     - 1G to 1G
     - 10G to 1G
   * - last byte at the pins to last word in the core
     - 11
     - 9.4 to 10.3
     - 10.4 to 11.3 (10.5 to 13.4 before)
   * - last word to enqueue
     - 26 (with arbitration)
     - 11 (idle switch)
     - 20
   * - enqueue to read request
     - 3
     - 4 (9 before)
     - 4
   * - read request to chunk data
     - 41
     - 4 to 45
     - 4 to 45
   * - chunk data to first word in the tx FIFO
     - 4 (with three more words)
     - 1, words 1 to 3 in the next three cycles
     - 1
   * - first word to SFD at the pins
     - 27 (tx CDC and preamble)
     - 29.4 to 32 (37 to 40 before)
     - 29.4 to 32 (37 to 40 before)

The GMII transmitter starts a frame
as soon as its first word is in the prefetch queue. Before, it waited for
four words, which cost three port clocks (eight core cycles).
The first-word row above for the 1G egress is the MAC unit testbench's
figure for an unheld frame on an idle wire (88.4 to 96.0 ns). The remaining
three to five cycles over the budget lie in the transmit crossing.

Starting on the first word cannot run the GMII transmitter dry. A 1G or
host egress hands a frame over only once its chunk 0 is written, and it
sends the output words that depend on chunk 0 alone in consecutive cycles.
These are words 0 to 3, or words 0 to 2 when the egress removes the outer
tag, because output word 3 then takes its last four bytes from source word
4. At least three words or the frame's end are therefore queued by the SFD
(assertion ``a_tx_chunk0_by_sfd``).

The first output word that needs chunk 1 is due 40 byte times (107 core
cycles) after the start, or 32 byte times (85 cycles) with the tag removed.
Chunk 1 is read in the egress port's read slot after the one of chunk 0, 42
cycles later. At commit only the last two chunks of a frame can be
unwritten, and the write engine writes them in its next two write slots.
The write slots of a 1G or host port lie 21 cycles from its read slots, so
chunk 1 is written at least 21 cycles before that read slot, and a 10G
ingress writes a chunk every 7 cycles. Chunk 1 therefore reaches the
prefetch queue about 40 cycles before it is due. If the egress chunk buffer
still holds the previous frame's last chunk, the read waits for it, but the
previous frame's last byte, FCS and gap (at least 17 byte times) then lie
ahead of the start as well. Every later chunk has 85 cycles against one
read slot in 42.

``a_tx_word_ahead`` asserts that every data word has its successor queued
when its first byte goes out, a margin of 8 byte times (21 cycles) over the
wire, and ``a_tx_no_underrun`` checks the wire itself. In
``top_time_accuracy_sim`` (seed 240) output word 3 of a tag-removed frame
on an idle 1G port left the egress 42 cycles after word 0, and the SFD
followed word 0 by 29.5 to 32 cycles. The budget's
commit row of 26 includes waiting behind the 10G and host ports, which the
idle test does not see, so the worst case under load is larger than
measured. Commit latency for 10G and host ingress is 10 cycles from the
last word to enqueue in the unit's bring-up test (``buf_smoke_sim``), as the
budget allows. The flow meter answers in four cycles, and commit sends its
request in the pick cycle to make up for the extra one. The probe figures
above were taken on an earlier design whose commit took 11 cycles.

Commit holds a frame while a frame of another port that ended more than 21
cycles before it still waits for its decision or its last charge, so that
frames whose last bytes lie more than 24 cycles apart are appended in
arrival order (buffer unit document, section 9.1). A held frame becomes
eligible two cycles after the frame it waits for is picked, and it ended
more than 21 cycles after that frame, so its time from last byte to
eligibility is about 19 cycles shorter than that frame's time to commit.
The hold therefore does not raise the worst time from last byte to commit.
A frame that no earlier frame holds commits as it would without the hold.
``top_latency_sim`` measures 104.6 cycles and ``top_latency_short_sim`` at
most 113.2 (10G to 1G) on this design.

The receive paths were shortened as well. The XGMII receiver no longer
registers the aligned word and writes the end word in the cycle of the last
aligned word, which saves two receive clocks. The host receive path stops
taking beats after each beat that closes a chunk until the buffer is ready
again, so the last beat no longer waits in the register slice for a write
slot. The table below gives the time from the last byte at the pins (for the
host, the last accepted beat) to the cycle in which the buffer takes the
last word, in core cycles. It was measured with the probe on the test and
seed of ``top_latency_short_sim`` and of ``top_latency_pairs_sim``, on the
design before and after the change.

.. list-table:: Receive paths, last byte to last word in the buffer
   :header-rows: 1

   * - Path
     - Budget
     - Before
     - After
   * - GMII
     - 11
     - 9.3 to 10.3
     - 9.4 to 10.3
   * - XGMII
     - 10
     - 14.7 to 17.8
     - 10.5 to 13.4
   * - host
     - 10
     - 1.0 to 39.0
     - 1.0

The 39 cycles of the host path before the change were the wait of a
1,518-byte or longer frame's last beat for the next write slot of the host
port.

The XGMII receiver then lost its third receive clock. It used to hold every
word until the next one showed whether the FCS reached into it, so a last
word with more than four bytes (frames started in lane 0 whose length with
FCS is 5 to 7 modulo 8, such as 1,518 bytes) or the upper half of a frame
started in lane 4 needed two FIFO writes after the terminate character. It
now writes a word at once when the end characters of the next word, still at
the pins, show at least five more bytes, and holds a word only when the
next one is a last word of at most four bytes (``lq_mac`` unit document,
section 2.2). The end word is then always written one receive clock after
the word holding the terminate character is sampled. The table below gives
the receive path, in core cycles, from the probe on the test and seed of
``top_latency_short_sim`` (seed 231, 64 and 65 bytes) and of
``top_latency_pairs_b_sim`` with ``+pair=2`` (seed 302, 10G to 1G only, 64,
65, 1,518 and 1,522 bytes, twelve frames each, 28 of the 42 calendar
phases), each repeated on the build before the change. No frame of the
short run took a third receive clock before
the change either (at most 11.4 cycles), so the change left its figures as
they were.

.. list-table:: XGMII receive path, last byte to last word in the buffer
   :header-rows: 1

   * - Run
     - Budget
     - Before
     - After
   * - ``top_latency_short_sim``, 24 XGMII frames
     - 10
     - 10.4 to 11.4
     - 10.4 to 11.3
   * - ``top_latency_pairs_b_sim``, ``+pair=2``, 48 frames
     - 10
     - 10.5 to 13.4
     - 10.4 to 11.4

In the ``+pair=2`` run the worst latency from last byte to egress SFD for
10G to 1G fell from 121.2 cycles (two of 48 frames over the limit of 120) to
114.1 (none over). The first words of a frame now reach the header pipeline
a receive clock earlier as well, so the last word to enqueue of the 64 and
65-byte frames fell from 27 cycles to 22 to 26. Over the 48 frames the
latency fell by 1.7 cycles on average (3.7 and 3.5 for 64 and 65 bytes, 0.2
for 1,518 and 1,522 bytes), while single frames moved by up to 43 cycles
either way as they met another read slot of the 1G port. The whole
``top_latency_pairs_b_sim`` run after the change measured 122.0 for 10G to 1G
(one of 48 frames over, 65 bytes, port 9 to 0, calendar phase 32) against
121.9 (four over) before it, and at most 118.6 for the other pair kinds.
In the worst frame of the new run (64 bytes, port 8 to 5) the receive path
took 11.0 cycles, the last word to enqueue 23, enqueue to read request 4,
the wait for the 1G port's read slot 41, chunk data to the first word in the
transmit FIFO 1 and the first word to the SFD 34.1.

The path is still up to 1.4 cycles over its budget. Its parts are fixed by
the structure and are listed in the ``lq_mac`` unit document, section 5.
Two changes outside the receiver would bring it within 10: a pointer
crossing of two flops for the receive FIFO (one cycle less, at a lower MTBF
of the synchronizer) and passing the end word from the FIFO to the receive
stream without the receive core's output register (one cycle less, on a
longer path from the crossing into the buffer).

The latencies measured by ``top_latency_short_sim`` (``make test``) and by
``top_latency_pairs_sim`` and ``top_latency_pairs_b_sim`` (``make
test-long``) are given in the table below as the worst over each run, in
core cycles, on the design with the shortened receive paths, the GMII start
on the first word and the 10-cycle commit. ``top_latency_short_sim`` run
again with the meter state in RAM and the policing request sent from the
commit pick gives the same figures.

.. list-table:: Measured latency, limit 120
   :header-rows: 1

   * - Pair
     - ``top_latency_short_sim``, 64 and 65 bytes, four frames
     - ``top_latency_pairs_sim``, 64 to 1,522 bytes, one frame
     - ``top_latency_pairs_b_sim``, 64 to 1,522 bytes, twelve frames
   * - 1G to 1G
     - 101.0
     - 90.5
     - 104.4
   * - 1G to 10G
     - 89.9
     - 96.2
     - 109.1
   * - 10G to 1G
     - 115.3
     - 109.5
     - 121.9 (over)
   * - 10G to 10G
     - 83.9
     - 81.6
     - 85.5
   * - host to 1G
     - 92.9
     - 102.4
     - 104.8
   * - 1G to host
     - 72.3
     - 70.4
     - 71.9
   * - host to 10G
     - 105.1
     - 117.7
     - 118.6
   * - 10G to host
     - 78.5
     - 81.5
     - 88.1

``top_latency_sim`` (``make test``, 1G to 1G, 64 and 65 bytes over all 42
calendar phases) measures 105.7, against 112.6 before the GMII start on the
first word and 120.2 before the path was first shortened. The short and
one-frame runs do not cover every calendar phase of every pair. With twelve
frames, four of 48 10G-to-1G frames of 64 and 65 bytes exceed the limit by
up to 1.9 cycles. They wait up to 46 cycles for the 1G port's read slot, and
in that run the XGMII receive path took up to 3.4 cycles more than its
budget, against 1.4 since its end word no longer waits a receive clock.

The fixed launch latency of the specification's section 12.3 follows from
the structure. lq_egr raises the launch pulse in the cycle before the start
time, so the launch crossing takes it at the first core clock edge at or
after the start time, 0 to 3 ns late (mean 1.5 ns). From that edge the MAC
unit testbench (``mac_traffic_a_sim``, ``make test``, ``doc/units/mac.rst``
section 5) measured 80.13 to 87.92 ns to the GMII SFD and 25.69 to 31.92 ns
to the XGMII word holding the SFD in lane 7, whose structural means are
84.0 ns and 28.8 ns. The fixed latencies are therefore 85.5 ns and 30.3 ns.
The pulse used to be raised in the cycle after the start time, so the
crossing took it 3 to 6 ns late and held frames left 3 ns behind these
figures.

The held launches measured by the scheduling tests (``make test``) are
given in the table below, as the SFD after window open at the edge at which
the testbench samples the pins. The specification's figures put that edge
at 93.5 ns on 1G (85.5 ns plus one port clock) and 42.3 ns on 10G (30.3 ns,
one port clock and the seven lanes before the SFD), and allow one port
clock either way.

.. list-table:: Held launches, SFD after window open
   :header-rows: 1

   * - Test
     - 1G
     - 10G
   * - ``top_sched_change_sim``
     - 89.6 to 98.2 ns, mean 94.1, 70 launches
     - no 10G port
   * - ``top_sched_launch_sim``
     - 89.7 to 97.8 ns, mean 94.0, 25 launches
     - 40.0 to 46.3 ns, mean 43.3, 36 launches
   * - ``top_sched_step_sim``
     - 93.3 to 97.4 ns, mean 95.4, 2 launches
     - none counted
   * - ``top_sched_ppm_slow_sim``
     - 88.6 to 96.0 ns, mean 92.2, 8 launches
     - 40.8 to 45.9 ns, mean 43.7, 8 launches
   * - ``top_sched_ppm_fast_sim``
     - 89.9 to 96.3 ns, mean 92.4, 8 launches
     - 39.2 to 44.1 ns, mean 42.0, 8 launches
   * - ``top_sched_fit_1g_sim``, ``top_sched_fit_10g_sim``
     - 90.0 and 97.3 ns
     - 41.1 and 39.9 ns
   * - ``top_sched_far_sim`` (``make test-long``)
     - 94.0 to 99.1 ns, mean 96.7, 5 launches
     - no 10G port

All rows but the far one were taken on the design with the selection rule
of the specification's section 11.1 that prefers heads that can start, and
with launches kept while only the transmit enable is clear. The far row is
older. The means lie from 1.3 ns before to 1.9 ns after the structural
figures (3.2 ns after in the far run), and earlier runs of the same tests
gave means 0.8 to 2.7 ns after them. The lag of the
time base after a set (see below) was ruled out first: with the set
corrected, ``top_sched_step_sim`` gives the same launches. The cause is the
phase of the launch edge. The structural mean assumes that the first core
clock edge at or after the start time is 0 to 3 ns late with a uniform
spread, but the windows of one test open at a fixed period that is almost a
whole number of 3.003 ns steps of the time base (5,000 ns is 1,665.0 steps,
8,000 ns 2,664.0), so every launch of one list meets the same phase. A
probe added to a copy of the testbench for ``top_sched_launch_sim`` (seed
240, not committed) read the time base at each launch edge and the pins at
each SFD. On port 9 every class 7 launch edge lay 2.39 ns after its start
time, and on port 1 the edges alternated between 1.40 and 2.90 ns. From
the edge to the SFD the means were 28.80 ns (26 launches) and 83.87 ns (11
launches), against the structural 28.8 and 84.0 ns. The design has no
offset to correct, and the figures of section 12.3 stand. A test whose
windows open at random phases of the time base measures the structural
means.

A set is defined at the core cycle after the write of ``LQ_TIME_CMD``
completes at the pins, but the register bus registers the request once, so
the time unit sees the command a cycle later. The unit used to take the
time of that cycle as the reference and kept the fraction, so every set left
the time 2.0 to 3.0 ns behind (2.1 ns after the set of
``top_sched_step_sim``). It now adds back the increment of the cycle before
and clears the fraction. The whole nanoseconds of the correction go through
the step sequence, and the fraction is added to the effective addend in the
cycle before the step applies, so the counter stages are unchanged. The
monotonic count shares the fraction and gains it, below 1 ns, at each set.
A capture is not corrected and holds the counts of the cycle the unit sees
the command, one cycle after the set's reference.

With the 1G presentation time shortened to the first word, a held frame
can be chosen so close to its start time that its launch reaches the MAC
before the frame can start. The GMII transmitter kept such a launch in one
flag, so a second launch that arrived before the first held frame had
started was lost. The held frame whose launch was lost then left on the
launch of the next held frame, outside its window, and the last held frame
waited for a launch that never came (port 3 of ``top_sched_change_sim`` at
108 us). The transmitter now counts launches, and held frames start on their
first word like the others. ``top_sched_change_sim`` then passes. The
change, launch, step and far-time rows of the table were measured with
launches counted in both transmitters, and every frame of those runs left.
The ppm and fit rows were measured earlier, with one flag.

The XGMII transmitter kept an early launch in one flag as well, and now
counts launches the same way. The egress hands a held frame over from 96 ns
before its start time, and its first eight words (or the whole frame) reach
the transmitter within 56 ns of its first word, before its launch does. The
next launch follows at least one occupancy (70 ns) later. Two launches
therefore wait in the XGMII transmitter only if a held frame reaches the
egress more than about 120 ns later than its plan allows, and no top-level
test has produced that. The MAC scenario ``launch_pair`` drives the case
directly and lost the second launch with the flag.

The compensation reset values are the mean latencies of the
specification's section 12.2, rounded to the nearest nanosecond. While the
set lagged, stamps taken with these latencies lay 1.6 to 2.3 ns early in
every kind, and the reset values were held 2 ns lower to absorb it.
``top_time_accuracy_sim`` (``make test``, seed 240, 300 frames) gives the
stamp errors of the table below against the SFD instant of section 12.1, in
ns.

.. list-table:: Stamp error, ``top_time_accuracy_sim``, limit ±3 ns
   :header-rows: 1

   * - Stamp
     - Stamps
     - Mean
     - Range
   * - 1G receive, timestamp FIFO
     - 280
     - -0.50
     - -2.38 to +1.37
   * - 10G receive, timestamp FIFO
     - 70
     - +0.29
     - -1.35 to +1.75
   * - 1G transmit
     - 240
     - -0.63
     - -2.28 to +1.45
   * - 10G transmit
     - 60
     - -0.59
     - -2.03 to +1.43

The ingress times on the host port's ``m_axis_tuser`` fall in the same
ranges. The test itself counts a receive stamp against the edge at which
its PHY model's SFD is sampled, one port clock after the instant of section
12.1, so it still reports every receive stamp 4.6 to 10.4 ns early.

6 Departures from the plan
==========================

The design follows the agreed microarchitecture except where the table below
says otherwise.

.. list-table:: Departures
   :header-rows: 1
   :widths: 30 70

   * - Departure
     - Reason
   * - Schedule count and every time compared with it are 64 bits, the PTP
       time in nanoseconds
     - A 32-bit count wraps every 4.29 s and misreads change times and
       intervals beyond 2.1 s (review case DR-11). Base and change times
       then need no conversion from PTP time.
   * - A frame is held only until its window opens
     - Holding back-to-back frames to the padded wire-free time would run a
       10G port below line rate (DR-12). The padded time is used in the fit
       check only.
   * - 288 chunks are held back from the shared pool
     - 48 chunks can belong to no queue and up to 234 chunks of dropped
       frames wait unchecked for the walker. Both must stay outside the
       reserves (DR-16).
   * - Initialization takes about 4,100 core cycles, and the done counts
       are cleared after it
     - The done-count RAM needs 16,384 cycles to clear. Its sweep runs in
       the background, and the chunk counter stays below it (buffer unit
       document, section 5.1). The VLAN table's sweep of 4,096 cycles,
       which the plan named, is then the longest.
   * - lq_oq keeps queue links in a second RAM instead of pre-allocated tails
     - Eight spare tails per port would need 2,056 descriptors on a 10G
       port, which an 11-bit descriptor number cannot name. An enqueue
       writes both RAMs in one cycle.
   * - Residence removal is one per port per cycle, at most one per queue
       every third cycle
     - Each removal needs a RAM access for the discard list and a fetch of
       the new head. Enqueues arrive at most once per four cycles per port,
       so removals keep up with arrivals.
   * - The remainder engines for list changes sit in lq_gate and lq_psfp
     - The port gates and the stream gates each have their own, which saves
       a request path to lq_time and keeps the stream gates' 128 restarts
       off the port gates' engine.
   * - Selection uses two presentation times from the calendar position
       and plans a head that its write engine still marks with the longest
       chunk-write wait of its egress kind
     - The marks that decide whether a head can start also tell whether
       it may still wait for a chunk. The longer plan can only refuse or
       delay a frame.
   * - The flow meters answer a commit in four cycles, and commit sends
       the request in the cycle of its pick
     - The meter state sits in a one-read one-write RAM, read in the
       request cycle, so the coupling credit's product follows the state
       read by a stage. An unregistered request keeps commit at 10 cycles.
       Same-meter commits two cycles apart take the state of the frames
       ahead from the write stages, and the plan's read-then-write spacing
       is kept.
   * - Commit holds a frame behind frames of other ports that ended more
       than 21 cycles before it
     - An Ethernet frame waits 30 cycles or more after its last byte for
       its header decision and a host frame decided early about 6, so the
       commit pick alone would break the arrival order of frames more than
       24 cycles apart (interface specification, section 9.3). The end
       instants are compared on a 10-bit count and the result is
       registered, so the pick gains one gate.
   * - The discard walker, done-count bypass and commit-drop queue differ in
       detail from the protocol model's rules 3, 4, 5, 7, 8 and 9
     - ``doc/units/buf.rst`` section 13 gives each difference and why it
       keeps the model's invariants.

8 Formal proofs
===============

``make formal`` runs the SymbiYosys tasks listed in ``formal/proofs.list``
and ends with the line ``formal: N passed, N failed``. A task passes only
when it is proven. A failed or undecided task, or one that reaches its time
limit, fails. Each harness in ``formal/`` drives the unit with free inputs,
and every clock of a crossing is a free signal. The ratio rule lets one
clock rise at most R times between two rising edges of the other (R = 3
unless stated otherwise). Every domain starts in reset, and after that
either reset may be asserted or released at any step. A synchronizer is an
exact delay in these models, so the proofs do not cover a bit that settles
one cycle late.

The two free list harnesses and the chunk harness read the unit's own
registers and RAM words through ``formal/lq_formal_words.tcl``, which ties
each word of a flattened array to a harness bus. They state where every
descriptor or chunk is (the chunk harness, where one watched chunk is), and
these helper assertions make the properties provable by k-induction. A
helper assertion is checked like any other property. The queue harness
reads only the unit's counts and valid flags.

8.1 Properties
--------------

The properties are given in the table below. Each is also a concurrent
assertion of the unit's bound checker in ``dv/checkers/``, so that it runs
in every simulation of the unit, except the one marked as proof only.

.. list-table:: Proved properties
   :header-rows: 1
   :widths: 22 48 30

   * - Unit
     - Property
     - Checker assertion
   * - ``lq_sync_toggle``
     - A destination pulse always has an accepted source pulse behind it,
       so no pulse is duplicated or made up. Pulses accepted before a reset
       or clear of either side may still arrive until the destination is
       cleared, and never after.
     - ``a_pulse_has_credit``
   * - ``lq_sync_toggle``
     - With neither side reset or cleared, an accepted pulse is delivered
       within 5 destination cycles. Source pulses are two destination
       cycles plus one source cycle apart.
     - ``a_pulse_delivered``
   * - ``lq_async_fifo``
     - Words are read in the order written, none is skipped or read twice,
       and no word is read that was not written. A write-side reset or
       clear starts a new stream. Older words may still be read in order
       until the read side is cleared, and the first word read after that
       is the first of the new stream.
     - ``a_read_order``
   * - ``lq_async_fifo``
     - With neither side reset or cleared, a written word is offered within
       4 read cycles.
     - ``a_word_delivered``
   * - ``lq_async_fifo``
     - With neither side reset or cleared, a full flag with room falls
       within 4 write cycles.
     - none, proof only
   * - ``lq_oq_free``
     - A take never hands out a descriptor that is held, and every
       descriptor handed out is below DEPTH.
     - ``a_take_not_held``, ``a_take_in_range``
   * - ``lq_oq_free``
     - ``free_count`` equals DEPTH less the descriptors held, and every
       descriptor is in exactly one place (held, above the bump counter, in
       the stack, in the refill read or in the spill RAM).
     - ``a_free_conserved``
   * - ``lq_oq_free``
     - While descriptors are free, ``take_ok`` is low for at most 2
       cycles in a row.
     - ``a_take_ready``
   * - ``lq_buf_free``
     - A pop never hands out a chunk that is held.
     - ``a_pop_not_held``
   * - ``lq_buf_free``
     - A chunk is freed (``push_valid``) exactly when the release of its
       last copy reaches the answer stage, so once per reference count and
       never early. The done count of every chunk, read through the
       write-back queue, equals the copies released so far.
     - ``a_free_on_last_copy``
   * - ``lq_buf_free``
     - ``free_count`` plus the chunks held equals the chunk count, and
       every chunk is in exactly one place (held, above the bump counter,
       in the free FIFO or in the push queue).
     - ``a_free_conserved``
   * - ``lq_oq_port``
     - Each class removes its frames in enqueue order, none is skipped or
       removed twice, and each class depth equals the frames enqueued less
       those removed.
     - ``a_head_is_first``, ``a_class_count``
   * - ``lq_oq_port``
     - Free descriptors, queued frames, entries of the discard list and
       frees in flight add up to DEPTH.
     - ``a_total``
   * - ``lq_buf_cal``, ``lq_buf_slot``
     - Every slot names one port and one direction, in the order of the
       calendar table.
     - none, proof only
   * - ``lq_buf_cal``, ``lq_buf_slot``
     - In every slot at most one of the write owner, the read owner and
       the discard walker is granted. Write grants, read grants and pops go
       only to the slot's owner, in the slot's direction, and a write engine
       that asks in its own write slot is always granted.
     - ``a_one_owner``, ``a_write_slot``, ``a_read_slot``,
       ``a_grant_owner``, ``a_owner_served``
   * - ``lq_buf_cal``, ``lq_buf_slot``
     - In the access stage the packet and link RAMs carry exactly the
       command of the engine granted one cycle earlier (address, write data
       and link). The walker reaches the link RAM only in a slot that its
       owner left unused, and no RAM is enabled without a grant.
     - ``a_access_write``, ``a_access_read``, ``a_access_walker``,
       ``a_access_granted``
   * - ``lq_buf_cal``, ``lq_buf_slot``
     - A release to the free list comes exactly with a read or walker
       grant and carries that engine's chunk, copy count and released
       copies (one for a reader), and a pop comes exactly with a pop grant.
     - ``a_access_release``, ``a_release_read``, ``a_release_walk``

The harness inputs are free except for the rules below. The simulator
checks each rule as an assertion of the same checker, so that the units
around the proved one are held to it.

.. list-table:: Environment rules
   :header-rows: 1
   :widths: 22 48 30

   * - Unit
     - Rule
     - Checker assertion
   * - ``lq_oq_free``
     - Only a held descriptor is returned.
     - ``a_put_held``
   * - ``lq_buf_free``
     - No pop or release comes before ``init_done``.
     - ``a_ops_after_init``
   * - ``lq_buf_free``
     - A release names a held chunk, with at least one copy. Its copies
       released so far plus this release never pass the copy count.
     - ``a_rel_held``, ``a_rel_counts``
   * - ``lq_buf_free``
     - The copy count of a chunk stays the same until its last copy is
       released. Releasing every copy at once is allowed only as the
       chunk's first release.
     - ``a_rel_same_copies``, ``a_rel_counts``
   * - ``lq_buf_free``
     - A release follows ``push_room``, and a partial release also
       ``wb_room``, as seen one cycle earlier by the grant.
     - ``a_rel_room``
   * - ``lq_oq_port``
     - An enqueue comes only with a free descriptor.
     - ``a_enq_room``
   * - ``lq_buf_cal``, ``lq_buf_slot``, ``lq_buf_free``
     - A read or walker release names a chunk out of the free list, with
       at least one copy. Its copies released so far plus this release never
       pass the copy count, the copy count stays the same until the last
       copy is released, and releasing every copy at once is allowed only as
       the chunk's first release.
     - ``a_rel_held``, ``a_rel_counts``, ``a_rel_same_copies``
   * - ``lq_buf_cal``, ``lq_buf_slot``
     - ``run`` stays low for the three cycles after reset that fill the
       calendar pipeline, and once high stays high until the next reset.
     - ``a_run_after_fill``, ``a_run_stays``

The FIFO harness writes each word's own sequence number (DEPTH 4, WIDTH 4),
which is enough because the FIFO never looks at its data. The queue harness
numbers the frames of each class in their first-chunk field in the same way
and sets the other record fields to zero. Only classes 0 and 1 carry
traffic there, and a head expires when its class bound is 1 and ``now``
passes 1. The toggle harness was checked against a copy whose destination
pulse ignores the clear, and the proof then fails on ``a_pulse_has_credit``.

``lq_buf_free`` takes its number of chunks (``CHUNKS``) and the width of
its copy counts (``COPIES_W``) as parameters, whose defaults are the shipped
sizes. Its harness passes both on, and the SymbiYosys file sets them for each
task. The sizes are given in the results table.

The buffer proofs build ``lq_buf_cal`` and ``lq_buf_slot`` at two ports and
64 chunks. ``lq_buf_cal`` takes its calendar table, slot count and slot
counter width as parameters (``TABLE``, ``SLOTS``, ``SLOT_W``).
``lq_buf_slot`` takes its port count (``NP``), chunk count (``CHUNKS``),
chunk data width (``DATA_W``), copy count width (``COPIES_W``), port mask
width (``PMASK_W``) and the mask of ports that start a frame only once it is
completely written (``FAST_MASK``). The defaults are the shipped sizes. The
proof calendar has the six slots given below. Port 1 takes the part of a 10G
port, with two write and two read slots and a complete frame before a start,
and port 0 the part of a 1G port.

.. list-table:: Proof calendar
   :header-rows: 1

   * - Slot
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
   * - Owner
     - write 1
     - write 0
     - read 1
     - write 1
     - read 0
     - read 1

The bus ownership harness (``formal/lq_buf_cal_formal.v``) leaves every
engine input of the slot pipeline free (requests, chunk numbers, write data,
written-up-to marks, copy counts, the walker's candidate and the free list's
room flags). Only ``run`` follows its rule. Chunk data is 4 bits wide there,
because the pipeline only carries it from the grant to the RAM.

The chunk harness (``formal/lq_buf_chunk_formal.v``) joins the calendar,
the slot pipeline and the free list, with ``run`` taken from the free list's
``init_done`` as in ``lq_buf``. The engines' inputs are free except for the
release rules above, which the harness applies to the release as it
reaches the free list. The bus ownership proof shows that this release is
the granted engine's own, so the rules stand for rules on the readers and the
walker. A chunk out of the free list is one state of the
harness, whether a write engine holds its number or a frame, a queue or the
walker owns it. The watched chunk is a number that the solver picks freely
and keeps for the whole trace, so a property of the watched chunk holds for
every chunk. Summed over all chunks, its one place per chunk gives the same
total as the count property. Tracking one chunk keeps the helper
assertions linear in the chunk count, while the done count of every chunk is
still tied to the write-back queue and the done-count RAM. The harness
gives every chunk a one-bit data word.

The chunk harness states the properties below. They have no proof result
yet (section 8.2), and each is a checker assertion at full size.

.. list-table:: Chunk harness properties
   :header-rows: 1
   :widths: 22 48 30

   * - Units
     - Property
     - Checker assertion
   * - ``lq_buf_cal``, ``lq_buf_slot``, ``lq_buf_free``
     - The free list is used only after its sweep. Every release that the
       bus grants finds room in the push queue, and a partial release also
       in the write-back queue.
     - ``a_ops_after_init``, ``a_rel_room``
   * - ``lq_buf_cal``, ``lq_buf_slot``, ``lq_buf_free``
     - A popped chunk number goes to the engine that was granted the pop
       two cycles earlier, and to no other.
     - ``a_pop_owner``
   * - ``lq_buf_cal``, ``lq_buf_slot``, ``lq_buf_free``
     - A chunk is freed (``push_valid``) exactly when the release of its
       last copy reaches the answer stage, so once per reference count and
       never early.
     - ``a_free_on_last_copy``
   * - ``lq_buf_cal``, ``lq_buf_slot``, ``lq_buf_free``
     - ``free_count`` plus the chunks out of the free list equals 64.
     - ``a_free_conserved``, ``a_free_plus_taken``
   * - ``lq_buf_cal``, ``lq_buf_slot``, ``lq_buf_free``
     - The watched chunk is never popped while it is out of the free list,
       and it is in exactly one place (above the bump counter, in the free
       FIFO, in the push queue, in the pop answer or out of the list).
     - ``a_pop_not_held``, ``a_pop_free``, ``a_no_double_release``

The buffer proofs leave these parts out:

- The write engines, read engines, discard walker, commit pipeline and
  output queues are in no harness, and their outputs are free. The split of
  the chunks out of the free list between held numbers, frames and the
  walker is therefore not proved. The checker assertions ``a_conservation``
  and ``a_idle_none_taken`` check it in simulation at full size.
- No proof shows that a reader or the walker follows a frame's links to
  exactly its own chunks. The release rules take that as given.
- The shipped 42-slot calendar at eleven ports is not proved. The ownership
  assertions of the checker run on it in every simulation that contains
  ``lq_buf``.
- Frame order within a queue has no proof at two ports. ``lq_oq_port`` is
  checked to 8 cycles at 4 descriptors, as given in the results.
- ``lq_buf`` and ``lq_oq`` themselves take no port or chunk count
  parameters. Only ``lq_buf_cal``, ``lq_buf_slot`` and ``lq_buf_free`` do.

8.2 Results
-----------

The results below were taken on the development machine while it was
shared with other jobs, at a load of 25 to 45 on 8 cores, so the times are
several times those of an idle machine. The whole of ``make formal`` took
6 min 20 s with two jobs.

.. list-table:: Proof results
   :header-rows: 1
   :widths: 22 30 18 30

   * - Unit
     - Settings
     - Engine
     - Result
   * - ``lq_sync_toggle``
     - HOLD_CYCLES 16, R = 3
     - abc pdr
     - proven, unbounded (47 s)
   * - ``lq_async_fifo``
     - HOLD_CYCLES 7, R = 1
     - abc bmc3
     - no failure in 40 steps, about 20 edges of each clock (163 s)
   * - ``lq_async_fifo``
     - HOLD_CYCLES 16, R = 3
     - abc pdr
     - undecided after 25 min, not in ``make formal``
   * - ``lq_async_fifo``
     - HOLD_CYCLES 11, R = 2 and 7, R = 1
     - abc pdr
     - undecided after 25 and 20 min, not in ``make formal``
   * - ``lq_async_fifo``
     - HOLD_CYCLES 7, R = 1
     - smtbmc bitwuzla, k-induction, depth 24
     - undecided, not in ``make formal``. The induction step fails from an
       unreachable state, also with each gray pointer asserted equal to the
       code of its binary count. Helpers that tie the pointers to the
       harness counts were not finished.
   * - ``lq_oq_free``
     - DEPTH 8
     - smtbmc bitwuzla, k-induction, depth 4
     - proven, unbounded (116 s)
   * - ``lq_oq_free``
     - DEPTH 8
     - abc pdr
     - stopped undecided after 9 min, not in ``make formal``
   * - ``lq_buf_free``
     - 8 chunks, copy counts up to 3
     - smtbmc bitwuzla, k-induction, depth 2
     - proven, unbounded (293 s)
   * - ``lq_buf_free``
     - 16 chunks, copy counts up to 15
     - abc bmc3
     - no failure in 11 cycles from reset, 10 of them with pops and
       releases (211 s)
   * - ``lq_buf_free``
     - 16 chunks, copy counts up to 3
     - smtbmc bitwuzla, k-induction, depth 2
     - proven, unbounded (17 min 37 s, of which 2 min of processor
       time), not in ``make formal``, before the done counts were swept in
       the background and not run since
   * - ``lq_oq_port``
     - DEPTH 4, classes 0 and 1
     - abc bmc3
     - no failure in 8 cycles from reset (81 s), and in 10 cycles in a
       separate run (7 min). Run again in 8 cycles on commit cda65de,
       after the drop counters moved into the port, with no failure (20 s)

The buffer proofs below ran on the same shared machine at a load of about
20 on 8 cores.

.. list-table:: Buffer proof results
   :header-rows: 1
   :widths: 22 30 18 30

   * - Harness
     - Settings
     - Engine
     - Result
   * - ``lq_buf_cal`` prove
     - 2 ports, 64 chunks, 6 slots, copy counts up to 3
     - smtbmc bitwuzla, k-induction, depth 4
     - proven, unbounded (2 s in ``make formal``, 1 s of processor time)
   * - ``lq_buf_cal`` cover
     - as above
     - smtbmc yices
     - all 5 cover points reached within 9 cycles of reset (2 s)
   * - ``lq_buf_chunk`` prove
     - 2 ports, 64 chunks, 6 slots, copy counts up to 3
     - smtbmc yices, k-induction, depth 1
     - stopped undecided at its 25 min limit, not in ``make formal``. The
       solver had used 4 min of processor time when last read, at 11 min
   * - ``lq_buf_chunk`` prove
     - as above, with an earlier set of helper assertions
     - smtbmc bitwuzla, k-induction, depth 2
     - stopped undecided after 20 min, not in ``make formal``
   * - ``lq_buf_chunk`` prove16
     - 2 ports, 16 chunks, 6 slots, copy counts up to 3
     - smtbmc yices, k-induction, depth 1
     - stopped undecided after 10 min (6 min 20 s of processor time), not
       in ``make formal``

The chunk harness has no proof result. Its basecase passes, and its
induction step found no counterexample in the runs above, which is no
result. The invariant of chunk conservation at 64 chunks therefore rests on
the simulation checkers, and the chunk harness stays outside
``formal/proofs.list``. Its cover task was not run.

A planted fault was tried on a copy of ``lq_buf_slot`` in which the walker
could take a slot that its owner writes in. The bus ownership proof then
fails on the rule that the walker is never granted with an owner. This was a
deliberate test fault, applied to a copy outside the design.

The bounded FIFO result covers the release of both guards and about nine
clock edges of traffic, so it is a weak check. The FIFO order and the
pulse credits stay covered in simulation by the checker assertions.

The queue list check is bounded at 8 cycles because each further cycle
costs about 2.5 times the one before. Its cover task was not run, so which
RAM and discard stack states those cycles reach is not measured.

At 8 chunks the push queue of the chunk free list has as many entries as
there are chunks and cannot overflow, so the room rule matters only in the
16-chunk runs. The 16-chunk proof is left out of ``make formal`` for its
time.

A cover run of the descriptor free list to 40 cycles never saw ``take_ok``
low for two cycles in a row while a descriptor was free, so the bound of
``a_take_ready`` may be loose.

8.3 Mutant equivalence
----------------------

A mutant of ``dv/mutants/mutants.tsv`` that no test can kill is proved
equal to the design where possible. Its row then names ``equivalence`` as
its test, and ``make mutants`` runs ``dv/mutants/prove_equivalent.py`` with
the proof in ``dv/mutants/equiv/`` on a mutated copy. A proof can have
several parts (``M24.sby``, ``M24-flops.sby``, ``M24-macros.sby``), and
every part must pass. Three forms are used:

- Yosys equivalence of every register, with the mutated register left
  unmatched and, where needed, a view of it that the design can read
  matched instead.
- A miter of two copies under the clock ratio rule, with every domain
  starting in reset.
- An SBY invariant on the mutant showing that the mutated value is never
  used, with the RAMs replaced by free read data. A second proof then shows
  that the consumer ignores the value in every other cycle.

A changed reset value needs the logic that drives the unit's inputs after
reset. Such a unit is proved together with that logic, taken unchanged
from the RTL, and the inputs of that logic from other domains are left
free, so that every clock ratio is covered.

The table below gives the state of each mutant that its first test did not
kill.

.. list-table:: Mutants without a killing test
   :header-rows: 1
   :widths: 10 30 60

   * - Mutant
     - State
     - How
   * - M20
     - proven equal
     - ``dv/mutants/equiv/M20.ys``, Yosys equivalence of every register
       with the pick left unmatched (106 s)
   * - M23
     - killed
     - ``gate_replace_busy_sim``, a change request replaced while the
       remainder engine works on the first one
   * - M24
     - proven equal
     - ``M24.sby``: the mutant's packet RAM never writes in a cycle whose
       write data came from the default, for any RAM contents and any
       buffer inputs. ``M24-flops.sby`` and ``M24-macros.sby``: the packet
       RAM returns the same words whatever its write data is outside write
       cycles, as flops at its full 16,384 by 256 bits and as two rows of
       fakeram7_256x256 tiles (512 words). 80 s for the three parts
   * - M34
     - proven equal
     - ``dv/mutants/equiv/M34.ys``, Yosys equivalence of the XGMII receiver
       driven by the SFD crossing's source guard. The sequence register is
       left unmatched and its value while ``link_ready`` is high is matched
       instead (68 s). A changed sequence increment fails the same proof
       with four unproven cells
   * - M18
     - proven equal
     - ``dv/mutants/equiv/M18.sby``, ``tx_up`` of both 1G and 10G ports
       compared under the clock ratio rule (139 s)
   * - M31
     - killed
     - ``mac_reset_launch_sim``. A transmit reset on an idle 1G port leaves
       the gap counter at zero, and the mutant reloads it to 12 while
       ``link_ready`` is low. A held frame launched soon after the reset
       then reaches the pins later than the fixed latency of 80 to 88 ns.
       The cut frame of ``mac_tx_core_reset_sim`` cannot show the mutant,
       because the transmitter is idle for more than one cycle while
       ``link_ready`` is low and the mutant reloads the gap then too.

eqy's partitioned check was tried first for M20. It needs the pick left
unmatched, and its partitions then lose the register correspondence, so
the Yosys equivalence commands that eqy is built on are used directly.

8.4 Gate rule and start rule
----------------------------

The second invariant of the requirements (no byte of a class on the wire
while its gate is closed, and no frame started that cannot end before the
gate closes) is proven in three parts, one for each unit that the frame's
start passes through. The window builder is proven to publish only time in
which the segments from the walker open the class's gate. The selection is
proven to choose a frame only when every start that the egress can give it
lies in a window it sampled and ends by that window's close. The egress is
proven to launch a held frame exactly at its start, moved only by time
steps, and never to start a held frame that a time step met first.

The properties are given in the table below. Each is also a concurrent
assertion of the unit's bound checker.

.. list-table:: Gate and start rule properties
   :header-rows: 1
   :widths: 22 48 30

   * - Unit
     - Property
     - Checker assertion
   * - ``lq_gate_win``
     - For any point of time, a current or next window of a class that
       contains the point was built from a taken segment that contains the
       point and has the class's bit set. Windows are not empty, the next
       window starts at or after the current one's close, and a window
       still growing ends at the scanned end.
     - ``a_current_from_segments``, ``a_next_from_segments``
   * - ``lq_tsel_port``
     - In the cycle after a choice, the chosen class has a window (current
       or next, as sampled with the time of the choice's pipeline) that is
       valid and open at the earliest start (the earliest presentation
       ``EPT_MIN``, or the fit start for a held frame), and whose close is
       at or after the fit start plus the occupancy, and plus the write
       wait for an unheld frame. A held frame's window opens after
       ``EPT_MAX`` plus the write wait. The
       offer then carries that fit start and hold unless a time step came
       between.
     - ``a_choice_time``, ``a_choice_in_window``
   * - ``lq_egr_port``
     - A launch pulse is never earlier than the start of the held frame it
       belongs to less 3 ns, moved by every later time step, and comes in
       the first cycle with the start reached, no time step and the MAC's
       seven-cycle spacing kept. The contexts carry the offered start. A
       held frame that a time step meets after its offer and before its
       first word never sends that word.
     - ``a_launch_not_early``, ``a_launch_on_time``,
       ``a_step_discards_held``

The harness inputs are free except for the rules below.

.. list-table:: Gate and start rule environment
   :header-rows: 1
   :widths: 22 48 30

   * - Unit
     - Rule
     - Checker assertion
   * - ``lq_gate_win``
     - A segment is held until taken, is 1 to 512 ns long (the walker's
       piece, proven by ``lq_gate_walk.sby`` at its own size) and starts
       where the last taken one ended, until a time step. Times stay below
       2^63 ns, so that they compare as plain numbers.
     - ``a_piece_length``, ``a_segments_unbroken``
   * - ``lq_tsel_port``
     - Every dequeue is answered in the next cycle by one of ``deq_ack`` and
       ``deq_nak``, and the calendar position is below 42 (its copy is
       compared with the buffer's by ``lq_cal_mirror_chk``). The write
       marks are free, so either head can be pending at a choice.
     - ``a_answer_next``, ``a_answer_asked``
   * - ``lq_egr_port``
     - The schedule count advances 2 to 4 ns a cycle plus the step, an offer
       waits unchanged, also across a step, at most two chunks are held,
       ``tx_up`` implies ``tx_path_up``, and no third launch is owed.
       Selection keeps the held starts that the egress keeps after a step at
       least a minimum frame apart, which keeps the launch queue from
       filling, but this is not proven.
     - ``a_credit_bound``, ``a_launch_room``, ``a_held_spacing``

Sizes, engines and times are given in the table below. Each proof is
unbounded by k-induction, and a cover task of each harness reaches the
cases named in the table. The times, wall clock and processor time as
SymbiYosys reports them, were taken on the shared development machine, at
a load of about 25 on 8 cores for the window and launch harnesses. A later
run of the window and launch rows through ``formal/run_formal.py``, the
runner of ``make formal``, with two jobs passed them in 36 s, 4 s, 9 s and
3 s (proof and cover of each harness in turn). The selection rows took
47 s and 31 s through the same runner. The launch rows of the table come
from a run of its present environment, in which a waiting offer keeps its
start across a step, at a load of about 14 on 8 cores.

.. list-table:: Gate and start rule results
   :header-rows: 1
   :widths: 22 30 18 30

   * - Proof
     - Settings
     - Engine
     - Result
   * - ``lq_gate_win.sby``
     - classes 0 and 1, segments up to 512 ns
     - smtbmc boolector, k-induction, depth 1
     - proven, unbounded (144 s, 27 s of processor time)
   * - ``lq_tsel_fit.sby``, ``prove_10g``
     - port 8 (10G), classes 0 and 1, no shaper
     - smtbmc boolector, k-induction, depth 5
     - proven, unbounded (46 s, 21 s of processor time)
   * - ``lq_egr_launch.sby``
     - one Ethernet port (``HOST`` = 0)
     - smtbmc boolector, k-induction, depth 2
     - proven, unbounded (16 s, 8 s of processor time)
   * - ``lq_gate_win.sby``, cover
     - as the proof
     - smtbmc boolector, 12 steps
     - a point inside a next window, and a window over 1,024 ns long,
       reached in 4 and 5 steps (4 s)
   * - ``lq_tsel_fit.sby``, cover
     - as the proof
     - smtbmc boolector, 16 steps
     - a held frame fitting only the next window, an unwritten unheld
       frame, a held frame ending exactly at its window's close, and an
       unwritten held frame ending exactly there, reached in 12 steps
       (30 s, 13 s of processor time)
   * - ``lq_egr_launch.sby``, cover
     - as the proof
     - smtbmc boolector, 20 steps
     - a launch exactly at its time, a launch with two owed, and a held
       first word with one owed, reached in 4 to 6 steps (6 s)

The proofs leave out the following, which rest on the unit tests and the
top-level tests only:

- that the walker turns the list entries into segments with the right
  masks and times, and the bound on the scanned range (section 3 of the
  scheduling unit document),
- that the presentation times ``EPT_MIN`` and ``EPT_MAX`` and the wire plan
  bound the real start of an unheld frame, and that the egress receives a
  held frame's first word before its start,
- that a window sampled by the selection does not shrink before the frame
  has left, which holds because windows only grow until a time step clears
  them, and a step discards every held frame not yet started,
- the shaper (the proof builds the port without it, and it can only take
  eligibility away), the host port's queues, and the 1G port,
- the MAC's fixed latency from the launch pulse to the SFD.

With the bitwuzla engine of the other proofs, the selection proof was
stopped undecided after more than 5 minutes in one induction step and the
window proof after about 2 minutes, on the loaded machine. Boolector
finished both in the times above. Both harnesses build two classes through the ``CLASSES`` parameter of
``lq_tsel_port`` and ``lq_gate_win``, whose default is the shipped eight.

9 Timing
========

The constraints of ``syn/lq_top.sdc`` set the core clock to 3,000 ps
(333 MHz), every GMII clock to 8,000 ps and every XGMII clock to 6,400 ps.
Every pair of clocks is asynchronous, because each crossing is a gray-pointer
FIFO or a toggle synchronizer behind its guard, and the reset and event
inputs are false paths, because they pass synchronizers. No other exception
is set. ``make synth`` synthesizes both shipped builds with the ASAP7
slow-corner (SS) RVT cells and times the netlist with ideal clocks and wires
estimated from fan-out, before any buffering or repair (Tools of the flow,
section 4).

9.1 Arithmetic in one core cycle
--------------------------------

In these runs a 32-bit add took about 1.8 ns as a ripple of full adders, a
32-bit compare about 0.8 ns, and a carry-select adder written in the RTL was
built as one chain. The core logic is therefore pipelined to these rules:

- no add or subtract over 32 bits in one cycle, and none whose operand is
  picked by a state decode or a wide select in the same cycle;
- a wider sum is split into halves with a registered carry, or kept as a
  sum row and a carry row until it is resolved in halves;
- a decision on a sum compares a register with a limit formed a cycle
  earlier instead of waiting for the sign of the sum;
- a test against the smaller of two results compares with both.

9.2 Changes for the core clock
------------------------------

The paths below were changed for the core clock. None of them adds a cycle
to the latency budget, the selection lead, the launch arithmetic or the
shaper update of the specification, and a step or set still applies in the
36th cycle after its request cycle.

.. list-table:: Core clock changes
   :header-rows: 1
   :widths: 28 52 20

   * - Path
     - Change
     - Cycles
   * - window room of ``lq_tsel_queue`` (``w3_room``)
     - The room after the window's open and the room after the base are
       formed side by side, and the choice compares the need with both,
       because the room after the later start is the smaller of the two.
     - none
   * - level sums, excess and products of ``lq_tsel_shaper``
     - The level is read in the first stage, the drain is one 32-bit
       subtract, the products are taken in 8-bit quarters, the sums and the
       excess run in 24-bit halves with a registered carry, and the wait's
       round-up rides on the due-time add as a carry in.
     - none (seven stages)
   * - step and set sequencer of ``lq_time_base``
     - The product is kept as a sum and a carry row, the nanoseconds and a
       set's correction join as two more rows, and the offset is resolved in
       two 32-bit halves. The seconds offset and its neighbours are formed in
       halves while the product runs.
     - none
   * - seconds and slew of ``lq_time_base``
     - The nanosecond wraps compare the count with registered limits, and
       the slew limit is decided by compares on the remaining offset.
     - none
   * - stamp seconds of ``lq_time_sfd``
     - The seconds either side of the stamp are formed in the first stage.
     - none
   * - reserve write of ``lq_buf_charge`` (``cfg_room_q``)
     - The old reserve is registered in the request cycle and the difference
       in the next, and the write lands in the third.
     - one, not visible at the registers
   * - slew remainder of ``lq_time_base`` (``slew_rem_q``)
     - The remainder is held as its sign and a word that only shrinks (the
       remainder, or its complement when negative), in parts of 16, 24 and
       24 bits. The borrow out of a part is taken from the next part a cycle
       later, and the limit is decided by equality tests on the parts and a
       16-bit compare with the rate.
     - none
   * - increments of ``lq_time_base`` (``inc_ns0_q`` to ``inc_ns2_q``, the
       wrap limits and ``inc_sec0_q`` to ``inc_sec2_q``)
     - The sequencer's offsets hold their values in the apply cycle only and
       those of a plain count in every other cycle, so the increments take
       them without a select on the sequencer state.
     - none
   * - seconds operand of the step sequencer (``op_sec_q``, ``mul_word_q``)
     - The test of the operand's nanoseconds against 10^9 is registered with
       the operand, so it no longer comes before the 48-bit increment.
     - none
   * - launch time of ``lq_egr_port`` (``head_launch_q``, the launch queue)
     - The start less the lead is taken into the head context as a low half
       with its carry and a high half less one. A queued launch time is kept
       as its low half, two candidates for its high half (the second one
       more) and the carry that picks between them. A step adds its delta to
       the low half and to the picked high half, once plain and once with a
       carry in, and a push only copies. A held frame never sends its first
       word in a step cycle, so the push no longer adds the delta.
     - none
   * - gate walker of ``lq_gate_walk`` and ``lq_gate_port`` (``room_q``,
       ``piece_end_q``, ``st_b_q``, ``st_dlt_q``, ``dm_q``) and the
       cycle-start engine of ``lq_gate_rem`` (``dividend_q``, ``result``)
     - The entry queue of ``lq_gate_fetch`` shifts at every pop, so its head
       is a register and the compares on ``room_q`` start at a flop. The
       piece cut is decided from the room and interval compares alone. The
       64-bit cycle end (``st_b_q``), the change time less the cycle end
       (``st_dlt_q``), the change's offset in the current cycle (``dm_q``),
       the dividend and the result form both upper halves beside the lower
       one, and the lower carry picks one. A cut at the pieces already emitted takes its room from
       ``split_q``, which equals ``pos_q`` less ``st_off_q`` inside a cycle.
     - none
   * - queue counts of ``lq_buf_charge`` (``room_q``, ``shared_q``,
       ``used_q``, ``pool_left_q``)
     - Each count is formed from registers both with and without the
       charge, the charged room and shared count once per port, and the
       partial packet discard check only picks the result.
     - none
   * - descriptor counts of ``lq_buf_admit`` (``dused_q``, ``droom_q``,
       ``dshared_q``)
     - Each count is formed both with and without a free from ``lq_oq``,
       and the free inputs only pick, because they arrive late at the unit.
     - none
   * - policing request of ``lq_buf_commit`` (``pcm_hold`` to the
       ``pcm_*`` outputs)
     - The picked head's fields are selected before the policing hold and
       cleared behind it.
     - none
   * - queue chunk count of ``lq_buf_regs`` (``table_q``)
     - The reserve, room and shared count of the queue are sampled in the
       table read and summed in the next step of the access.
     - none, the answer keeps its cycle
   * - wire plan of ``lq_tsel_port`` (``end_abs_q``, ``floor_abs_q``,
       ``start_q``, ``wire_free_q``, ``w_end_q``, ``head_start_q``)
     - The planned times of a choice add to the lower half of the sampled
       time, and the carry picks the upper half or its registered
       increment. ``wire_free_q`` and the step sums are kept in halves with
       a registered carry, and a step reaches ``wire_free_q`` a cycle after
       it. The replay's two adds take the same registers, which hold the
       anchor and the head's occupancy while it is idle. The plan queue's
       head is copied into a register. ``sel_start`` leaves the steps since
       the choice out, because the egress discards every held frame offered
       within a microsecond of a step.
     - none
   * - drain and bucket size of ``lq_tsel_shaper`` (``d_peak_q``,
       ``b_prod_lo_q``, ``b_prod_hi_q``)
     - The drained level is registered with an empty flag that the level
       sums apply. The bucket product is taken in four 16 x 8 parts of the
       interval difference and summed in the next stage.
     - none

Synthesis built a carry select written in the RTL as one chain (section
9.1), so the increments of the upper halves and the two room subtractions of
a cut are kept nets (attribute ``keep``). With these changes
``make synth-unit UNIT=lq_gate`` on commit 8c2ebe9 gives a worst
setup slack of 179.7 ps between the unit's registers, at ``piece_end_q``,
against -270.8 ps on commit 04aba96 at ``room_q``. ``st_b_q``, ``st_dlt_q``
and ``dm_q`` have at least 530.3 ps, ``dividend_q`` 415.2 ps, and
``room_q`` and ``result`` are not among the 1,000 worst endpoints (607.0 ps
and more). Section 9.3 gives the figures of ``make synth``.

9.3 Results
-----------

``make synth`` was run once on commit 892f3b2, which holds the RTL of this
tree. The build aims at every clock less a margin of 250 ps, room for what
layout adds, and the reports time the netlist without that margin, at the
constraints as given (tools README, section 4). The worst setup slack of
every clock is given in the table below, in ps, at the slow corner, by
static timing of the netlist before buffering. No endpoint of either build
has negative slack.

.. list-table:: Worst setup slack, commit 892f3b2 (``make synth``)
   :header-rows: 1

   * - Clock
     - Period
     - Default
     - Reduced
   * - ``clk`` (core)
     - 3,000
     - 19.7
     - 162.1
   * - ``gmii_rx_clk_0`` to ``_7``
     - 8,000
     - 3,970.0
     - 3,970.0
   * - ``gmii_tx_clk_0`` to ``_7``
     - 8,000
     - 3,884.1
     - 3,884.1
   * - ``xgmii_rx_clk_0``
     - 6,400
     - 950.3
     - 1,327.0
   * - ``xgmii_tx_clk_0``
     - 6,400
     - 1,845.3
     - 2,407.9
   * - ``xgmii_rx_clk_1``
     - 6,400
     - 1,207.3
     - 1,298.9
   * - ``xgmii_tx_clk_1``
     - 6,400
     - 2,494.3
     - 2,593.2

The default build has 1,589,699 cells (358,174 registers, 674,251 um2) and
the reduced build 1,352,401 cells (307,844 registers, 616,487 um2). The
worst core endpoints of the default build are the full-time flags of the
meter (``full_sat_m2`` at 19.7 ps and ``full_pos_m2`` at 35.0 ps, from the
commit stage's ``st_info``) and the bucket difference of the credit shaper
(``b_diff_q``, 30.8 ps). The figures move from run to run of one RTL by some
tens of ps, and by up to 150 ps for a single product between registers,
because synthesis builds each sum and product to its own estimate of the
layout, which the netlist timing before buffering reads later. A run of an
earlier tree of the same units (all but the gate register block, the read
mux grouping of the packet RAM and the hold-repair margin of the selection
runs) gave 50.5 ps and 70.6 ps.

10 Layout
=========

The switch synthesizes to about 1.6 million cells (``make synth``), far
above the 40,000 cells up to which a block is laid out whole, so it is laid
out unit by unit. Every run uses one flow configuration (``syn/config.mk``)
and one constraint file (``syn/lq_unit.sdc``), and ``syn/units.mk`` lists
the runs. A unit whose logic sits in repeated per-port modules is laid out
as one run of that module for each port kind, beside runs of its other
modules, and its own top holds only wiring. The table below gives the runs
of each unit. Ports of one kind differ only in constants (the calendar
tables of ``lq_tsel_port``, the ``UNTAG`` bit that an ``lq_oq_port`` reads),
so ports 1 to 7 and 9 are not laid out themselves. Every run takes the
parameters of the default build.

.. list-table:: Layout runs of each unit
   :header-rows: 1
   :widths: 18 36 46

   * - Unit
     - Runs
     - Why split
   * - ``lq_csr``, ``lq_fwd``, ``lq_psfp``, ``lq_egr``, ``lq_parse``,
       ``lq_time``, ``lq_buf``
     - one run each, the whole unit
     - 
   * - ``lq_mac``
     - ``lq_mac_1g`` and ``lq_mac_10g`` (``lq_mac_port``, ``KIND`` 0 and 1)
     - ten copies of one port module
   * - ``lq_oq``
     - ``lq_oq_1g``, ``lq_oq_10g`` and ``lq_oq_host`` (``lq_oq_port``,
       ``PORT`` 0, 8 and 10) and ``lq_oq_regs``
     - laid out whole it missed setup and hold, with a clock tree latency of
       520 to 920 ps at WC on a 506 um die against inputs whose minimum
       delay counts from the ideal clock edge
   * - ``lq_gate``
     - ``lq_gate_port``, ``lq_gate_rem`` and ``lq_gate_reply``
     - 22,955 ports, which need a die perimeter of 2,204 um
   * - ``lq_tsel``
     - ``lq_tsel_1g``, ``lq_tsel_10g`` and ``lq_tsel_host``
       (``lq_tsel_port``, ``PORT`` 0, 8 and 10) and ``lq_tsel_regs``
     - 576,449 cells and 39,985 ports

A run whose die is set by its pins rather than its cells gets a lower core
utilisation in ``syn/units.mk`` (``lq_oq_regs`` 5 %, ``lq_gate_rem`` 20 %,
``lq_gate_reply`` 5 %, ``lq_tsel_regs`` 6 %, the ``lq_tsel_port`` runs
35 %). The pin placer takes every second track of the die's edge, about
10.4 pins per um.

10.1 Flow
---------

``make pnr`` synthesizes each unit alone from ``rtl/lq_rtl.f`` with the
macro branch of the RAM wrappers, so that every array over 4,096 bits is a
macro of the ASAP7 platform (``fakeram7_*`` or ``fakeregfile_*``). The stock
flow of the platform then places and routes the netlist, with the macros'
views added and a halo of 2 um around each macro, and the routed netlist is
proved equal to the unit's RTL. The tools of each step are given in the
tools README. The corners below are timed for setup and hold in every step
after synthesis. The macros have one Liberty view, which serves at both
corners.

A few runs set their own floorplan and flow variables in ``syn/units.mk``.
The macros of ``lq_psfp`` and ``lq_buf`` are moved by less than half a track
after macro placement (``syn/macro_pins.tcl``), so that their M4 pins lie
between M5 tracks. Otherwise the router dropped vias onto the pins too close
to the macros' own M4 supply straps, which gave 490 DRC violations in
``lq_psfp``. ``lq_psfp`` also widens the halo across facing pin edges to
8 um. ``lq_buf`` places its 64 packet RAM macros in eight columns, four on
each side of a band of standard cells that their pins face, and its other
macros in columns at the outer edges (``syn/lq_buf_macros.tcl``), with the
clock pin at the middle of the bottom edge (``syn/lq_buf_pins.tcl``) and the
other pins on the top and bottom edges. The ``lq_tsel_port`` runs give hold
repair a setup margin of 100 ps (``SETUP_SLACK_MARGIN``).

.. list-table:: Corners
   :header-rows: 1

   * - Corner
     - Cells
     - Voltage
     - Temperature
   * - WC
     - SS, RVT
     - 0.63 V
     - 100 C
   * - BC
     - FF, RVT
     - 0.77 V
     - 25 C

10.2 Unit constraints
---------------------

The unit constraints keep the clocks of section 9 and give every port a
separate minimum and maximum delay, as in the table below. A unit port faces
another unit's logic and the wire between them, so 40 % of the core cycle is
left to the outside, as at the switch's own core ports. Every output drives
2 fF.

.. list-table:: Unit clocks and port delays
   :header-rows: 1
   :widths: 34 22 22 22

   * - Ports
     - Clock
     - Maximum (ps)
     - Minimum (ps)
   * - ``clk``
     - 3,000 ps
     - 
     - 
   * - ``phy_rx_clk``, ``phy_tx_clk`` (``lq_mac_port``)
     - 8,000 ps (1G) or 6,400 ps (10G), asynchronous to ``clk``
     - 
     - 
   * - every core input and output, ``rst_n`` included
     - ``clk``
     - 1,200
     - 60
   * - ``phy_rxd``, ``phy_rxc``, ``phy_txd``, ``phy_txc``
     - ``phy_rx_clk`` or ``phy_tx_clk``
     - half the period
     - 200
   * - ``phy_rx_rst_n``, ``phy_tx_rst_n``, ``evt_in``
     - untimed (synchronizers)
     - 
     - 

The core reset reaches every register of a unit on one net until placement
buffers it. The floorplan's repair therefore leaves it untimed
(``syn/floorplan_pre.tcl``), and it is timed again from placement on
(``syn/floorplan_post.tcl``).

10.3 Results
------------

The results of each run are given in the table below, as printed by
``make pnr-table`` from the reports of ``make pnr`` or of ``make
pnr-<run>``. Slacks are in ps at the end of the flow, after extraction of
the routed wires. A run passes with no negative slack at either corner, no
router DRC violation, a wire on every signal net of two or more pins and the
routed netlist proved equal to its RTL with the control rule on. Every run
in the table has no DRC violation and no net without a wire, and every
routed netlist is proved. The cell count holds the taps and the buffers of
the flow, but not the fill cells, and the area includes the macros.

The commit column names the tree of each run. The runs of commit 2e800b6
come from ``make pnr`` on a clean checkout of that commit, first with the
default settings for ``lq_csr``, ``lq_mac_1g``, ``lq_mac_10g`` and
``lq_fwd``, then with ``PNR_CORES=3`` for the other runs, of which
``lq_tsel_1g``, ``lq_tsel_10g``, ``lq_tsel_host``, ``lq_psfp`` and
``lq_time`` ended before the run was stopped to free the machine. Each of
these five gave the same cells, slacks and wire length as its earlier run
with ``make pnr-<run>``.
The other runs were made one at a time with ``make pnr-<run>`` and two or
three router threads, on trees whose RTL and settings of that run are those
of this tree, and were not laid out again on this tree. Two later changes
leave their netlists as they were: the read mux grouping of ``lq_ram_1p``
(``MUX_GROUP``, used only by the packet RAM of ``lq_buf``) and the flow call
of ``tools/pnr.mk``. ``lq_parse`` was run on commit 68e7d12, whose RTL of the
unit differs from this tree only in constants that the unit does not use.

.. list-table:: Unit layouts (``make pnr``)
   :header-rows: 1

   * - Run
     - Commit
     - Cells
     - Area (um2)
     - Utilisation
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - DRC
     - Wire (um)
     - Equivalence
   * - ``lq_csr``
     - 2e800b6
     - 5,725
     - 714
     - 64.2 %
     - 444.4
     - 20.0
     - 521.4
     - 25.9
     - 0
     - 17,619
     - proved
   * - ``lq_mac_1g``
     - 2e800b6
     - 24,326
     - 3,515
     - 54.2 %
     - 454.3
     - 42.9
     - 524.1
     - 22.6
     - 0
     - 79,832
     - proved
   * - ``lq_mac_10g``
     - 2e800b6
     - 28,345
     - 4,088
     - 54.0 %
     - 470.1
     - 41.4
     - 536.2
     - 26.4
     - 0
     - 96,403
     - proved
   * - ``lq_fwd``
     - 2e800b6
     - 43,663
     - 38,968
     - 51.5 %
     - 260.3
     - 79.6
     - 1,097.0
     - 21.5
     - 0
     - 229,095
     - proved
   * - ``lq_psfp``
     - 2e800b6
     - 79,334
     - 26,666
     - 54.6 %
     - 7.5
     - 6.9
     - 347.2
     - 19.7
     - 0
     - 520,121
     - proved
   * - ``lq_egr``
     - 826250c
     - 95,679
     - 12,427
     - 63.9 %
     - 16.9
     - 63.8
     - 328.1
     - 31.6
     - 0
     - 398,515
     - proved
   * - ``lq_parse``
     - 68e7d12
     - 90,523
     - 14,473
     - 61.9 %
     - 387.5
     - 29.0
     - 1,138.0
     - 17.6
     - 0
     - 490,845
     - proved
   * - ``lq_time``
     - 2e800b6
     - 131,025
     - 20,722
     - 56.0 %
     - 404.9
     - 54.1
     - 1,162.0
     - 16.6
     - 0
     - 649,065
     - proved
   * - ``lq_buf``
     - 029e15a
     - 334,951
     - 295,067
     - 57.4 %
     - -331.8
     - 8.3
     - 267.2
     - -13.3
     - 0
     - 6,022,387
     - proved
   * - ``lq_oq_1g``
     - e667ef5
     - 25,372
     - 10,368
     - 55.4 %
     - 96.3
     - 45.9
     - 1,010.0
     - 23.8
     - 0
     - 148,001
     - proved
   * - ``lq_oq_10g``
     - e667ef5
     - 28,620
     - 19,936
     - 52.7 %
     - 45.5
     - 45.0
     - 973.1
     - 16.0
     - 0
     - 143,875
     - proved
   * - ``lq_oq_host``
     - e667ef5
     - 29,331
     - 12,375
     - 55.4 %
     - 253.7
     - 39.8
     - 1,088.0
     - 20.1
     - 0
     - 177,787
     - proved
   * - ``lq_oq_regs``
     - e667ef5
     - 22,424
     - 2,397
     - 7.4 %
     - 353.1
     - 71.9
     - 480.9
     - 47.9
     - 0
     - 241,922
     - proved
   * - ``lq_gate_port``
     - 8c2ebe9
     - 30,545
     - 4,874
     - 55.7 %
     - 232.5
     - 73.7
     - 1,028.0
     - 16.8
     - 0
     - 181,464
     - proved
   * - ``lq_gate_rem``
     - 8c2ebe9
     - 5,064
     - 572
     - 28.7 %
     - 640.7
     - 34.4
     - 1,321.0
     - 35.1
     - 0
     - 25,659
     - proved
   * - ``lq_gate_reply``
     - b7f523a
     - 861
     - 69
     - 11.4 %
     - 412.7
     - 49.3
     - 509.2
     - 50.0
     - 0
     - 2,192
     - proved
   * - ``lq_tsel_1g``
     - 2e800b6
     - 82,345
     - 10,747
     - 47.4 %
     - 95.7
     - 44.8
     - 402.1
     - 23.5
     - 0
     - 372,729
     - proved
   * - ``lq_tsel_10g``
     - 2e800b6
     - 81,164
     - 10,369
     - 45.6 %
     - 94.2
     - 37.1
     - 540.1
     - 23.8
     - 0
     - 369,430
     - proved
   * - ``lq_tsel_host``
     - 2e800b6
     - 67,576
     - 8,840
     - 45.0 %
     - 120.8
     - 40.5
     - 399.2
     - 27.2
     - 0
     - 324,242
     - proved
   * - ``lq_tsel_regs``
     - ae0051f
     - 77,933
     - 9,104
     - 9.5 %
     - 532.2
     - 101.3
     - 1,203.0
     - 47.7
     - 0
     - 523,969
     - proved

Every run but ``lq_buf`` meets every check. ``lq_buf`` misses setup at WC
(543 endpoints) and hold at BC (one register path), so ``make pnr`` fails.
Its clock tree reaches the registers of its 717 um core 650 to 680 ps after
the clock pin, while the port delays of the unit constraints count from the
ideal clock edge. The read return (``rd_data``) misses by up to 231.1 ps
from a packet macro through both levels of the read mux to its pin, the
policing request outputs by up to 110.2 ps, and 250 registers of the read
and write engines and the walker by up to 331.8 ps behind the hold buffers
of their input and reset paths. It is the best of three floorplans: macros
placed by the flow (global route overflow on 26 % of the die), rows of
macros with facing pin edges, and the columns of ``syn/lq_buf_macros.tcl``
(overflow on 0.2 %). The known issues give the changes that were tried.

The setup slack of ``lq_psfp`` (7.5 ps) and ``lq_egr`` (16.9 ps) at WC is
the narrowest among the runs that pass. The worst path of ``lq_egr`` runs
from the input ``time_step_delta`` through the 64-bit addition to the launch
times, which the unit constraints give 60 % of the cycle.

Hold repair adds many buffers to the runs that register wide inputs
directly, because the unit constraints give an input a minimum delay of
60 ps from the clock edge at the port while the capturing registers see the
clock after the clock tree. In the switch the driving register sees a
similar tree, so most of these buffers are likely not needed there.

10.4 Limits of the checks
-------------------------

The points below limit what the layout results show.

- Every macro has one Liberty view, read at both corners. The router warns
  that the view was read before when it reads it for the second corner. The
  worst hold path of ``lq_parse`` at BC ends at the write data pin of a
  ``fakeram7_256x32`` and takes its hold time of 50 ps, so the macros are
  timed at the fast corner, but with the figures of their one view.
- The table counts the router's DRC violations and the signal nets of two
  or more pins that have no wire at all. A net whose wires leave one of its
  pins unconnected is not counted by a separate check.
- Outside the MAC units the equivalence proof pairs no registers one to
  one, and assumes that the RTL powers up in whatever state serves. A
  planted gate change in a copy of the routed ``lq_csr`` netlist was
  reported as not equivalent.
- The MAC units are proved register by register, with the flip-flops read
  from a copy of their cell library in which the state is the stored value
  rather than its complement. The cells behave the same at their pins.
  Three faults planted in copies of the routed ``lq_mac_1g`` netlist (a
  wrong reset value, two data pins exchanged and a clear through logic that
  cancels) were not proved equal.
- Under the control rule the checker guards clocks, clears and crossings
  on a best-effort basis and signs off no clock crossing, so the crossings
  of the MAC units are not signed off by the equivalence proof.
- The unit port delays are shares of the core cycle, not the delays of the
  neighbouring units' layouts, so a path between two units or two runs is
  not timed as a whole.
- Ports 1 to 7 and 9 of ``lq_oq`` and ``lq_tsel`` are not laid out
  themselves, because they differ from the port of their kind only in
  constants.
