.. ============================================================================
.. oq.rst : lq_oq output queues as built
.. ============================================================================

====================
lq_oq as built
====================

1 Function
==========

lq_oq holds one queue manager per egress port (``lq_oq_port``), eleven in
all. Each keeps eight linked-list queues, one per class, in its own
descriptor RAMs, shows the head of every queue to transmission selection
every cycle, answers dequeues, and removes heads that have passed their
queue's residence bound. Ports 8 and 9 have 2,048 descriptors, the others
1,024. Each port also counts the residence drops of its own queues. The
register block (``lq_oq_regs``) holds the residence bounds, the registered
time and the register bus, and ``lq_oq`` itself only connects the eleven
ports to it.

2 Storage
=========

A port stores each descriptor in two single-port RAMs at the same address.
The record RAM holds the fields of the descriptor record below ``ITIME``
(first chunk, chunk count, length, egress length, copies, class, ingress
port, arrival, edit, VID, PCP, DEI, PTP) and the tag count. On port 10 it also
holds ``ITIME``. The other ports show ``ITIME`` as 0. The link RAM holds the
number of the next descriptor in the same list. The free list has a RAM of its
own. The RAMs of one port are given in the following table.

=============  ===============  =====  ==========================================
RAM            Depth            Width  Contents
=============  ===============  =====  ==========================================
record         1,024 or 2,048   99     descriptor fields (131 on port 10)
link           1,024 or 2,048   11     next descriptor of a queue or of the
                                       discard stack
free spill     1,024 or 2,048   11     freed descriptors while the free stack is
                                       full
=============  ===============  =====  ==========================================

Each queue keeps in flops its head and the descriptor behind it (record and
number), the number of the first descriptor not yet fetched, its tail, its
frame count and the count of frames held only in RAM. This is about 300 flops
per queue and 27,000 for the unit.

3 Operation
===========

3.1 Enqueue
-----------

An enqueue takes a descriptor from the free list, writes the record into the
record RAM at that number and, when the queue is not empty, the number into
the link RAM at the old tail. Both writes happen in the enqueue cycle. The tag
edit and egress length are computed in the same cycle from ``NTAGS`` and the
port's ``UNTAG`` bit (remove and length - 4 when the bit is set and the frame
is tagged, insert and length + 4 when the bit is clear and the frame is
untagged, keep otherwise). When no frame of the queue is in RAM or being
fetched and the head or next-head place is free, the record also goes straight
into that place, so an enqueue into a short queue is shown in the next cycle.

3.2 Head prefetch
-----------------

When the next-head place of a queue is empty and frames of the queue are left
in RAM, the port fetches the first of them. The read returns record and link
one cycle later, and the record fills the first free place. The link becomes
the next number to fetch. A queue has at most one fetch in flight, so a queue
whose head and next head both leave in quick succession shows no head for two
cycles.

3.3 Dequeue
-----------

``deq_valid`` is compared in its own cycle with the head number of the named
class. On a match the head is removed at the end of that cycle, ``deq_ack`` is
high in the next cycle, and the next head is shown from that cycle on when it
was already in the next-head place. Otherwise ``deq_nak`` is high in the next
cycle and nothing changes. A dequeue blocks a residence removal of its queue in
its own cycle, whether it matches or not.

3.4 Residence removal
---------------------

Every cycle each queue computes the age of its head as the 24-bit modular
difference between ``time_mono[29:6]`` (registered once in ``lq_oq_regs``) and
the head's arrival. In the next cycle the age is compared with
``LQ_OQ_BOUND(q)``. Both stage results carry the head's descriptor number. A
head is removed by residence when the registered result says expired, its
number is still the head number, ``lock[q]`` is low and no dequeue names the
queue in that cycle. A bound of 0 disables the queue's check. The head is
counted in ``LQ_OQ_RES_DROPS(q)``, the RESIDENCE cause pulses one cycle later,
and the descriptor, still allocated, goes to the port's discard list. The
counter of the queue is kept in its port, which also registers whether any of
its queues dropped a head. The cause is the OR of these eleven registers.

One residence removal is made per port and cycle, chosen round-robin among the
expired queues. A queue can lose a head by residence at most every third
cycle, because its new head must pass both comparison stages. With arrivals
bounded by the header pipeline at one frame per four cycles per port, and a
worst load of 0.14, removal keeps up with any arrival rate.

3.5 Discard list
----------------

A removed copy goes into the port's discard output register when that is
empty. Otherwise it is pushed onto a stack linked through the link RAM (its
link entry is overwritten with the old top, its record stays in place). When
the output register is empty and the stack is not, the top is read back. The
output register drives ``disc_valid`` and ``disc_rec``. Discards of one port
therefore leave in no fixed order, which lq_buf does not need. The descriptor
is freed when lq_buf accepts the discard.

3.6 Frees
---------

A port frees a descriptor after an accepted dequeue and after each accepted
discard. Both can happen in one cycle, so a one-entry pending register holds
the second, and ``disc_valid`` is raised only while that register is empty.
``free_valid`` and ``free_class`` are registered and carry at most one free per
cycle. The freed number enters the free list in the cycle of ``free_valid``,
so it can be allocated again from the next cycle on.

3.7 Free list
-------------

Numbers never used since reset come from a bump counter, so the RAMs need no
sweep and ``init_done`` is high from the first cycle after reset. Freed
numbers go to a four-entry stack in flops, and to the spill RAM only while the
stack is full. The stack is refilled from the spill RAM at one number per
cycle whenever it holds two or fewer, so an allocation never finds the stack
empty while the RAM holds numbers (asserted). Allocation takes the stack
first, then the bump counter.

4 RAM schedule
==============

The record and link RAMs of a port do one operation per cycle between them,
in the priority order of the following table.

========  ===========================  ==========================================
Priority  Operation                    Access
========  ===========================  ==========================================
1         enqueue                      record write, link write at the old tail
2         head fetch                   record and link read
3         residence push               link write (only when the discard output
                                       register is full)
4         discard pop                  record and link read
========  ===========================  ==========================================

An enqueue is never refused or delayed. A fetch waits only for enqueue cycles
of its own port. Each fetch is taken round-robin among the queues that need
one, and a queue needs at most two fetches per two head removals, so fetches
cannot starve each other. The header pipeline accepts one header every fourth
cycle, so in any window of W cycles a port sees at most W/4 + 11 enqueues (the
11 covers frames of all ports ending in the same cycles and committed back to
back). A fetch therefore waits at most about 15 cycles, and an enqueue at one
per cycle can hide a head only for the length of the burst. The residence
push and the discard pop take the cycles left over. Per frame a port needs at
most four operations (enqueue, fetch, push, pop), so at the worst load of 0.14
frames per cycle the RAMs are 56% busy.

5 Latencies
===========

The latencies are given in the following table, in core cycles.

==============================================  =======
Path                                            Cycles
==============================================  =======
enqueue to head shown, queue empty              1
dequeue to answer                               1
answer to next head shown, next head in flops   0
fetch issue to record in flops                  1
head shown to residence removal, expired head   2
residence removal to ``disc_valid``             1
accepted dequeue or discard to ``free_valid``   1 (2 when both meet)
register request to ``rb_ack``                  2
==============================================  =======

6 Registers
===========

The registers of the unit window are given in the following table.

======================  ======  ===========================  ============
Register                Access  Contents                     Reset
======================  ======  ===========================  ============
``LQ_OQ_BOUND(q)``      RW      [23:0] bound in 64 ns units  0 (none)
``LQ_OQ_RES_DROPS(q)``  RO      residence drops, wraps       0
``LQ_OQ_DEPTH(q)``      RO      [11:0] frames in the queue   0
======================  ======  ===========================  ============

Queue indices run from 0 to 87. Offsets past queue 87, unaligned offsets and
everything outside the three arrays answer ``rb_err``. Writes to the
read-only registers are acknowledged and ignored. A frame counts in
``LQ_OQ_DEPTH(q)`` from its enqueue until it is dequeued or removed, not while
it waits on the discard list.

7 Deviations from the architecture
==================================

The architecture asks for a one-write enqueue into a pre-allocated empty tail
descriptor per queue. That needs eight descriptors per port beyond what
admission hands out, 2,056 on a 10G port, which the 11-bit descriptor number
of the descriptor record and ``deq_desc`` cannot name. The link is kept in a
RAM of its own instead, so the enqueue writes record and link in one cycle to
two RAMs at different addresses, and a port holds exactly the admitted count.

Residence removal is one per port per cycle, and one per queue every third
cycle, not one per queue per cycle, because each removal may need a RAM push
and its queue a fetch (3.4 gives why this is enough). The discard list is a
stack, not a FIFO (3.5).

8 Limits and what is not built
==============================

An untagged frame of 2,044 bytes that is to be tagged would need an egress
length of 2,048, which does not fit the 11-bit field. It wraps to 0. This
needs a maximum frame length above 2,043 bytes. The unit relies on admission
never enqueueing to a port whose descriptors are all allocated, and on no
enqueue in the cycle of the ``free_valid`` that made room for it. Both are
asserted, not handled. No formal proof of the unit has been run.

9 Verification
==============

The bound checker ``dv/checkers/lq_oq_chk.sv`` asserts on every port: an
answer exactly one cycle after each dequeue, the discard hand-off held until
accepted, no enqueue without a free descriptor, at most one removal per queue
and cycle, one residence removal per port and cycle, no residence removal of
a locked head or in a dequeue's cycle, a removal only for the descriptor named
by the registered comparison, a locked head staying at the head. A shadow
state per descriptor checks that no descriptor is on two lists, that every
queue releases in enqueue order and shows its first two descriptors as head
and next head, and that the free, queued, discard and returning counts of the
RTL add up to the descriptor total.

The unit test ``dv/unit/oq/tb_lq_oq.sv`` keeps its own queue model and checks
every head record field, every answer, every residence removal (against the
model's age, bound and lock) and every discard and free. The directed cases
are given in the following table.

=====  ==========================================  ==============================
Case   Stimulus                                    Expected
=====  ==========================================  ==============================
DT-8   select and dequeue (or select, then         dequeue accepted, no residence
       dequeue two cycles later) in the cycle in   drop
       which the head's comparison first reports
       it expired
DT-9   head locked before its bound passes, lock   head stays while locked and is
       held 200 cycles, then released without a    removed in the cycle in which
       dequeue                                     the lock is low
DT-7   expired head dequeued, without a lock, in   the second head stays until its
       the cycle its comparison is registered      own bound passes, then goes
NAK    dequeue naming a head removed by residence  refused, then the new head is
                                                   accepted
=====  ==========================================  ==============================

The random part runs all eleven ports with random bounds and a stand-in for
transmission selection that locks, holds, deselects, dequeues without a lock
or names a wrong descriptor. It has phases with discard acceptance held low
for up to 1,500 cycles, a 150-cycle enqueue burst at one per cycle on one
port, a fill of port 5 to all 1,024 descriptors, and a core reset in
mid-traffic followed by an enqueue and a register read in the first cycle
after it. The arrival count wraps during the run. At the end the queues are drained and every port must return
to its full free count, with ``LQ_OQ_DEPTH`` at 0 and ``LQ_OQ_RES_DROPS``
equal to the model's counts. Planted faults (lock ignored, registered number
ignored, dequeue not blocking removal, wrong bypass, lost pending free, short
free-stack refill, wrong fetch link) were each caught, by the checker and,
with the checker removed, by the testbench model.

On commit cda65de, which moved the drop counters into the ports and the
registers into ``lq_oq_regs``, the unit tests ``oq_queues_sim`` and
``oq_queues_b_vlt``, the top-level tests ``top_residence_sim`` and
``top_load_mix_sim``, mutant M33 and the port proof were run and passed.
The other tests were not run again on that commit.

10 Layout
=========

The whole unit (146,192 cells after synthesis on commit e7c21de) missed
setup and hold in its layout, so it is laid out as its parts, each as a run
of ``syn/units.mk``. The runs are given in the following table.

.. list-table:: Layout runs of lq_oq
   :header-rows: 1
   :widths: 16 16 26 42

   * - Run
     - Module
     - Parameters
     - RAM macros
   * - ``lq_oq_1g``
     - ``lq_oq_port``
     - ``PORT=0``, ``DEPTH=1024``
     - 12 ``fakeram7_256x34``, 8 ``fakeram7_256x32``
   * - ``lq_oq_10g``
     - ``lq_oq_port``
     - ``PORT=8``, ``DEPTH=2048``
     - 5 ``fakeram7_2048x39``
   * - ``lq_oq_host``
     - ``lq_oq_port``
     - ``PORT=10``, ``DEPTH=1024``
     - 16 ``fakeram7_256x34``, 8 ``fakeram7_256x32``
   * - ``lq_oq_regs``
     - ``lq_oq_regs``
     - none
     - none

Ports 0 to 7 differ only in the ``UNTAG`` bit of the enqueue record that
they read, so ``lq_oq_1g`` stands for all eight. ``lq_oq`` holds no logic
of its own. The die of ``lq_oq_regs`` is sized by its 6,150 pins rather
than by its cells, at 5 % utilisation. The results are given in section
10.3 of the design description.
