.. ============================================================================
.. buffer_protocol.rst : chunk and descriptor protocol, Murphi model results
.. ============================================================================

===============================
Shared Buffer Memory Protocol
===============================

1 Protocol
==========

A frame is stored as a chain of 32-byte chunks. A write engine holds the
numbers of the next chunks it will write, pops them from the free chunk FIFO
and writes each chunk together with its link to the following number. At the
frame's last byte every unwritten chunk already holds a number, so commit can
enqueue one descriptor per copy before the tail is written. Readers and the
discard walker release every chunk once per copy. The release that brings the
done count up to the copy count pushes the chunk back to the free FIFO. Heads
leave a queue either by dequeue or by residence removal, both through one
head-removal arbiter per queue. A removed copy waits on its port's discard
list, with its descriptor still allocated, until the discard walker takes it.

The protocol is checked by two Murphi models in ``model/``. ``make model``
builds both with rumur, compiles them with ``cc -O2 -mcx16`` and runs them. A
run fails on any reported error or if it does not finish within five minutes.

2 Message model
===============

2.1 Scope
---------

``model/lq_buf_msg.m`` treats each operation as one atomic message, enabled
only in the states in which the protocol sends it. A message that reaches a
state which cannot take it (a release of a chunk without a reference, a push
of a chunk still referenced, a read of an unwritten chunk) fails an assertion
in its rule, and a state that breaks ownership fails an invariant. Its size is
given in the following table.

=====================  =====  ==================================================
Parameter              Value  Note
=====================  =====  ==================================================
Ports                  2      each with one queue, a read engine, a discard list
Chunks                 4      symmetric (scalarset)
Descriptors per port   2      reserved at admission, freed after read or walk
Frame length           1..2   chunks
Copies                 1..2   unicast to either port or multicast to both
Write engines sending  1      port 0, see 2.3
=====================  =====  ==================================================

The messages are listed in the following table.

=========================  ====================================================
Message                    Effect
=========================  ====================================================
allocate                   pop a free number into the engine's held pair
frame start                admission, one descriptor reserved per destination
write chunk                chunk data, and its link to the engine's next held
                           number unless it is the last chunk
commit enqueue             last byte and commit, descriptors enqueued with the
                           copy count, written-up-to mark armed
commit drop                written chunks to the engine's drop register
select head, deselect      lq_tsel takes or releases the selection lock
dequeue                    names the locked descriptor, refused if the head
                           changed
residence drop             unlocked head to the port's discard list
read chunk                 mark check, data and link read, release
walker takes commit drop   drop register into the walker
walker takes removed copy  discard list head into the walker, descriptor freed
walker merges copy         another port's discard list head of the same frame
                           joins the walk before its first release, descriptor
                           freed
walker step                mark check, link read, one release per walked copy
=========================  ====================================================

2.2 Checks
----------

The checks and where they sit are given in the following table.

===========================================  =================================
Check                                        Kind
===========================================  =================================
free plus held equals total                  invariant
one reference per copy (exactly once)        invariant, and assertion at every
                                             release
done count zero on a free chunk              invariant
selected head stays at the head              invariant
read or walk of an unwritten or freed chunk  assertion
read or walk follows a wrong link            assertion
link followed before it was written          assertion
queue releases in enqueue order              assertion at every head removal
more copies merged than the frame has        assertion at every merge
deadlock (no rule changes the state)         rumur deadlock detection
===========================================  =================================

2.3 Left out
------------

Only port 0 starts frames, because two sending engines gave more than five
minutes of run time. Contention between two write engines for free numbers
and the order of commits from two ports into one queue are therefore not
covered. Numbers are popped only for the frame being received, so the two
spare numbers that a write engine keeps between frames are not modelled (they
are inert for ownership). The free FIFO is a set, so any free chunk can be
popped, which covers every FIFO order. Commit latency is zero, so tail writes
between the last byte and commit appear as writes after commit. Calendar slots
are not modelled here. Admission accounting and the dynamic threshold are not
modelled. Deadlock is checked, but only a global one is found, because new
frames can nearly always start. A reader or walker that starves while other
rules still fire is not caught. Drain from every state (a liveness property)
would catch it, but its proof had not finished after several minutes and was
dropped.

3 Pipeline model
================

3.1 Scope
---------

``model/lq_buf_pipe.m`` advances one core cycle per rule on a four-slot
calendar: write slot of port 0, read slot of port 0, write slot of port 1,
read slot of port 1. Its size is given in the following table.

=====================  =====  ==================================================
Parameter              Value  Note
=====================  =====  ==================================================
Ports                  2      one queue, read engine and discard list each
Chunks                 3      see 3.5
Descriptors per port   2
Frame length           1      chunk
Copies                 1..2
Writers                1      port 0
=====================  =====  ==================================================

3.2 Done-count and free FIFO pipeline
-------------------------------------

Every RAM is accessed at most once per slot. The stages of one release are
given in the following table, for a release issued in read slot t.

==============  ===============  ===========================================
Cycle           Slot             Action
==============  ===============  ===========================================
t               read             done-count RAM read of chunk C (readers
                                 first, the walker in an idle read slot)
t + 1           write            count from the RAM, replaced by the pending
                                 write-back if it names C; new count or push
                                 decided and registered
t + 2           read             free FIFO push of C, if decided
t + 3           write            done-count write-back (multicast only)
==============  ===============  ===========================================

Within one write slot the order is: stage t + 1 of the previous read slot's
release, then the RAM write of the pending write-back, then the chunk write
and commit, then the pop that refills the held number.

3.3 Head-removal arbiter
------------------------

Each cycle and each queue, in this order: a dequeue that names the locked
head removes it and clears the lock (a dequeue naming another descriptor is
refused and also clears the lock). A select locks the current head in its own
cycle. A residence removal takes the head only if last cycle's comparison
flagged this same descriptor and it is not locked. At the end of the cycle the
head is compared with its bound, and the result is registered together with
the head's descriptor number.

3.4 Checks
----------

The pipeline model checks free plus held equals total (free FIFO entries,
chunks not yet handed out by the bump counter, held numbers, a pending push
and referenced chunks), one reference per copy, a done count of zero on every
free chunk, and that a locked head stays at the head. Each release asserts that
the count it uses, after the bypass, equals the number of copies already
released, and that the chunk is pushed exactly when its last reference goes.
A residence removal asserts that the head it takes has passed its bound.
Because a cycle always advances the calendar, rumur's deadlock detection
cannot fire in this model.

3.5 Left out
------------

The model ran past five minutes at four chunks and two writers, so it runs at
three chunks with one writer (port 0) and one-chunk frames. Three chunks still
let a release in stage 2, a pending write-back and a pending push name
different chunks. Links, the written-up-to mark and commit drops are covered
by the message model only. The free FIFO is an ordered list, so its RAM
pointers are not modelled. Only one lq_tsel request is made per cycle, on
either port. Descriptor RAM prefetch is not modelled, so the head is always
available.

4 Rules for the RTL
===================

The following decisions were taken while modelling and must be kept in the
RTL.

#. A chunk's link is written in the chunk's own write slot to the engine's
   next held number. The last chunk of a frame does not need a next number,
   so a frame never waits for a pop to finish.
#. At the last byte the engine must hold a number for every unwritten chunk,
   else the frame is dropped at commit (truncated).
#. The written-up-to mark is (first chunk number, chunks written) per write
   engine. It is armed at the latest when the frame ends, with the number of
   chunk 0 even if chunk 0 is not written yet, and it is cleared when the last
   chunk is written or the frame is dropped. A reader or the walker compares
   the descriptor's ingress port and first chunk with it.
#. A frame dropped at commit hands the walker only its written chunks. The
   numbers of its unwritten chunks stay held by the engine.
#. Each write engine has a one-entry commit-drop register. The walker serves
   these before any discard list, and an engine whose register is full holds
   its next commit drop.
#. A residence-removed copy keeps its descriptor, on its port's discard list,
   until the walker accepts it. The walker copies first chunk, count, copy
   count and ingress port, and the descriptor is freed on that acceptance.
   Admission therefore sees removed copies as occupied descriptors, which
   bounds the walker's backlog (DR-13 of the design review). Before its
   first release the walker may accept other ports' removed copies of the
   same frame and then releases each chunk once per accepted copy.
#. The walker uses idle read slots only, because the done-count RAM is busy
   with write-backs in write slots.
#. The done-count bypass covers exactly one pending write-back, the one
   written in the same write slot in which the later read's count arrives.
   Any other write-back is in the RAM before the next read.
#. A push decided in a write slot is done in the next read slot, and the
   write-back of the count to zero goes in the next write slot, before any
   pop in that slot.
#. The residence comparison is registered with the descriptor number it was
   made for. A removal is taken only if that number is still the head, and
   never in a cycle in which a dequeue has removed the head.
#. A select request locks the head in its own cycle and wins over a residence
   removal of that head in the same cycle.
#. Write engines hold two uncharged numbers each (22 chunks in all). They
   must be subtracted from the shared pool size so that they never eat into
   reserved space. This is not modelled.

5 Results
=========

Runs of ``make model`` (two verifier threads each) gave the following
results.

==============  =========  ===========  ========  ======
Model           States     Rules fired  Time (s)  Result
==============  =========  ===========  ========  ======
lq_buf_msg      1,759,156  8,260,185    802       pass
lq_buf_pipe       417,374  8,648,349    129       pass
==============  =========  ===========  ========  ======

The message model was last run with the merged walk of removed copies, on a
machine with a load average of about 45 on eight cores and with
``MODEL_LIMIT=1500``, which is why it took 802 s. Before that rule was added
it had 1,255,596 states and took 134 s on an idle machine, so on an idle
machine it is expected to stay within the 300-second limit. The pipeline
model was not changed and was not run again. The times vary with machine
load, so a run near the limit should be taken as a sign that the model has
grown.

6 Planted faults
================

Each check was shown to fail by planting a fault in a copy of a model. The
faults and the check that caught each are given in the following table.

=====  ===========  ========================================  ==========================================  ========
Fault  Model        Planted fault                             Check that failed                           States
=====  ===========  ========================================  ==========================================  ========
F1     lq_buf_msg   no selection lock on residence drop       selected head stays at the head             58
F2     lq_buf_msg   F1, no dequeue name check, and the lock   none, stopped after 680,000 states (see     n/a
                    invariant removed                         below)
F3     lq_buf_msg   link of chunk i written in the slot of    link followed before it was written         807
                    chunk i + 1
F4     lq_buf_msg   done count not cleared at the push        chunk pushed with a nonzero done count      2,438
F5     lq_buf_msg   walker ignores the written-up-to mark     walker touches an unwritten or freed chunk  136
F6     lq_buf_msg   enqueue at the head of the queue          queue does not release in enqueue order     496
F7     lq_buf_msg   descriptor freed at residence drop        one reference per copy                      49
F8     lq_buf_msg   mark armed at chunk 0 write (CE-1)        read of an unwritten or freed chunk         136
F9     lq_buf_msg   pop leaves the chunk in the free FIFO     free plus held equals total                 7
F10    lq_buf_msg   walker merges a copy without comparing    more copies merged than the frame has       5,925
                    its first chunk
F10b   lq_buf_msg   F10, and that assertion removed           one reference per copy                      5,936
P1     lq_buf_pipe  done-count bypass removed                 done count read stale                       2,531
P1b    lq_buf_pipe  P1, and that assertion removed            chunk pushed while referenced, or never     2,531
                                                              pushed
P2     lq_buf_pipe  no selection lock in the arbiter          locked head stays at the head               87
P3     lq_buf_pipe  residence flag used without its           none, full run of 475,682 states (see       n/a
                    descriptor number                         below)
P4     lq_buf_pipe  pop leaves the entry in the free FIFO     free plus held equals total                 5,909
P5     lq_buf_pipe  done-count write-back dropped             done count read stale                       19,227
=====  ===========  ========================================  ==========================================  ========

F2 is not caught because the message model has no fit check. Without the
lock and the name check a dequeue takes whatever is at the head, which keeps
ownership intact but sends a frame that lq_tsel never checked against its
gate. That part of DR-4 of the design review must be covered by the directed tests
DT-8 and DT-9. P3 is not caught because at a one-cycle comparison the
registered result always names the head of the next cycle, unless a dequeue
changed it, and a dequeue already blocks a removal in its own cycle. The
descriptor number on the registered result only matters if the comparison
takes more than one cycle, and rule 10 keeps it for that case. The invariant
"done count zero on a free chunk" was not seen to fail on its own, because
the stale-read assertion fires first in every fault tried.

7 Counterexamples
=================

One counterexample was found in the protocol as first written. The
other errors seen while building the models were reads of undefined model
fields and are not listed.

CE-1, read of an unwritten chunk 0. The first version armed the
written-up-to mark at the write of chunk 0. A one-chunk frame whose last byte
and commit came before its chunk 0 write slot was enqueued with no mark armed,
so the reader took the frame as completely written and read chunk 0 before it
was written. The trace, less one unrelated step, was: allocate, frame start (one chunk, unicast), commit
enqueue, select head, dequeue, read chunk. The fix is rule 3 of section 4: the
mark is armed at the frame's end with the number of chunk 0 and a count of
zero, and the reader waits until the count passes the chunk it wants.

8 Directed tests
================

Each counterexample and each modelling rule above becomes a directed test of
the RTL. The tests are given in the following table.

=====  ===========================================  ===========================================
Test   Stimulus                                     Expected result
=====  ===========================================  ===========================================
DT-1   CE-1. A host frame of 20 to 32 bytes to a    The read slot stays unused until chunk 0 is
       1G port, with the port's read slot placed    written. Egress payload and FCS are
       between commit and the host write slot       correct, the mark assertion holds.
       that writes chunk 0.
DT-2   A 33 to 64-byte frame from a 1G port to a    The link of chunk 0 is written in chunk 0's
       1G port, reader as early as possible.        own slot, the egress payload is correct,
                                                    and the free count returns to its idle value.
DT-3   A two-chunk 1G frame with an FCS error,      The walker releases chunk 0 only. The number
       dropped at commit with chunk 1 unwritten.    meant for chunk 1 stays held and is used by
                                                    the port's next frame. The free count
                                                    returns to its idle value.
DT-4   Commit drops on two ports while a discard    Both commit drops are walked before any
       list holds a removed copy.                   removed copy. Every chunk is freed once.
DT-5   Multicast frames to two ports. All copies    Each removed copy's descriptor stays
       on one port pass their residence bound       allocated until the walker accepts it, and
       while the walker is busy.                    admission to that port counts it as used.
                                                    No chunk is freed before its last copy.
DT-6   A one-chunk multicast frame to two ports     The second release sees the count of the
       whose read slots follow each other, so the   first through the bypass. The chunk is
       second done-count read comes before the      pushed exactly once, after the second
       first write-back.                            release, and its count is written back to 0.
DT-7   A queue with heads H1 and H2, H1 past its    H2 is not removed in the cycle after the
       bound. H1 is dequeued in the cycle in which  dequeue. H2 is removed only after its own
       its comparison is registered.                comparison, and only if it has expired.
DT-8   lq_tsel selects H in the cycle in which H's  H is locked, dequeued and transmitted. No
       residence comparison fires.                  residence drop is counted, no dequeue is
                                                    refused.
DT-9   H is selected and locked, passes its bound,  H is not removed while locked. It is removed
       then lq_tsel deselects it (gate closes).     in the cycle after the lock is released.
DT-10  A frame whose last byte arrives while the    The frame is dropped at commit as truncated,
       free FIFO is empty and its engine holds      with one drop counted. No other frame is
       fewer numbers than unwritten chunks.         affected.
=====  ===========================================  ===========================================
