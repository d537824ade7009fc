====================
lq_egr as built
====================

1 Function
==========

lq_egr holds one frame reader per port (``lq_egr_port``). Each takes the
frames chosen by transmission selection, asks the port's read engine in
lq_buf for their chunks, edits the outer VLAN tag and hands 64-bit words to
the MAC's transmit FIFO, or to the host stream for port 10. It fires the
launch pulse of held frames and reports each transmitted frame for the
transmit timestamp FIFOs.

2 Frame contexts
================

A port keeps two frame contexts. The next context takes a selection and
issues its read request in the same cycle, straight from the offer. The head context sends its frame. The next
context moves to the head when the head frame has been sent and the next
frame's read request has been taken, so a read request overlaps the previous
frame's transmission and back-to-back frames leave at line rate.

3 Chunk places and word alignment
=================================

Each port has two chunk places (``LQ_RD_CREDITS``). A place is returned with
``rd_credit`` when its last word has been consumed. Source words are
consumed one a cycle into a two-word window, and an output word is built from
the window. A word consumed in a cycle is already part of the window for
that cycle's output word, so the first word of a frame leaves in the cycle
after its chunk arrives.

.. list-table:: Output word k from source words
   :header-rows: 1

   * - Edit
     - k = 0
     - k = 1
     - k >= 2
   * - keep
     - src[0]
     - src[1]
     - src[k]
   * - insert
     - src[0]
     - src[1] bytes 0-3, tag
     - src[k-1] bytes 4-7, src[k] bytes 0-3
   * - remove
     - src[0]
     - src[1] bytes 0-3, src[2] bytes 0-3
     - src[k] bytes 4-7, src[k+1] bytes 0-3

Beyond the last source word, zero words are shifted in so the last output
word stays aligned. In steady state one word is sent per cycle. The inserted
tag has TPID 0x8100 and the descriptor's VID, DEI and PCP, or the egress PCP
map's value when PCP rewrite is enabled. PCP rewrite also sets the PCP of a
kept outer tag.

4 Held frames and launch
========================

A held frame is pushed into the transmit FIFO from 96 ns before its start
time, so its first word crosses before the launch pulse does. When its first
word goes out, its start time less 3 ns enters a two-entry launch queue,
and the launch pulse is raised in the first cycle in which the schedule
count has reached that value. The MAC's launch toggle takes the pulse at the
end of that cycle, which is the first core clock edge at or after the start
time, 0 to 3 ns late. The queue is needed because a short frame
can be in the transmit FIFO completely, with its context free for the next
frame, long before its start, and the next held frame can begin before that
launch. Pulses are kept at least seven cycles apart, as the MAC requires,
so a launch that is late for any reason can push the next one back by a few
cycles. A time step shifts the queued starts by the step. The launch time
is formed in 32-bit halves when the frame enters the head context, and the
queue keeps each one as its low half, two candidates for its high half (the
second one more) and the low half's carry, which picks between them. A step
adds its delta to the low half and to the picked high half, once plain and
once with a carry in, so the queue holds no carry chain over 32 bits and
its due test only selects before the compare with the schedule count. Only a falling
``tx_path_up`` (transmit domain down) empties the queue, because the MAC
then loses its FIFO. While only the transmit enable is clear (``tx_up``
low, ``tx_path_up`` high) the MAC keeps the frames already in its FIFO, a
cut one included, and each still needs its launch. A start time is queued
only for a first word that the MAC took, that is one sent while ``tx_up``
is high. A held frame that has not begun does not begin
in the cycle of a time step, which discards it instead. The host port has no launch. Its held frames are
sent from their start time.

A time step discards every held frame that has not started, in either
context, and counts it in ``LQ_EGR_STEP_DROPS``. A held frame offered by
selection in the step cycle or the 333 cycles (1 us) after it is discarded
and counted when it is taken, because selection may have chosen it before
the step. A frame that is not held is never discarded by a step, and a held
frame whose first word the MAC took before the step cycle is launched at its
start moved by the step. While ``tx_up`` is low
(transmit domain down or transmit disabled), the frame in the head context
is read out and discarded, and so is every frame that moves into it. Each
is counted in ``LQ_EGR_ABORTS`` once, unless all its words had already gone
to the MAC. The host port has no transmit enable of its own. lq_csr drops
a frame whose first word it takes while ``LQ_HOST_CTRL[1]`` is clear and
pulses ``host_discard``, which is counted in ``LQ_EGR_ABORTS`` of port 10.

5 Transmit timestamp records
============================

The message type (byte 14 + 4n of the outgoing frame, n its tag count) and
sequence id (bytes 44 + 4n and 45 + 4n) are taken from the outgoing words.
``ts_valid`` pulses one cycle after the last word of every frame sent to an
Ethernet port, with ``ts_ptp`` from the descriptor. A frame cut off while
the transmit domain stays up still reaches the wire with its SFD, so it
gets a record in the cycle after ``tx_up`` falls, with ``ts_ptp`` clear. The
transmit stamp pairing of lq_time is therefore cleared only by
``tx_path_up`` and stays in step across a change of the enable.

6 Registers
===========

The registers of each port are listed in the table below, at offset
port x 0x10 of the unit window.

.. list-table:: Egress registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
   * - 0x0
     - ``LQ_EGR_CFG``
     - RW
     - 0
   * - 0x4
     - ``LQ_EGR_PCP_MAP``
     - RW
     - 0xFAC688
   * - 0x8
     - ``LQ_EGR_STEP_DROPS``
     - RO
     - 0
   * - 0xC
     - ``LQ_EGR_ABORTS``
     - RO
     - 0

Every access is answered in the next cycle. Offsets above port 10 answer
with an error.

7 Tests
=======

``egr_port_edits_vlt`` and ``egr_port_edits_sim`` send 400 frames of random
length and edit through one port with random read and transmit back-pressure
and compare every byte with a byte-level model of the edit in the testbench.
The same tests drop ``tx_up`` five times and check that every frame
selected after it rises leaves intact and that the lost frames equal the
``cut_off`` pulses. Two of the cuts take the transmit domain down
(``tx_path_up`` low too), two clear only the enable in mid-frame, and one
clears the enable right after the last word of a held frame whose launch is
still due. Every frame whose first word the MAC took must give exactly one
timestamp record, without PTP for a cut one. A third of the frames are held, to rising
start times up to 600 ns ahead, and the test checks that no held frame's
first word leaves more than 96 ns before its start and that every held frame
that starts gets one launch, in order, sampled at the first clock edge at
or after its start, or at most two cycles after its first word if that is
later, also while only the enable is clear. At least one launch must come
while the enable is clear. The launch checks caught the earlier
launch logic, which lost the launch of a held frame that had left its
context before its start. A copy of the design that empties the launch
queue when ``tx_up`` falls, as the design did before ``tx_path_up``, fails
``egr_port_edits_sim`` with 46 errors: the launch of the held frame waiting
at the enable cut never comes and every later launch belongs to the held
frame before it.

``egr_port_steps_vlt`` and ``egr_port_steps_sim`` (``+steps``) add ten time
steps of 30 to 3,000 ns, alternately forward and back, to the same kind of
run. Half of the frames are held, and none in the 400 cycles after a step.
The driver offers each start as planned and does not move it at a step, as
selection does. Each step waits in
turn for a held frame that has not begun, a launch still owed, a frame that
is not held and has not begun, and a held frame still offered. The
testbench expects every held frame offered no later than 333 cycles after a
step cycle whose first word the MAC had not taken before that cycle to be
discarded and counted once on ``step_drop``, and every other frame to leave
intact, with any launch already owed moved by the step. Each of these four cases must
occur at least once. Each run takes under a second of
processor time. ``egr_port_steps_wrap_sim`` runs the same from a schedule
count 23,000 ns below 2^32 ns.

``egr_port_step_handoff_vlt`` and ``egr_port_step_handoff_sim``
(``+step_handoff``) run eight scripted phases of about 3,700 cycles in all,
each once after a forward and once after a backward step. With a held frame
being sent and its launch owed, one in the next context and one offer
waiting, a step keeps the first, with its launch moved, and discards the
other two. A step between a held frame's choice and its hand-off discards
it. After a step an unheld frame taken in the window is kept, a held frame
taken 333 cycles after the step is discarded and one offered 334 cycles
after it is kept. A second step 150 cycles after the first restarts the
window. The testbench gives every frame its fate from the cycles of its
choice, offer, hand-off and first word, checks it against the fate that the
phase planned and against the port, and checks the ``step_drop`` count of
each phase, the launches against a queue moved by every step, and every
byte. Eight more phases take a held offer in the step cycle itself, keep a
held offer waiting behind a 1,500-byte frame on a slow MAC from before a
step until well after its window (it is discarded), and step while two
held launches are owed, across a 2^32 ns boundary and by more than 2^32 ns.
Each of fourteen cases must occur in both directions.
``egr_port_step_handoff_wrap_sim`` runs the same from 29,000 ns below
2^32 ns.

The table below gives deliberate test bugs, each a one-line change applied
to a copy of ``lq_egr_port.v`` and run against the four step rows of the
simulator (``egr_port_`` left out of their names) and against
``top_sched_step_handoff_sim``. K marks a failed run. An unchanged copy
passes all five.

.. list-table:: Deliberate test bugs of the step discard
   :header-rows: 1
   :widths: 7 33 12 12 12 12 12

   * - Bug
     - Change
     - ``step_handoff``
     - ``step_handoff_wrap``
     - ``steps``
     - ``steps_wrap``
     - whole switch
   * - P01
     - ``STEP_WINDOW`` 333 to 3 cycles
     - K
     - K
     - pass
     - pass
     - pass
   * - P02
     - ``STEP_WINDOW`` 333 to 450 cycles
     - K
     - K
     - K
     - K
     - pass
   * - P14
     - ``STEP_WINDOW`` 333 to 332 cycles
     - K
     - K
     - pass
     - pass
     - pass
   * - P15
     - ``STEP_WINDOW`` 333 to 334 cycles
     - K
     - K
     - pass
     - pass
     - pass
   * - P03
     - the step cycle itself not taken as recent
     - K
     - K
     - pass
     - pass
     - K
   * - P04
     - an offer waiting in the window never marked
     - K
     - K
     - pass
     - pass
     - pass
   * - P05
     - a held offer taken in the window not discarded
     - K
     - K
     - K
     - K
     - K
   * - P06
     - a step never discards the next context
     - K
     - K
     - K
     - K
     - K
   * - P07
     - a step never discards a head that has not begun
     - K
     - K
     - K
     - K
     - K
   * - P08
     - lower half of the first owed launch not moved by a step
     - K
     - K
     - K
     - pass
     - pass
   * - P09
     - upper half of the second owed launch not moved by a step
     - K
     - K
     - pass
     - pass
     - pass
   * - P12
     - carried upper half of the second owed launch not moved by a step
     - K
     - K
     - pass
     - pass
     - pass
   * - P13
     - carries of the owed launches not moved by a step
     - K
     - K
     - K
     - pass
     - pass

The whole-switch test also failed on two bugs of ``lq_tsel_port.v``: a
choice allowed in a step cycle, and no settle count after a step. It does
not tell the 1 us window from two cycles and owes no launch at its steps,
which the unit rows cover.

``egr_host_aborts_sim`` runs lq_egr with every port idle and pulses
``host_discard`` 248 times, singly, in back-to-back runs of up to 12 and
with gaps. After every eighth run it reads ``LQ_EGR_ABORTS`` and
``LQ_EGR_STEP_DROPS`` of all 11 ports, and only ``LQ_EGR_ABORTS`` of port 10
may count, once for each pulse. A copy of lq_egr that leaves the pulse
uncounted fails it with 6 errors.

``formal/lq_egr_launch.sby`` proves, unbounded, that a held frame's launch
pulse comes in the first cycle at or after its offered start less 3 ns
(moved by every later time step) that no time step and the MAC's spacing
hold back, and that a held frame met by a time step before its first word
never sends it. It takes as given that no third launch is owed. The design
description, section 8.4, gives the rules and results, and
``lq_egr_port_chk`` carries the same properties for simulation.
