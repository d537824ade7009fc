====================
lq_buf as built
====================

1 Function
==========

lq_buf holds the shared packet buffer and everything that moves chunks in
and out of it: the 42-slot calendar, the packet, link, free chunk FIFO and
done-count RAMs, eleven write engines, eleven read engines, the discard
walker, admission with the dynamic threshold, the commit pipeline and the
unit's registers. Every RAM is single-ported and does at most one access per
cycle, and the calendar decides who uses each cycle.

The unit is split into these modules.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Contents
   * - ``lq_buf``
     - initialization, wiring of the modules below
   * - ``lq_buf_slot``
     - slot pipeline, written-up-to checks, packet and link RAMs, read return
       bus
   * - ``lq_buf_cal``
     - calendar counter and its two-slot look-ahead
   * - ``lq_buf_wreng``
     - per port: staging, held chunk numbers, frame queue, charge requests
   * - ``lq_buf_rdeng``
     - per port: frame request, chunk walk, read credit
   * - ``lq_buf_free``
     - free chunk FIFO, bump counter, done-count RAM, release
   * - ``lq_buf_walker``
     - commit-drop queue and the discard walker
   * - ``lq_buf_admit``
     - decision pipeline and descriptor accounting
   * - ``lq_buf_charge``
     - queue chunk charges, shared pool, threshold, partial packet discard
   * - ``lq_buf_commit``
     - commit arbitration, drop decision, policing request, enqueue
   * - ``lq_buf_regs``
     - register window, drop counters, BUF_LOW

2 Calendar and slot pipeline
============================

The calendar counter runs two slots ahead of the bus. Each slot s is
handled in four stages.

.. list-table:: Slot stages
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - s - 2
     - check
     - the read slot owner's next chunk is compared with every held chunk
       number and, for a 10G frame start, with every open frame's first chunk
   * - s - 1
     - grant
     - the owner is granted if it has work, otherwise the walker may take the
       slot; RAM commands are registered
   * - s
     - access
     - packet, link, FIFO and done-count RAMs are accessed
   * - s + 1
     - answer
     - read data on ``rd_data`` with ``rd_valid``, link and done count back,
       release decided, popped number back to its engine

The RAM accesses of one slot are fixed by its kind, as the next table shows.
Because a slot has one owner, the calendar alone makes bus ownership
exclusive. The walker only takes a slot that its owner leaves unused.

.. list-table:: RAM use per slot
   :header-rows: 1

   * - RAM
     - Write slot, chunk written
     - Read slot, chunk read
     - Slot taken by the walker
   * - packet 16,384 x 256
     - write chunk X
     - read chunk C
     - none
   * - link 16,384 x 14
     - write link of X (the engine's next held number)
     - read link of C
     - read link of C
   * - free FIFO 16,384 x 14
     - pop, when the engine holds fewer than two numbers
     - none
     - none
   * - done count 16,384 x 4
     - none
     - read done count of C when the copy count is above one
     - as read slot

A write slot can pop even when its engine writes nothing. Released chunks
and done-count write-backs wait in queues (section 5), which are written to
the free FIFO and the done-count RAM in any cycle that has no pop and no
done-count read respectively.

3 Write engines
===============

3.1 Staging and held numbers
----------------------------

Each engine packs 64-bit words into a two-chunk staging buffer and holds two
chunk numbers from the free FIFO. The filling chunk takes the held number
after the staged chunks. A word is accepted while a staging place and a
number for it exist (``rx_ready``). In its write slot the engine writes the
oldest full chunk with its link set to the other held number, then refills
from the free FIFO in the same slot. A chunk's link is therefore written in
the chunk's own slot, before any reader can reach it. The last chunk of a
frame needs no next number and is written even when the engine holds only
its own, so a frame never waits for a pop. Its link is not meaningful, and
readers never follow it because they count chunks.

When a new chunk finds no held number while the engine's last pop found the
free FIFO empty, the frame stops storing, is received to its end and is
dropped at commit with reason PPD. A frame therefore never holds its port
waiting for a free chunk. A pop that is only in flight makes the port wait
for at most two cycles instead.

After reset every engine takes two numbers within one calendar turn and keeps
two from then on, so the idle free count is 16,384 - 22 = 16,362.

3.2 Written-up-to marks
-----------------------

Every chunk of a frame that is not yet written is one of its engine's two
held numbers. Each engine therefore publishes its held numbers, and for each
full staged chunk the first chunk of its frame (the open marks). A read or
walker access is allowed only for a chunk that no engine holds. A 10G read
engine starts a frame only when no open mark names the frame's first chunk,
which means the whole frame is written. A 1G or host read engine checks each
chunk, so it starts as soon as chunk 0 is written and leaves a slot unused
when it reaches a chunk still staged. The checks are made two cycles before
the slot. Both sets only lose members that belong to frames, so an early
check can only leave a slot unused.

3.3 Frame queue and decisions
-----------------------------

An engine keeps a frame queue, four entries for ports 8 and 9 and two for
the others. An entry is taken at the first word and holds the end record
(first chunk, chunks, length, status, end instant) and the decision. The end
instant is used by the commit's order hold (section 9.1). Decisions arrive in
frame order and fill the oldest undecided entry. A decision that refuses the
frame (no admitted copy, or a header drop reason) while it is still arriving
stops storing: the chunks already full stay in the frame, the partial chunk
is abandoned and the rest of the frame is received and discarded. This is
early packet discard. A frame longer than 64 chunks stops storing in the same
way and is dropped as OVERSIZE. A frame that stops storing marks its newest
full chunk as its last, so that chunk is written without a next number and
the frame is complete for the walker even while the free FIFO is empty.

3.4 Charging
------------

A chunk is charged when it is full (closed), not when it is written. An
engine has one charge request outstanding at a time, served by
``lq_buf_charge``.

* Before its end, an admitted frame charges its closed chunks in batches.
* At the end of an admitted frame the rest (normally one or two chunks,
  including the unwritten ones) is charged with the partial packet discard
  check. All charging thus ends before commit.
* A frame that will be dropped (refused, or partially discarded) charges its
  remaining chunks to the shared pool alone, without a check, so they stay
  counted until the walker returns them.

A frame is ready for commit when it has ended, has its decision and its last
charge has been answered. The answer to the final charge of the head entry
makes it ready in the same cycle, so the commit pick can follow the answer
directly. The bring-up test checks that its first unicast frame, decided
before its last word, is enqueued 10 cycles after that word.

4 Read engines
==============

Each read engine holds one frame being read and one waiting request, so a
request is taken while the previous frame is still being read
(``rreq_ready`` is low only while the waiting place is full). It reads one
chunk per read slot while it has a credit, starting from ``LQ_RD_CREDITS``
after reset. ``rd_valid``, ``rd_port``, ``rd_data`` and ``rd_last`` appear in
the cycle after the read slot. Every chunk is released right after its read
and its queue (port, class of the request) is uncharged by one chunk.

5 Release and free FIFO
=======================

The free FIFO hands out the bump counter's numbers 0 to 16,383 first, then
numbers from its RAM, with the exception of section 5.1. A pop answers in the
cycle after the access. A release with a copy count of one pushes the chunk. A
release carries the number of copies it lets go, one for a reader and one or
more for the walker (section 6). A release of every copy at once pushes the
chunk without touching its done count. Any other release of a multicast chunk
reads the done count, adds the number of copies, and either writes the result
back or, when it reaches the copy count, pushes the chunk and writes zero.
Write-backs wait in a 16-entry queue and every done-count read is answered
from the newest queued write-back of the same chunk when there is one. A
queued write-back is drained only in a cycle without a done-count read, so no
read can miss one. Pushes wait in an eight-entry queue. A reader or the walker
is granted only while the push queue has three free places, which covers the
two releases already in flight. A reader of a multicast chunk also needs three
free places in the write-back queue. The walker releasing part of a multicast
chunk's copies needs the write-back queue to hold at most one entry. Otherwise
a walk in every idle slot would take each cycle in which the queue drains, and
1G readers of multicast frames would lose their slots and underrun. The queue
is sized for the calendar: when every reader takes a multicast chunk, its runs
of five read slots leave up to eleven write-backs waiting, and with eight
places a 1G reader at the start of a run lost its slot. A tag-removed frame
then missed chunk 1 for its fourth word.

5.1 Done-count sweep
--------------------

The done-count RAM is cleared in the background after reset, while frames
already pass. A sweep pointer starts at chunk 0 when reset is released and
writes zero to one done count in every cycle without a done-count read or
write-back, so the sweep has the lowest priority at the RAM's port. The
sweep ends when the pointer reaches 16,384. No other RAM content of the free
list is assumed, and the free list itself raises ``init_done`` in the first
cycle after reset.

The bump counter hands out a number only while the number is below the
sweep pointer. A pop that the counter cannot serve for this reason is served
from the FIFO's RAM when it holds a number, and otherwise is answered not ok,
as on an empty list. The write engine then drops the frame with reason PPD
(section 3.1). The pop is refused rather than held, because its answer comes
in a fixed cycle of the engine's write slot and the engine already handles a
refusal there.

Every done count that is read has been swept. A done count is read only at a
release, and a released chunk was popped. A popped chunk came either from the
counter, below the sweep pointer at the time of the pop, or from the FIFO,
which holds only released chunks. The sweep pointer only grows, so it never
writes a chunk that has been handed out, and a write-back is never
overwritten by the sweep. The checker (section 16) and the proof of the free
list assert this.

With unicast traffic the releases never touch the done counts, so the sweep
ends 16,384 cycles after reset release. The buffer's ``init_done`` follows
the drop counter sweep of section 10 and rises 352 cycles after release. The
counter then trails the sweep by more than 300 numbers and gains at most 21
per 42-cycle calendar turn, one per write slot, while the sweep gains one in
every cycle, so no pop is refused. A release that reads a done count takes
two cycles of the port, its read and its write-back. With such a
release in every read slot the sweep can stall. The counter then stops at the
sweep pointer, and until the sweep moves on only the swept numbers can be
handed out. ``LQ_BUF_FREE`` and the admission tests count the numbers not yet
swept as free.

6 Discard walker
================

The walker takes one frame at a time. Frames dropped at commit come first,
from a 16-entry commit-drop queue. Copies removed by their residence bound
come next, taken from ``disc_valid`` round-robin over the ports. A frame is
walked only after no open mark names its first chunk, so every chunk it reads
is written. In each slot that its owner leaves unused the walker reads the
link of its current chunk and releases the chunk by the rules of section 5.
The link arrives in the second cycle after the grant and is used as the next
chunk number in that same cycle, so the walker can be granted every second
cycle. A new frame is taken in the cycle of the last grant of the previous
one, and its first chunk can be granted two cycles later, after its
completion check. With the bus otherwise idle the walker therefore walks
one chunk every second cycle, also across frames.

A copy removed by residence releases each chunk with the frame's copy count
and uncharges its queue. In the cycle after the walker takes a removed copy,
it also takes every other port's offered copy with the same first chunk and
class, which can only be a copy of the same frame. The walk then releases
each chunk once for all of these copies and uncharges all their queues.
Copies of one frame that expire together, as they do on queues with equal
bounds and equal backlog, therefore cost one walk. Each port's discard list
is a stack in lq_oq, so the copies are offered together only while the ports'
lists hold the same frames in the same order, which removal at the same time
keeps. ``buf_tb_expiry_*`` checks both rates. A frame dropped at commit is released with a copy
count of one. Its first chunks, up to the frame's queue charge, uncharge every
admitted queue, and the rest return their pool charge.

Copies refused at commit for their queue maximum SDU go to the commit-drop
queue as one entry per frame. The entry carries the frame's copy count and
the number of refused copies, so the walk releases each chunk for all of
them at once, as a merged residence walk does, and uncharges their queues.
The enqueued copies keep the full copy count, so a chunk is pushed by
whichever of the readers and the walker releases it last.

The commit pipeline takes a frame only while the commit-drop queue has more
free places than there are frames in the commit pipeline, so a full queue
stalls commit and never loses a chain. Residence copies that the walker has
not taken stay on lq_oq's discard list with their descriptor still
allocated, so admission refuses new copies to that queue once its
descriptors run out.

7 Admission
===========

``hdr_valid`` is registered, the per-destination checks are made in the next
cycle and the decision reaches the engine three cycles after ``hdr_valid``.
For a frame without a header drop reason, each destination queue q (port x 8
+ class) is admitted when both hold:

* chunks: the queue has unused reserve (charged chunks below
  ``LQ_BUF_RES_CHUNK(q)``), or its shared occupancy is below
  T = 2^k x (S - U), with k = ``LQ_BUF_DT_SHIFT`` as a signed 4-bit value;
* descriptors: the queue has unused reserved descriptors, or the port's
  shared descriptors in use are below the port's unreserved descriptors.

S is 16,384 - 288 - the sum of reserved chunks. T is computed every cycle by
shifting S - U left by k or right by -k, and is 0 while S - U is not positive.
A descriptor is counted from admission until ``free_valid`` of its port and
class, or until commit drops the frame. An admitted copy takes a reserved
descriptor first and a shared one otherwise, and a returned descriptor goes
back to the shared count first. Refused copies are counted in
``LQ_BUF_COPY_DROP(p, 0)`` (threshold) or ``(p, 1)`` (descriptors). When no
copy is admitted the frame reason is DESC if the highest-numbered refused
port was refused for descriptors, THRESH otherwise. An empty destination set
without a reason gives NO_DEST.

8 Charging and partial packet discard
=====================================

Each queue keeps its unused reserve and its shared occupancy. A charge of n
chunks takes the unused reserve first and the rest as shared occupancy. U is
the sum of all shared occupancies plus the pool charges of frames to be
dropped. A release takes back shared occupancy first. The charge unit
serves one request every two cycles, ends of frames before batches, and
answers four cycles after the request. When the shared part of a frame's
charge is larger than S - U, nothing is charged and the frame is marked for
partial packet discard. It stops storing, is dropped at commit with reason
PPD and its admitted ports count ``LQ_BUF_COPY_DROP(p, 2)``. A charge without
a shared part is never refused, even while pool charges hold U above S, so a
queue that stays within its reserve never meets this check.

The 288 chunks held back from S cover chunks that belong to no queue yet (48 at most) and chunks charged unchecked to frames being dropped (234 at most). Per
engine these are at most its two held numbers plus the chunks written while
uncharged, that is before the decision or while a charge request waits. The
decision comes at most 46 cycles after a frame's first word (6 cycles for 22
bytes at 10G, 12 of header arbitration behind the other fast ports, 24 of the
header pipeline and 4 of admission), and a charge waits at most 27 cycles.

.. list-table:: Chunks charged to no queue
   :header-rows: 1

   * - Ports
     - Uncharged window
     - Bytes in the window
     - Chunks per port
     - Total
   * - 8, 9 (10G, 3.75 bytes a cycle)
     - 73 cycles
     - 274
     - 2 held + 8
     - 20
   * - 0 to 7 (1G, 0.375 bytes a cycle)
     - 158 cycles (131 to the decision)
     - 59
     - 2 held + 1
     - 24
   * - 10 (host, one write slot in 42 cycles)
     - 70 cycles
     - not limiting
     - 2 held + 2
     - 4
   * - all
     -
     -
     -
     - 48

So 48 chunks at most belong to no queue. Chunks of
a frame dropped at commit stay charged to its queues, and those of a refused
or partially discarded frame are charged to the pool, until the walker
returns each one to the free FIFO. A reserved queue therefore keeps its
reserve however much best-effort traffic fills the pool, with one limit that
section 14 states.

Software must change ``LQ_BUF_RES_CHUNK(q)`` and ``LQ_BUF_RES_DESC(q)`` only
while queue q holds nothing. A write moves the queue's unused reserve by the
difference and S with it.

9 Commit
========

A frame is picked when its engine's head entry is ready and not held for
order (section 9.1). Ports 8, 9 and 10 are served first, round-robin among
them, then ports 0 to 7 round-robin. A frame on the same meter as the frame
picked in the previous cycle waits one cycle. The pipeline takes one frame
per cycle. The reason so far (receive
status, truncated write, header reason, maximum SDU, that is a stored length
above a non-zero maximum SDU) is computed for every engine's head in
parallel with the arbitration.

The policing request is driven from the pick itself, not from a register,
because the flow meter reads its state RAM in the request cycle and answers
``LQ_PSFP_CM_LAT`` (4) cycles later. Two frames on one meter are therefore
requested at least two cycles apart, which the meter's write bypasses
cover. The table below gives the work done in each cycle of the pipeline.

.. list-table:: Commit pipeline
   :header-rows: 1

   * - Cycle after the pick
     - Work
   * - 0
     - ``pcm_valid`` for a frame with a filter or a meter that has no reason
       so far other than SDU or SGATE, with that reason in ``pcm_drop``
   * - 4
     - ``pcm_rsp_valid`` (``LQ_PSFP_CM_LAT`` after ``pcm_valid``), final
       reason
   * - 5
     - ``enq_valid``, ``learn_valid``, drop counting, commit-drop queue entry

In the cycle after the pick every port's maximum SDU for the frame's class
is taken from the flop table of ``lq_buf_regs`` and compared with the
frame's egress length on that port: the stored length, 4 more where the
port inserts a tag, 4 less where it removes one. The result is a mask of
copies over their limit, carried to the final stage.

The final reason is taken in this order: receive status (codes 1 to 6 as
given, 7 as RX_ABORT), a truncated write (OVERSIZE), the header reason,
SDU, METER, THRESH or DESC, PPD, and QUEUE_SDU when every admitted copy is
over its limit. A surviving frame is enqueued in one cycle to every admitted
port whose copy is within its limit, with ``COPIES`` equal to the number of
admitted ports. The refused copies return their reserved descriptors in the
same cycle, count in ``LQ_BUF_COPY_DROP(p, 3)`` and go to the commit-drop
queue. ``learn_valid`` is sent for every frame whose record had ``LEARN`` set
and whose receive status is OK, whatever else drops it. A dropped frame
counts one ``LQ_BUF_DROP(ingress, reason)``, returns its reserved
descriptors and, if it stored chunks, goes to the commit-drop queue.

9.1 Order hold
--------------

Frames whose last bytes arrive on different ports more than 24 cycles apart
must be appended in arrival order (interface specification, section 9.3).
An Ethernet frame can wait 30 cycles or more after its last byte for its
header decision, while a host frame decided before its last beat is ready
about 6 cycles after it, so the pick alone does not keep that order. Commit
therefore holds a head while a frame of another port that ended well before
it is still waiting.

When an engine takes a frame's last word, the entry records the frame's end
instant: the value of a free-running 10-bit cycle count (``end_clock_q``)
less the receive path delay of the port kind. The instant estimates the
cycle of the last byte at the pins, and for the host port the cycle of the
last accepted beat. The delays are the measured receive paths of the design
document, section 7, rounded to whole cycles, as the next table shows.

.. list-table:: Receive path delays
   :header-rows: 1

   * - Ports
     - Last byte to last word at the buffer, measured
     - Delay subtracted
   * - 0 to 7 (GMII)
     - 9.4 to 10.3 cycles
     - 10 (``LQ_RX_DELAY_1G``)
   * - 8, 9 (XGMII)
     - 10.4 to 11.4 cycles
     - 11 (``LQ_RX_DELAY_10G``)
   * - 10 (host)
     - 1 to 2 cycles
     - 1 (``LQ_RX_DELAY_HOST``)

A head is held while the head of another port has ended and its end instant
lies more than ``LQ_ORDER_HOLD`` (21) cycles before the head's own, the
difference taken modulo 1,024. Two estimates are off their true difference by
at most 1.6 cycles over the measured ranges, and the limit leaves 3 cycles
below the window of 24, so any two frames more than 24 cycles apart are held
in order. A frame reaches its engine at most about 12 cycles after its last
byte, so every frame that ended more than 24 cycles before a head is already
in its frame queue when the head is considered. Only heads are compared,
because the frames behind a head ended after it.

The compare is made on the heads of each cycle and registered
(``order_ok_q``), so the pick itself gains only one gate. The register has
two effects. A head picked in one cycle still holds other heads in the next.
The next head of the same engine is eligible no earlier than the second
cycle after that pick, because its compare starts when it becomes the head.
A head is never ready in the first cycle its end is seen, since its final
charge follows the end, so a frame that no earlier frame holds commits in
the same cycle as it would without the hold.

The hold follows the end instants, so the head that ended first is never
held and commits once it is ready, and the hold cannot deadlock. An entry is
marked old once its end instant lies 512 cycles behind the count. An old head
holds every head that is not old and is held by none, so no compare meets a
wrapped count. Dropped, truncated and aborted frames end and are picked like
any other frame and release the hold in the same way. A frame that has not
ended holds nothing.

10 Registers
============

The window implements every register of the map. Accesses are answered
four cycles after ``rb_req``, a drop counter read at most one cycle later. A write
to a read-only register is acknowledged and ignored. Any other offset,
and an offset not a multiple of 4, answers ``rb_err``.

.. list-table:: Registers
   :header-rows: 1

   * - Offset
     - Register
     - Notes
   * - 0x000
     - ``LQ_BUF_FREE``
     - free FIFO, push queue and never used numbers; 16,362 when idle
   * - 0x004
     - ``LQ_BUF_SHARED_USED``
     - U of section 8
   * - 0x008
     - ``LQ_BUF_DT_SHIFT``
     - k, reset 0
   * - 0x00C
     - ``LQ_BUF_LOW_MARK``
     - reset 256
   * - 0x100 + 4q
     - ``LQ_BUF_RES_CHUNK(q)``
     - q 0 to 87, reset 0
   * - 0x300 + 4q
     - ``LQ_BUF_RES_DESC(q)``
     - q 0 to 87, reset 0
   * - 0x500 + 4q
     - ``LQ_BUF_Q_CHUNKS(q)``
     - chunks charged to the queue
   * - 0x800 + 0x80p + 4r
     - ``LQ_BUF_DROP(p, r)``
     - p 0 to 10, r 0 to 18, 32-bit wrapping
   * - 0xE00 + 0x10p + 4k
     - ``LQ_BUF_COPY_DROP(p, k)``
     - p 0 to 10, k 0 to 2, 32-bit wrapping

The ingress drop counters live in a 352 x 32 RAM cleared at reset. Each drop
waits in a 16-entry queue for a three-cycle read-modify-write, so a counter
shows its drop within about 50 cycles. The copy counters are flops. BUF_LOW
pulses in ``irq_evt`` when the free count falls below ``LQ_BUF_LOW_MARK``.

11 Latencies
============

The latencies below were measured in the bring-up test or follow from the
pipeline.

.. list-table:: Latencies in core cycles
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - reset release
     - ``init_done``
     - 352
   * - reset release
     - end of the done-count sweep, unicast traffic
     - 16,384
   * - ``hdr_valid``
     - decision at the engine
     - 3
   * - charge request
     - answer
     - 4, plus 2 per request served before it
   * - last word, decision already made
     - ``enq_valid``
     - 10 (measured), more while other charges or commits wait
   * - commit pick
     - ``enq_valid``
     - 5
   * - commit pick
     - next head of the same engine eligible
     - 2
   * - read slot
     - ``rd_valid``
     - 1

12 Deviations from the architecture
===================================

* The written-up-to mark is kept as the set of held numbers and the open
  marks of section 3.2, which says the same thing per chunk and per frame.
* Multicast copies are charged per queue, so U counts a chunk once for every
  copy that holds it above its reserve, rather than once for the physical
  pool. This is conservative and needs no state per chunk.
* The reserve test at the decision is "charged below the reserve", because
  the frame's length is usually not known yet.
* Chunks are charged when full rather than when written.
* The free count reads 16,362 when idle, because the engines' 22 held
  numbers are not in the free FIFO.
* ``LQ_BUF_DROP(p, r)`` answers for every r from 0 to 18. Codes 0 and 16 to
  18 stay 0.
* ``pcm_valid`` is sent only for a frame with a filter or a meter whose
  reason so far is none, SDU or SGATE. A frame dropped for its receive status
  or an earlier header reason makes no policing request and is not counted
  by the stream filter.
* A frame that cannot get a chunk number is dropped with reason PPD, and one
  longer than 64 chunks with reason OVERSIZE. The reason list has no code for
  a truncated write.

13 Protocol rules
=================

The chunk life cycle logic was written from the architecture before the
protocol models had passed, and then checked against the rules of the buffer
protocol document (section 4 there). The next table gives how each rule is
built.

.. list-table:: Protocol rules in the RTL
   :header-rows: 1

   * - Rule
     - As built
   * - 1, link in the chunk's own slot, last chunk needs no next number
     - as stated (section 3.1)
   * - 2, unwritten chunks hold numbers at the last byte, else drop
     - a chunk is never filled without a number, so every unwritten chunk
       holds one. A frame that cannot get a number is dropped with reason
       PPD (the reason list has no code for a truncated write)
   * - 3, written-up-to mark per engine
     - held numbers and open marks (section 3.2). They need neither the
       ingress port, which the read request does not carry, nor a count.
       CE-1 is covered because chunk 0 is a held number until written
   * - 4, a commit drop hands the walker its written chunks only
     - the walker gets every full chunk of the frame and starts only after
       the last of them is written (section 6). The engine writes its staged
       chunks as usual, so no number stays behind
   * - 5, one commit-drop register per engine
     - one 16-entry commit-drop queue for all engines, served first. A full
       queue stalls commit
   * - 6, removed copy keeps its descriptor until the walker takes it
     - as stated; lq_oq frees it after ``disc_ready``
   * - 7, walker in idle read slots only
     - the walker also takes idle write slots. Write-backs wait in a queue
       that drains in any cycle without a done-count read, so the walker never
       meets a write-back in its slot
   * - 8, bypass of one pending write-back
     - every queued write-back is bypassed, the newest for the chunk winning
   * - 9, push in the next read slot, zero written back before any pop
     - pushes and write-backs drain through their queues. A chunk can be
       popped before its zero is in the RAM, and its next done-count read
       then takes the zero from the bypass
   * - 10, 11, head-removal arbiter
     - in lq_oq
   * - 12, held numbers subtracted from the shared pool
     - within the 288 chunks held back (section 8)

14 Limits and what is not built
===============================

* Pool charges of frames waiting for the walker are not checked, so U can
  exceed S. 22 frames in the commit-drop path (16 queued, one walked, five
  in the commit pipeline) and 26 settled in the frame queues hold at most
  234 such chunks, which the 288 chunks held back cover together with the
  48 that belong to no queue.
* The walker walks one frame at a time, one chunk every second cycle at
  most, and only in slots left unused. A release of part of a multicast
  frame's copies also needs a done-count read and a write-back, so two
  done-count RAM cycles per chunk limit it to the same rate. Copies of one
  frame that expire at different times are walked one by one. Both uplinks
  sending 65-byte frames to six ports need about 1.06 such walks a cycle, so
  if their copies did not expire together the backlog would grow on the
  discard lists for as long as the load lasted. While a backlog lasts, U and
  the queue charges include the chunks of removed copies not yet walked, as
  section 8.1 of the specification counts them.
* Two frames that have both waited more than 512 cycles after their ends are
  old (section 9.1) and may be committed in either order. Only a stall of
  commit can keep a frame that long, for example by a full commit-drop
  queue. No test reaches it.
* CSR access to the packet RAM in idle slots is not built (the map has no
  register for it).
* The done-count sweep has no share of the port of its own. Multicast
  releases in every read slot for about 16,000 cycles after reset could keep
  the usable free list at the swept numbers, and frames that find it empty
  are dropped with reason PPD although ``LQ_BUF_FREE`` shows room. No
  simulation test reaches this case. The proof of the free list includes
  the refused pop.

15 Bring-up tests
=================

The bring-up testbench (``dv/unit/buf/smoke_buf_tb.sv``) drives the unit's
ports directly, with the bound checker of section 16, and takes its expected
values from the frames it sends. Its default run sends a unicast frame, a
multicast frame of two copies, a frame with a bad FCS, a frame refused while
arriving, a 10G to 10G frame, a multicast frame with one copy removed by
residence and a multicast frame whose two copies are read in adjacent slots,
so that the second done-count read takes the first write-back from the
bypass, and two metered frames, of which the policing answer drops one. It
checks data, enqueue records, counters and the idle free count after each. With ``+load`` every port sends random frames (60 to 260
bytes, or ``+maxlen``), to one to three ports, one in eight with a bad FCS,
and one copy in six is discarded instead of read. With ``+pool`` a reserve of
16,000 chunks on an unused queue leaves a shared pool of 320 chunks and slow
readers (``+sinkdelay``) fill it, so frames are refused and partially
discarded. With ``+starve`` every queue reserves 1,000 chunks, far above the
allowed total, so the free FIFO runs empty and engines drop frames for want
of a number. With ``+reset`` the core reset is applied in mid-traffic, a
register is read in the first cycle after it, and the unit must come back
idle with its registers and counters at their reset values before a second
load runs. Every mode ends with the free count at 16,362, U at 0 and every
queue charge at 0.

.. list-table:: Runs
   :header-rows: 1

   * - Test
     - Arguments
     - Result
   * - ``buf_smoke_sim``
     - default
     - pass on both simulators
   * - none
     - ``+load``, seeds 63 to 66 and 101 to 108, on Verilator
     - pass
   * - ``buf_smoke_load_sim``
     - ``+load``
     - pass
   * - none
     - ``+load +frames=30 +maxlen=1518 +gap=0``
     - pass, 583 copies
   * - ``buf_smoke_pool_sim``
     - ``+load +pool +frames=20 +maxlen=1000 +gap=0 +sinkdelay=300``
     - pass on Verilator with seeds 65 and 111 to 113, about 100 partial
       discards each
   * - ``buf_smoke_starve_sim``
     - ``+load +starve +frames=100 +maxlen=1500 +gap=0 +sinkhold=600000``
     - pass on Verilator, free count reached 0, 282 partial discards
   * - ``buf_smoke_reset_sim``
     - ``+load +reset +frames=20``
     - pass on both simulators
   * - none, the simulator from a random start state of ``lq_buf``
     - default and ``+load``, seeds 7 to 11
     - pass

16 Checker
==========

``dv/checkers/lq_buf_chk.sv`` is bound into ``lq_buf`` and reaches into
``lq_buf_slot`` for the grant and access stages. It asserts the
interface rules at the unit's ports (header spacing, policing answer
latency and meter spacing, request and discard hold, read credit range) and
these invariants:

* free chunks plus held numbers plus chunks in frames equal 16,384, with
  chunks in frames counted by the checker from writes and pushes;
* free chunks plus chunks out of the free list equal 16,384, with chunks out
  of the list counted by the checker from pops and pushes
  (``a_free_plus_taken``);
* once no frame can own a chunk for eight cycles, every chunk out of the
  free list is a held number (``a_idle_none_taken``);
* one slot owner per cycle, and the write or read owner is the calendar's;
* no read or walker access to a chunk still held by a write engine;
* no 10G frame start while an open mark names the frame;
* no push of a chunk that is already free, and no pop of one that is not;
* no pop of a chunk at or above the done-count sweep pointer, the counter
  never ahead of the pointer, and no sweep write to a handed-out chunk
  (``a_pop_swept``, ``a_bump_behind_sweep``, ``a_sweep_not_held``);
* every enqueued copy has a reserved descriptor, and no port has more
  descriptors out than lq_oq holds;
* no drop counter increment is lost and the commit-drop queue never
  overflows;
* no head is committed while the head of another port ended more than
  ``LQ_ORDER_HOLD`` cycles before it, with the end instants kept by the
  checker from the frame ends at the receive ports on a count that does not
  wrap (``a_commit_order``).

The first invariant of the requirements (every chunk freed exactly once per
reference) is checked by the last two chunk rules. The unit keeps no count
of the chunks in frames, so the checker counts the owners a chunk can have
and takes the buffer as empty while all of these hold:

* no frame between its first word and its commit pick in any write engine,
  and no closed chunk staged;
* no frame in the commit pipeline;
* no enqueued copy that has not been read to its last chunk or taken by the
  walker from ``disc_valid``;
* the commit-drop queue is empty and the walker has no frame.

A chunk that is never freed then shows at the first empty buffer, in every
testbench that contains ``lq_buf``, whatever the test checks at its end. At
the end of a run the checker prints how many cycles it checked with the
buffer empty, because a run that never empties the buffer does not exercise
the rule.

The empty-buffer rule waits for the walker, so it cannot see chunks that
the walker returns late. A second rule bounds that time
(``a_drop_free_bound``). The buffer is quiet while no frame is between its
first word and its commit, none is in the commit pipeline and no enqueued
copy is still unread or untaken by the walker. Only the commit-drop queue
and the walker can then own chunks, at most 17 frames of 64 chunks. These
are walked at two cycles a chunk, 2,176 cycles in all, and the first chunk
of the last frame is written within its port's next two write slots (84
cycles). After 2,400 quiet cycles every chunk out of the free list must be
a held number again, with the commit-drop queue empty and the walker idle.
The checker prints how many quiet periods began with chunks on the drop
path and the longest time such a path took to empty, because only those
periods exercise the rule.

17 Synthesis
============

Synthesis of ``lq_buf`` alone (``make synth-unit UNIT=lq_buf``) at the slow
corner (RVT, SS libraries) with the 3,000 ps core clock of the top-level
constraints and the RAMs built from fakeram7 macros gives the figures of the
table below, on commit 36fc9bd and before it. The constraints name the
ports of ``lq_top``, so only paths between the unit's own registers are
timed. Slacks are in ps, by static timing of the netlist before buffering.

.. list-table:: Unit synthesis (``make synth-unit UNIT=lq_buf``)
   :header-rows: 1

   * - Tree
     - Cells
     - Flops
     - Worst slack
     - Worst register
     - Layout estimate
   * - 32739c2
     - 137,559
     - 27,992
     - -23.4
     - ``u_charge.room_q``
     - met by 73
   * - 36fc9bd
     - 150,534
     - 28,038
     - 298.7
     - ``u_charge.pool_left_q``
     - met by 35

On the older tree the partial packet discard check picked the operand of the
15-bit adder of every queue's room and shared count. The counts are now
formed with and without the charge and the check picks the result, which
costs about 13,000 cells. The shared count reached 337.5 ps and the room
446.3 ps. The layout synthesis of the unit (``make pnr-synth-lq_buf``),
which times the ports with the unit constraints, gave a worst slack of 86.0
ps on the same tree, on the walker's ``disc_valid`` to ``disc_ready``,
against -155.1 ps from ``free_class`` to ``u_admit.dused_q`` on commit
04aba96. The order hold of section 9.1 accounts for about 3,900 cells and
307 flops. No latch, loop or multiple driver is reported. With the two-level
read mux of section 17.1 (commit 36a5307) the unit synthesis gives a worst
slack of 304.6 ps and the layout synthesis 106.0 ps, at ``pcm_filter[6]``.
``make synth`` of the whole switch on commit 892f3b2 meets the core clock in
both builds (design description, section 9.3).

17.1 Layout
-----------

The packet RAM is 64 ``fakeram7_256x256`` macros, each with its 256 read
and 256 write data pins on M4 along one 84 um edge. Its read mux is built
in two levels (``lq_ram_1p`` parameter ``MUX_GROUP``, 8 here): each group
of eight consecutive rows is selected first, and the eight group results
are then selected by the upper row bits. The group results are kept nets,
so synthesis does not merge the levels. The read data still leaves the
unit in the cycle after the access.

The floorplan (``syn/lq_buf_macros.tcl``) sets the macros in columns, as
in the table below, from left to right. Every column has a channel on its
pin side. The drop counter RAM lies at the top of the band. The clock pin
is at the middle of the bottom edge (``syn/lq_buf_pins.tcl``), and the
other pins are placed on the top and bottom edges only.

.. list-table:: Columns of the lq_buf floorplan
   :header-rows: 1

   * - Columns
     - Macros
     - Pin side
     - Channel (um)
   * - 3
     - ``fakeram7_2048x39`` of the free FIFO, link and done-count RAMs,
       four to a column
     - right
     - 10
   * - 4
     - ``fakeram7_256x256``, one read mux group of eight rows to a column
     - right
     - 22
   * - band
     - standard cells, about 83 um wide
     - 
     - 
   * - 4
     - ``fakeram7_256x256``, one read mux group to a column
     - left
     - 22
   * - 3
     - ``fakeram7_2048x39``
     - left
     - 10

``make pnr-lq_buf`` on commit 029e15a routed this floorplan with no DRC
violation and a wire on every one of its 280,487 signal nets, and the
routed netlist was proved equal to the RTL with the control rule on. The
run took 29.1 minutes with three router threads. It ran on the same
RTL, constraints and layout settings before the branch was moved onto the
newer tree, which changed no file of ``lq_buf``. Timing misses, as the
table below gives, with slacks in ps after extraction. The clock tree
reaches the registers and macros after 650 to 670 ps at WC, on a core of
717 um, and the port delays count from the ideal clock edge.

.. list-table:: Layout of lq_buf on commit 029e15a (``make pnr-lq_buf``)
   :header-rows: 1

   * - Check
     - Worst slack
     - Failing endpoints
     - Worst path
   * - setup WC
     - -331.8
     - 543
     - ``rst_n`` to ``pend_ccnt_q`` of a read engine, through two chains
       of hold buffers
   * - hold WC
     - 8.3
     - 0
     - 
   * - setup BC
     - 267.2
     - 0
     - 
   * - hold BC
     - -13.3
     - 1
     - ``stage_data_q`` of a write engine, register to register

The setup misses at WC fall in three groups: all 256 bits of ``rd_data``
(down to -231.1 ps), from a packet macro through both mux levels to the pin,
the policing request ``pcm_*``, ``disc_ready`` and ``irq_evt`` (down to
-110.2 ps), and 250 registers of the read and write engines and the walker
that take inputs or ``rst_n`` behind the hold buffers (down to -331.8 ps).
The first two start at a register or macro that sees the clock 670 ps late,
and the third carries hold delay for that latency at BC, which costs about
twice as much at WC.

18 Flood of one port
====================

Seven 1G ports that send at line rate to one 1G port at k = -4 keep that
port's class 0 queue at its threshold, so most frames are refused while they
arrive and their first chunks go to the walker. ``top_load_corner_long_sim``
(``make test-long``, 400 us) runs this case on the whole switch and fails its
end check, which read ``LQ_BUF_FREE`` at 16,314 while port 7 still held two
queued frames with 35 charged chunks. 100 us later the count read 16,362. A
second run, with the frames sent by port 7 printed, showed 190 frames sent at
that read and five more until 716.7 us, 14 us after it. No chunk was lost,
and the bound checker of section 16 then checked 32,949 cycles with the
buffer empty and found every chunk back. Every frame of that test has one
copy, which leaves the done counts and their write-back queue out of it. The
end check waits only for the frames that the reference model expects for
sure, not for an empty buffer.

On the tree with the done-count sweep the same test passes. A run with a
probe bound into ``lq_buf``, outside the committed file lists, printed the
free count, U, the commit-drop queue, the walker and the checker's owner
counts every 1,000 cycles and at every change of the free count after
140,000 cycles. The last sample with a commit drop queued or walked was at
422.8 us, and the last frame was received at 432.6 us. In every later
sample the chunks out of the free list were U, the 22 held numbers and at
most one chunk being read. When the quiet wait of the test ended at 635.4
us, port 7 had sent 180 frames and still had 172 chunks charged. It sent
them at the 1G line rate, about four chunks a microsecond, until the free
count reached 16,362 at 681.7 us, and the end check read it idle at 701.0
us. No chunk of a dropped frame was held. The failed end checks above
are explained in the same way, although they were not run again. The
quiet wait ends when the frames that the model expects for sure have left,
while port 7 still sends the class 0 frames it leaves free, and the free
count is polled for 4,000 cycles before and after the register comparison.
The charges are then read up to five times, 1,000 cycles apart, and only
the last attempt is reported, so a charge of the frames still on port 7 at
the last poll of the free count can read 0 there.

``buf_tb_flood_sim`` (``make test``) run the case on
the unit for 120,000 cycles, with a copy of one frame in four also sent to the
host port, and hold ports 7 and 10 for the second half while the uplinks send
long frames to both, so that refused 10G frames leave several chunks to the
walker. The run must end with the idle free count, U at 0 and every queue
charge at 0, and the bound checker's empty-buffer rule of section 16 is
checked after the drain. Both pass, with 442 and 464 THRESH drops and no lost
class 7 frame. A fault planted in a copy of the walker, which ends every
walk one chunk early, failed ``buf_tb_flood_sim`` through the free count and
through ``a_idle_none_taken``.
