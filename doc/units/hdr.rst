=====================================================
Header pipeline (lq_parse, lq_fwd, lq_psfp)
=====================================================

1 Design
========

Every frame gets exactly one header record. Each port's capture copies the
first bytes of a frame as the words fly past on the receive stream and queues
them in a small header FIFO. One arbiter hands the shared classifier one
header every fourth cycle. The record then passes lq_fwd (VLAN, MAC table,
destination set) and lq_psfp (stream filter) on its way to admission in
lq_buf. Records of one port leave in frame order. There is no back-pressure
anywhere on the path.

Each unit keeps its own free-running slot phase (0 to 3), started by the core
reset, so the phases of the three units are equal at all times. Every table
is one single-port RAM whose cycles are shared out by phase, which is what
makes the order of reads and writes on a table fixed and known.

The latencies are listed below.

=================================================  ======================================
Step                                               Cycles
=================================================  ======================================
arbitration (parse phase 0) to ``hdr_valid``       exactly 6, ``hdr_valid`` in phase 2
``in_valid`` to ``out_valid`` in lq_fwd            6 to 9, 7 behind lq_parse
``in_valid`` to ``out_valid`` in lq_psfp           exactly 3, in both builds
arbitration to the lq_psfp record                  16 in the top level
``cm_valid`` to ``cm_rsp_valid``                   exactly ``LQ_PSFP_CM_LAT`` (4)
=================================================  ======================================

MAC addresses are held with the first byte on the wire in bits [47:40], so the
I/G bit is bit 40. ``LQ_MACT_KEY0`` and ``LQ_STR_KEY0`` carry bits [31:0] and
the low half of ``KEY1`` carries bits [47:32]. The record fields DA and SA use
the same order.

2 Parser (lq_parse)
===================

2.1 Capture
-----------

A capture keeps bytes 0 to 23 of the frame and, for PTP frames, the sequence
id. Bytes past the frame end read as zero. It pushes one entry per frame into
its header FIFO, in the cycle of the first of these words:

* the word holding bytes 16 to 23 (word 2), when the frame is not PTP,
* the word holding bytes 48 to 55 (word 6), when it is PTP,
* the last word of the frame, if neither came first.

The FIFO holds 2 entries on the 1G ports and 4 on the 10G and host ports. The
capture accepts one word per cycle on every port at once. The FIFO cannot
overflow. A frame takes an entry of its write engine's frame queue (2 entries
on the 1G and host ports, 4 on the 10G ports) at its first word, and the entry
is freed at commit, after the frame's header has left the FIFO.

2.2 Arbiter
-----------

In phase 0 the arbiter takes one header. Ports 8, 9 and 10 go first, round
robin among themselves. After a host header the host waits for the next 1G
header while any 1G header waits, because the host port can deliver short
frames far faster than the pipeline takes them. When none of ports 8 to 10
waits, the 1G ports are served round robin.

The pipeline serves 0.25 headers per cycle. Minimum-size frames at line rate
on every port load it to about 0.14 headers per cycle. Runts load it more,
but the MAC drops a runt of 36 bytes or fewer itself, so a 10G port delivers
at most one header per 15.2 cycles and a 1G port one per 152 cycles at line
rate (37-byte runts with the 8-byte preamble and 12-byte gap), 0.184 headers
per cycle for the ten Ethernet ports. The 1G ports then need 0.053 and get at
least half of the 0.118 left by the 10G ports, whatever the host sends. A
header that waits holds its frame's words back in the receive FIFO of its
port, which does not overflow at these rates (``top_runt_flood_sim``).

2.3 Classification
------------------

The rules below decide every parse field. L is the frame length in bytes
(counted up to 63), and b[i] is byte i of the frame, zero past the end.

1. The outer tag is present when L >= 14 and {b[12], b[13]} is 0x8100 or
   ``LQ_PARSE_STAG_TPID``. The inner tag is present when the outer one is,
   L >= 18 and {b[16], b[17]} is 0x8100. ``NTAGS`` (n) counts them, so an
   S-tag followed by a second S-tag counts as one tag.
2. ``ETYPE`` is {b[12+4n], b[13+4n]}.
3. ``SHORT`` is set when L < 14 + 4n, or when ``ETYPE`` equals
   ``LQ_PARSE_PTP_ETYPE`` and L < 46 + 4n.
4. ``PTP`` is set when ``ETYPE`` equals ``LQ_PARSE_PTP_ETYPE`` and ``SHORT``
   is clear. ``PTPMSG`` is b[14+4n] bits [3:0] and ``PTPSEQ`` is
   {b[44+4n], b[45+4n]}. Both are defined only when ``PTP`` is set.
5. ``VID`` is the outer tag's VID, or the port's PVID when the frame is
   untagged or the outer VID is 0. ``PCP`` is the outer tag's PCP, or the
   port's default PCP when untagged. ``DEI`` is the outer tag's DEI, else 0.
6. ``CLASS`` is ``LQ_PARSE_PCP_MAP`` of the port at ``PCP``.
7. A host frame (port 10) whose ``rx_meta[15]`` is set is ``DIRECT``. Its
   ``CLASS`` is ``rx_meta[12:10]`` and its ``DMASK`` is ``rx_meta[9:0]`` (bit
   10 clear). Every other record has ``DMASK`` zero.
8. ``STAMP`` is ``rx_stamp`` of the frame's first word.

A frame that leaves ``SHORT`` set still gets its record with the fields above
taken from the zero-filled bytes. Fields of the later stages are zero.

2.4 Timestamp records
---------------------

For every record with ``PTP`` set from ports 0 to 9, ``ts_valid`` pulses in
the cycle of ``hdr_valid`` with the port, message type, sequence id and stamp
of that record. Host frames give no timestamp record.

2.5 Stream identification
-------------------------

The stream table has 256 sets of four ways. A way holds a valid flag, the key
{source flag, VID, MAC} and an 8-bit handle, and the set is
``lq_str_hash(MAC, VID, source)``. Each header is looked up by {0, ``VID``,
DA}, and on a miss by {1, ``VID``, SA}, with the classified ``VID``. A hit sets
``STRV`` and ``STRH``. Direct frames are looked up like any other.

The RAM port is shared out as follows.

=======  ===============================================================
Phase    Access
=======  ===============================================================
0        table operation: read of the set, or the write three cycles later
1        free
2        DA read of the header arbitrated in the same slot
3        SA read of that header
=======  ===============================================================

An operation reads its set in phase 0, decides in phase 2 and writes in the
next phase 0, so it takes 5 to 8 cycles and a lookup never waits. A header
read in phase 2 or 3 sees every operation written before it. Operations
follow the table operations of section 3.5 without flush. An insert with the
key present only changes the handle. A code other than insert, delete,
lookup or read completes at once with ``failed``. A write to ``LQ_STR_CMD``
while an operation runs is ignored. Lookup returns the handle in
``LQ_STR_DATA``, and read by index (set x 4 + way) returns the key in
``LQ_STR_KEY0``/``KEY1`` and the handle in ``LQ_STR_DATA``, with ``ok`` equal
to the way's valid flag.

2.6 Registers
-------------

The unit answers every register access in the cycle after ``rb_req``. The
window is listed below. Offsets not listed answer ``rb_err``.

====================  ===================================================
Offset                Register
====================  ===================================================
0x10 x p              ``LQ_PARSE_CFG`` of port p (0 to 10)
0x10 x p + 4          ``LQ_PARSE_PCP_MAP`` of port p
0x100, 0x104          ``LQ_PARSE_PTP_ETYPE``, ``LQ_PARSE_STAG_TPID``
0x200 to 0x210        ``LQ_STR_*``, default build only
====================  ===================================================

``LQ_STR_STATUS[0]`` reads busy from the write of ``LQ_STR_CMD`` up to and
including the cycle in which the result lands. ``ok`` and ``failed`` clear
when an operation starts. ``LQ_STR_CMD`` reads as zero.

3 Forwarding (lq_fwd)
=====================

3.1 Slot
--------

A record waits for the next phase 0 and then uses the MAC table, the VLAN
table and the group masks in fixed phases. The MAC table's other two phases
belong to the update engine, which serves learn requests, aging visits and
table operations.

=======  ==============================  ==================  ===================
Phase    MAC table                       VLAN table          group masks
=======  ==============================  ==================  ===================
0        DA read                         header read         free
1        SA read                         free                table operation
2        update engine read              table operation     free
3        update engine write             free                header read
=======  ==============================  ==================  ===================

The result is formed in the phase 0 that follows and ``out_valid`` is raised
in phase 1.

3.2 MAC table
-------------

The table has 2,048 sets of four ways, one 304-bit RAM row per set. A way
holds the key {VID, MAC} and the 16-bit data word of ``LQ_MACT_DATA``
([3:0] port, [11:4] group, [12] group flag, [13] static, [14] age, [15]
valid). The set is ``lq_mac_hash(MAC, VID)``. A lookup matches a valid way
with an equal key. ``lq_fwd_mact`` holds the learn queue, the aging timer,
the slot issue, the RAM and the header lookups. ``lq_fwd_mact_rule`` gives
each engine operation's new row and outcome from the row it read. The row
layout and the operation codes are in ``rtl/fwd/lq_fwd_mact.vh``.

3.3 Destination set
-------------------

The record's ``DMASK``, ``DROP``, ``UNTAG`` and ``LEARN`` are decided as
follows. M is the member set and U the untagged set of the record's ``VID``,
F the set of ports whose ``LQ_FWD_PORT(p)[0]`` is set and s the ingress port.

1. A ``DIRECT`` record takes its own ``DMASK`` as the base set B. No lookup is
   made.
2. Otherwise, a DA with the I/G bit clear that hits an entry without the group
   flag gives B = {entry port}. A DA with the I/G bit set that hits an entry
   with the group flag gives B = group mask of the entry's group. Anything
   else, including broadcast without a group entry, gives B = M. A port field
   of 11 or more gives an empty set.
3. The set is B & M & F for other frames and B & F for direct ones, less s.
4. ``DROP`` keeps a non-zero reason of the record. Else it is PORT_OFF when s
   is not in F, VLAN when the record is not direct, s has ingress filtering
   (``LQ_FWD_PORT(s)[2]``) and s is not in M, NO_DEST when the set is empty,
   and NONE otherwise.
5. ``DMASK`` is the set when ``DROP`` is NONE and zero otherwise. ``UNTAG`` is
   U, for direct frames too.
6. ``LEARN`` is set when the record is neither ``DIRECT`` nor ``SHORT``, the
   SA has the I/G bit clear, ``LQ_FWD_CTRL[0]`` and ``LQ_FWD_PORT(s)[1]`` are
   set, and the SA misses or hits a non-static entry whose port differs from
   s or whose age flag is clear. ``LEARN`` does not depend on ``DROP``.

A header reads the table as it stands in its phase 0 and 1, that is, with
every update written in an earlier phase 3. Whether a learn or operation
still in the queue is seen is therefore a matter of timing, and the order is
free.

3.4 Learning and aging
----------------------

``learn_valid`` requests enter a queue of 16. A request that finds the queue
full is refused, counted in ``LQ_FWD_LEARN_FAIL`` and pulses the LEARN_FAIL
cause. The engine takes one request per slot. Each request re-reads its set,
which includes the write of the update issued one slot earlier (bypass), and
then does this:

* key found in a static entry: nothing,
* key found in a dynamic entry: the entry becomes port = request port, age
  set, group flag and group cleared. That covers a move to a new port and an
  age refresh. Nothing is written when the entry already holds exactly that.
* key not found: inserted in the lowest invalid way with the age flag set,
  counted in ``LQ_FWD_LEARNED`` and ``LQ_FWD_ENTRIES``,
* key not found and the set full: refused, counted in ``LQ_FWD_LEARN_FAIL``,
  LEARN_FAIL pulses.

Two requests for the same new key insert it once. The second finds the entry.

With ``LQ_FWD_CTRL[1]`` set, a timer counts ``LQ_FWD_AGE_STEP`` cycles
(values below 16 act as 16) and then owes one set visit. The timer keeps
counting while a visit waits for its slot, and a two-bit count holds the
owed visits, so the sweep period is exact on average. Visits go through the
sets in order, 0 to 2,047 and around, each issued at most 16 cycles after
the timer asked for it. A running flush stops the timer and holds the
visits. A visit clears the
age flag of every dynamic entry that has it set and removes every dynamic
entry that has it clear, counting each in ``LQ_FWD_AGED``. Static entries are
never changed by a visit.

In each slot the engine serves a waiting register operation first. Without a
flush, the aging visit and the learn queue then take turns when both wait, so
learning keeps at least one slot in two even with ``AGE_STEP`` at 1. A
register operation takes at most every other slot, because the next one can
only start after the previous one completes, so aging gets at least one slot
in four. That is one visit per 16 cycles, the smallest step. During
a flush the aging visits wait, and a waiting learn request is served after
every two flush steps. The flush therefore takes at most 3,072 slots (12,288
cycles) and learning keeps one slot in three.

3.5 Table operations
--------------------

A write of ``LQ_MACT_CMD`` starts an operation with the key and data
registers as they are at that moment. It is ignored while an operation runs.

=========  ====================================================================
Operation  Effect
=========  ====================================================================
insert     An entry with the key gets the written data word with the valid flag
           forced on, static or not. Else the key takes the lowest invalid way,
           counted in ``LQ_FWD_ENTRIES``. A full set sets ``failed``.
delete     The entry with the key is invalidated, static or not. Not found
           leaves ``ok`` and ``failed`` clear.
lookup     ``ok`` when found. The data word goes to ``LQ_MACT_DATA``.
read       Index (set x 4 + way) in ``CMD[28:16]``. Key to ``KEY0``/``KEY1``,
           data word to ``LQ_MACT_DATA``, ``ok`` = valid flag.
flush      Every set is visited once (2,048 to 3,072 slots, 8,192 to 12,300
           cycles) and every valid non-static entry invalidated. ``ok`` at
           the end.
other      ``failed`` at once.
=========  ====================================================================

``LQ_MACT_STATUS[28:16]`` gives the index of the entry found, inserted or
read. For a miss it names way 0 of the set, which has no meaning.

A register operation and a learn request on one set are served one after
the other, each seeing the other's result. The operation goes first when
both wait in the same slot. Their order is otherwise free, and the outcomes
for one key K are these.

=================================  ===========================================
Requests                           Outcome
=================================  ===========================================
insert K, learn K (K new)          one entry. Insert first: the learn moves it
                                   to the learned port with age set (unless
                                   static). Learn first: the insert's data.
delete K, learn K                  K present (learn last) or absent
flush, learn K                     K present or absent, never twice
=================================  ===========================================

3.6 VLAN table and group masks
------------------------------

The VLAN table (4,096 x 22 bits, member set [10:0] and untagged set [21:11])
and the 256 group masks are read and written through ``LQ_VLAN_*`` and
``LQ_GRP_*``. A command write starts the access, which completes within 5
cycles and is reported by ``STATUS[0]``. A read returns the entry in the data
register. Reset clears both tables, so every frame is dropped with reason
VLAN until the table is written.

3.7 Registers
-------------

Every register is answered in the cycle after ``rb_req``.

=================  ===========================================================
Offset             Register
=================  ===========================================================
0x000, 0x004       ``LQ_FWD_CTRL`` (reset 0x3), ``LQ_FWD_AGE_STEP`` (0x10000)
0x010 + 4 x p      ``LQ_FWD_PORT(p)``, p 0 to 10, reset 0x7
0x100 to 0x110     ``LQ_MACT_KEY0``, ``KEY1``, ``DATA``, ``CMD``, ``STATUS``
0x200 to 0x20C     ``LQ_VLAN_ADDR``, ``DATA``, ``CMD``, ``STATUS``
0x300 to 0x30C     ``LQ_GRP_ADDR``, ``DATA``, ``CMD``, ``STATUS``
0x400 to 0x40C     ``LQ_FWD_LEARNED``, ``LEARN_FAIL``, ``ENTRIES``, ``AGED``
=================  ===========================================================

``LQ_MACT_STATUS[0]`` reads busy up to and including the cycle in which the
result lands. The counters are 32 bits, wrap, and clear only on reset.

4 Stream filter and stream gates (lq_psfp)
==========================================

4.1 Header stage
----------------

The stage has three steps, one cycle each.

=======  ====================================================================
Cycle    Work
=======  ====================================================================
0        filter read by ``STRH``, age of the SFD stamp (monotonic count less
         the stamp's monotonic part)
1        filter fields into the record, blocked flag, ingress time t (schedule
         count of cycle 0 less the age), gate row read by the filter's gate
2        gate state at t, the record leaves in the next cycle
=======  ====================================================================

A record with ``STRV`` set leaves with ``FILTV`` set, ``FILTER`` = ``STRH``
and ``MAXSDU``, ``METV`` and ``METER`` from the filter. When the filter's
blocked flag is set and ``DROP`` is NONE, ``DROP`` becomes SDU and ``DMASK``
zero. When the filter has its gate enable set and the gate is closed, a
record that came in with ``DROP`` NONE leaves with SGATE and ``DMASK`` zero,
over a blocked flag. An open gate with an IPV writes the IPV into ``CLASS``,
whatever the drop reason. A record without ``STRV`` passes with these fields
zero. All other fields pass unchanged. The maximum SDU itself is compared with
the length by lq_buf at commit.

4.2 Stream gates
----------------

``lq_psfp_sgate`` holds the registers, the per-gate flags and the header's
gate read. ``lq_psfp_sgate_engine`` is the start time engine and
``lq_psfp_sgate_walk`` the sweep. Each
gate has a segment row: the current segment A (start and end in the schedule
count, state), the state of the segment before A, and the next segment B
(end, state, pool index, room left in its cycle), together with a copy of the
operational list. The header needs only the evaluation part of the row (start
and end of A and the three states), which is kept in a RAM of its own.

The state at the ingress time t is B's when t is at or after the end of A,
A's when t is at or after its start, and the previous state otherwise. The
two 64-bit compares are carry-select differences in cycle 2. The header read
has the evaluation RAM whenever it comes. A sweep write that meets it waits
in a one-row buffer, and the read takes the newer row from the buffer or from
the write in flight.

The per-gate flags, all in flops, are listed below.

==================  ===============================================================
Flag                Meaning
==================  ===============================================================
``ctrl``            ``LQ_SG_CTRL``, written by a gate command
``latch``           closed by invalid receive
``pend``            change requested, waiting for the engine
``from_step``       the change is timed from the last step, not its request
``armed``           change time S in the next row, waiting for the sweep
``switch_wait``     the sweep has placed the new list, the time has not reached S
``restart``         restart requested by a time step, waiting for the engine
``restart_ready``   restart time R in the next row, waiting for the sweep
``row_valid``       the segment row is valid, otherwise the gate is closed
``list``            an operational list is installed
==================  ===============================================================

**Sweep.** A visit starts every even cycle and takes the gates in order, so
each gate is visited every 256 cycles (769 ns) plus the few cycles the engine
takes. The visit is a six-stage pipeline (V0 to V5). V0 reads the walk row and
the next row. V1 compares the time with the end of A and the change time with
the end of B. V2 decides the step and reads the pool entry of the new B. V3
sets B's length to the least of its interval (unless it is the last entry),
the room left in the cycle and, with a change armed, the time to the change.
V4 adds the length to B's start. V5 writes the walk row in an odd cycle and
the evaluation row, and reports the flag events. The steps are these.

=============  ===================================================================
Step           When and what
=============  ===================================================================
advance        the time has passed the end of A: A takes B's place, B is fetched
               from the next entry, or the first entry when the cycle ended
extension      advance with a change armed where B would start the last old cycle
               before S closer than the old extension and cycle: A ends at S and
               B is the new list's first segment
switch         advance with a change armed and B starting at S: B is the new
               list's first segment
install        change armed and no row: A ends at S, closed, B is the new list's
               first segment
restart        restart ready: A ends at R, closed, B is the list's first segment
=============  ===================================================================

A segment fetched before S is cut at S. The row keeps the old list's
configuration until the advance into the new list's first segment, and a time
step up to then restarts the old list. That advance sets ``list``, clears
``switch_wait`` and pulses GATE_SWITCH. Visits in flight when a step comes are
dropped without a write.

**Engine.** One engine computes restart times, then change times, one gate at
a time, lowest gate first. It reads the walk row in an even cycle taken from
the sweep (the old cycle time, or the base and cycle for a restart), then for
a change the admin row, forms T with three carry-select adds and a compare,
checks the request (cycle 0, count 0, list past entry 1,023, T and base
2^62 ns apart or more) and finds the first cycle start at or after T by a
restoring remainder, one bit per cycle. A request takes about 80 cycles, so
128 restarts and 128 changes end within 62 us, inside the 65,536 ns settle
time of the specification. A time step sends the engine back to idle.

**Registers.** ``LQ_SG_*`` and ``LQ_SGP_*`` are built as in the register
header. A gate command writes ``LQ_SG_CTRL`` at once and the admin row when
the admin RAM is free of the engine. A read command returns the admin row
and the control word in the data registers two cycles later. A pool command
waits for a cycle without a sweep read. ``LQ_SG_STATUS[0]`` and
``LQ_SGP_STATUS[0]`` are busy for at most three cycles.

4.3 Commit side
---------------

Every ``cm_valid`` is answered ``LQ_PSFP_CM_LAT`` cycles later with
``cm_rsp_valid`` and the meter's verdict (section 4.5). The request comes
from the commit arbiter without a register, so its fields arrive late in the
cycle. A request with
``cm_filtv`` is counted when that verdict arrives, in MATCH and in one more
counter: PASS for ``cm_drop`` NONE when neither the meter nor admission
(``cm_late``) drops the frame, METER when the meter drops it, SDU for SDU,
GATE for SGATE, none otherwise. A request with ``cm_drop`` SDU on a filter
with block-on-oversize sets the filter's blocked flag, and it also pulses the
PSFP_DROP cause, as do SGATE and a meter drop. A commit that sets the flag in
the same cycle as a register write of that filter wins.

Counts wait in a queue of 32 and are applied by a read in one cycle and the
write of the incremented row in the next, so a later count of the same filter
reads the new row. A register read of a counter takes the next free read
cycle. The queue cannot fill while at most 32 + n / 2 counts arrive in any n
cycles (the bound checker asserts that none is lost). A write of
``LQ_FLT_CNT_ADDR`` fetches one counter into ``LQ_FLT_CNT_DATA``, with
``LQ_FLT_STATUS[0]`` busy until it is there. Counts still queued are not in
the value.

4.4 Registers
-------------

``LQ_FLT_*``, ``LQ_FLT_CNT_*``, ``LQ_SG_*``, ``LQ_SGP_*`` and ``LQ_MTR_*``
are built. A filter access started by ``LQ_FLT_CMD`` waits for a cycle without
a header read. Offsets of lq_psfp's window that no case of lq_psfp decodes go
to the meter unit, which reports whether it owns them.

4.5 Flow meters (lq_psfp_meter)
-------------------------------

The meter unit answers every commit request in exactly four cycles through
its stages request (R), state read (M1), bucket tests (M2) and colour (M3),
and writes the meter's state in M4. A metered request (filter meter enable
set, no drop reason yet) reads its meter's state row and its configuration
row in R. M1 takes the state, forms the committed bucket's full time and the
length products L x Ic and L x Ie. M2 forms both deficits, the committed
bucket's test, the TATs a green or yellow frame would write, the excess
bucket's need (deficit less headroom, the credit it needs to conform) and the
coupling product (full time x ratio, 30 x 32 bits). M3 caps the credit,
compares it with the need, colours the frame, builds the new state row and
registers the answer, and M4 writes the row back.

The state row of a meter holds both TATs and the three counters, 192 bits,
in one ``lq_ram_1r1w`` of 256 rows (six 128 x 64 register files on the
platform). A frame rewrites the whole row, so a counter is raised by a read,
an increment in M3 and the write in M4. The expiry and marked flags, 768
bits in all, are flops beside the RAM, because the sweep and the commands
set and clear them as well. The configuration (programmed values,
increments, tolerances and ratio, 289 bits per meter) is written only by
commands and sits in one ``lq_ram_1p``.

Two requests on one meter are at least two cycles apart, which the commit
arbiter guarantees, but the RAM read in R misses the rows of the frames two,
three and four cycles ahead on the same meter (four ahead writes in the cycle
of the read, which returns an undefined word). The table lists where each
frame takes its state from instead.

=============  ==============================  ===========================
Frame ahead    Row and flags                   Committed full time in M1
=============  ==============================  ===========================
2 cycles       its new row, loaded into M2     from its M3 registers
3 cycles       M4 register, in stage M1        from the M4 row
4 cycles       M5 register, in stage M1        from the M5 row
5 or more      state RAM and flags             from the RAM row
=============  ==============================  ===========================

Only the coupling credit needs the committed TAT before the frame two ahead
has its colour. That frame's M2 has formed both committed TATs it can write
(t + Dc, and t + Dc + L x Ic when green), so M1 subtracts each of them, and
the TAT it keeps without a write, from the count in parallel and picks one
difference by its colour at the end of the cycle. The same colour loads the
frame's new row and flags into M2 of the frame two behind. Where a late
choice picks between two sums (the full times in M1, the TATs and the need in
M2, the excess TAT less the credit in M3), the sums carry the keep attribute,
because synthesis would otherwise share one adder behind the choice. The
bound checker keeps a shadow of the RAM from its write port and compares the
row every frame sees in M3 with it, and compares the full time formed in M1
with the row seen in M2.

A background sweep reads one meter in every cycle in which neither a metered
request nor a counter read uses the read port, and in the next cycle marks a
TAT as expired when bits [47:40] lie 65 to 127 steps behind bits [31:24] of
the monotonic count, that is between 2^30 and 2^31 ns behind. An expired TAT
is a full bucket. A verdict is dropped when the row was written in the cycle
of its read, and a commit that writes the same TAT in the cycle of the
verdict wins over it. A frame in flight may still carry a flag from before a
sweep verdict. That changes no colour, because such a TAT is already more
than 2^30 ns behind, which gives a zero deficit and a saturated full time
exactly as the flag does. Because no more than 26 + n / 4 metered commits
fall into any n cycles, every meter is visited at least once every 512
cycles.

A command (``LQ_MTR_CMD`` or ``LQ_MTR_CNT_ADDR``) is carried out by a small
state machine. A meter write first runs the shift-subtract engine
(``lq_psfp_meter_calc``): three 40-step divisions (Ic, Ie, ratio) and two
24-step shift-add products (the tolerances), 177 cycles in all. The product
enters the accumulator at the top while the burst leaves it at the bottom,
so its adder is 33 bits wide, and the tolerance is capped from the
accumulator in one more cycle after each product. The unit then
raises ``cm_hold``, which stops commit arbitration, waits until no request is
in its stages R to M4, and carries out the command in one cycle: a write
stores the configuration row and marks both TATs expired and the marked flag
clear, a read fetches the row, a counter read reads the state row and takes
the counter in the next cycle. Commit pauses for 3 to 7 cycles per command.

5 RAMs
======

Each table is one ``lq_ram_1p``, the meter state one ``lq_ram_1r1w``. The
sweep after reset writes zero to every row, one row per cycle, and
``init_done`` rises when the last table is done.

==================  ============  ===========================  ===============
Table               Rows x bits   Port use                     Sweep (cycles)
==================  ============  ===========================  ===============
stream table        256 x 280     section 2.5                  256
MAC table           2,048 x 304   section 3.1                  2,048
VLAN table          4,096 x 22    section 3.1                  4,096
group masks         256 x 11      section 3.1 (flops)          256
filters             256 x 29      header read first, then ops  256
filter counters     256 x 160     read, then write per count   256
meter config        256 x 289     one read per metered commit  256
meter state         256 x 192     1R1W, section 4.5            256
gate admin rows     128 x 277     sweep, commands, engine      128
gate next rows      128 x 213     sweep read, engine write     none
gate walk rows      128 x 399     sweep, engine read           none
gate evaluation     128 x 143     header read, sweep write     none
gate list pool      1,024 x 37    sweep even, commands odd     1,024
==================  ============  ===========================  ===============

6 Build without per-stream filtering
====================================

With ``LQ_HAS_PSFP`` = 0, lq_parse has no stream table, ``STRV`` is always
clear and ``LQ_STR_*`` answer ``rb_err``. lq_psfp passes records through in
3 cycles, answers every commit request after ``LQ_PSFP_CM_LAT`` cycles with no
drop and answers every register access with ``rb_err``. Both raise
``init_done`` in the first cycle after reset.

7 Not built and limits
======================

* The stream gate rows without a sweep (next, walk and evaluation rows) are
  not cleared at reset. Nothing reads them before a change or restart has
  written them.
* The header FIFOs overflow under sustained runts beyond the rate of
  section 2.2 (asserted, not handled).

8 Verification
==============

The unit tests are in ``dv/unit/hdr``, each with its bound checker and each
run on both simulators. Expected values come from the testbench's own model of
the rules above.

=====================  =========================================================
Test                   Content
=====================  =========================================================
``tb_lq_parse``        every tag variant, PTP on 0 to 2 tags, PTP cut before the
                       sequence id, frames of 1 to 23 bytes, direct and plain
                       host frames, changed PVID, PCP maps, S-tag TPID and PTP
                       EtherType, stream table operations (insert, update,
                       lookup, read, full set, delete, bad code) and DA-then-SA
                       identification, all ports at once near line rate, one
                       word per cycle on a 10G port, core reset in mid-frame
``tb_lq_fwd``          learning, moves, static entries, duplicate learns, full
                       set with its interrupt, read by index, delete, update in
                       place, unknown operation, a register insert and learns on
                       one set at once, flooding, groups, VLAN filtering, port
                       states, source pruning, direct and short records, a
                       reason set upstream, 400 headers at one per 4 cycles with
                       learn traffic, learn queue refusals, flush, aging, core
                       reset in mid-traffic, every table operation timed (64
                       cycles, a flush 16,384) at ``AGE_STEP`` 8 and 1 with
                       headers and learns flowing, and (``+age_turn``) the turns
                       of aging and learning when a learn and an aging visit
                       meet in one slot, after a visit and after a learn
``tb_lq_psfp``         filter writes and reads, 300 headers and 300 commits with
                       counters checked, answer latency, blocking and clearing,
                       unbuilt registers answering with an error, core reset in
                       mid-traffic
``tb_lq_psfp_sgate``   stream gate registers and pool read back, disabled and
                       listless gates, a closed gate over a blocked filter, an
                       earlier reason kept, a list installed, a change with
                       cycle extension and one cut mid-entry, change times in
                       the past, refused changes and a request while pending,
                       16 random lists at once, the invalid-receive latch, a
                       forward step with a change in flight and a backward
                       step, 40,000 frames at random ages checked against the
                       testbench's own model of section 7.3 of the
                       specification, then counter bursts at one commit per
                       cycle and 1,000 commits at one per two cycles
``tb_lq_meter_pipe``   meter writes and reads, rates below the minimum, clamped
                       ratio, requests on two meters in alternate cycles and on
                       one meter every second cycle (the full-time rebuild),
                       one meter every third and fourth cycle and mixed
                       spacings (each bypass of section 4.5 taken more than
                       200 times), 24 counter reads in the middle of bursts
                       on their own meter (the count lies between the model's
                       counts at the write and when busy clears), random
                       traffic with meter writes in between, counters
                       after traffic, idle time across the count's wrap and
                       past half its range, coupling credit near the cap,
                       mark all red and its clearing, 30 counter and meter
                       reads under requests made as commit makes them (each
                       in the first cycle after the hold); checked against the
                       testbench's own model of the interface specification in
                       unbounded time, also on the macro models
                       (``psfp_meter_pipe_macros_sim``)
=====================  =========================================================

Each reset test makes a register access in the first cycle after the reset
ends and checks that every table reads as cleared once ``init_done`` is back.

Synthesis of each unit alone at the slow corner, with the RAMs on the
platform's macros, gives the results below (estimated layout, 3.0 ns clock).
The small margins reflect synthesis trading spare time for area.

==========  ========  ==========  ==========
Unit        Cells     Registers   Slack (ps)
==========  ========  ==========  ==========
lq_parse    47,259    15,125      49
lq_fwd      23,172    7,155       29
lq_psfp     5,555     1,652       353
==========  ========  ==========  ==========

The lq_psfp row predates the stream gates and has not been measured again.

All three tests pass on both simulators, also from a random start state of the
unit. Line coverage of the unit RTL is complete except the unreachable
``default`` arm of the stream operation state machine. The testbenches catch
a missing source prune and a missing learn bypass (both tried on a copy of
the RTL). ``tb_lq_parse`` and ``tb_lq_psfp`` also run on the build without
per-stream filtering (file lists ``*_reduced.f``), where they check that no
record is identified, that records pass unchanged and that the stream and
filter registers answer ``rb_err``.

``tb_lq_psfp_sgate`` passes on both simulators. On its own it covers every
line of ``lq_psfp_sgate``, ``lq_psfp_sgate_walk`` and ``lq_psfp_count``
(measured before the start time engine moved to ``lq_psfp_sgate_engine``)
except the engine's unreachable ``default`` arm (line coverage in Verilator,
branches not measured, random start state not tried). It catches a sweep
without the cycle extension, a sweep without the cut at the change time and
an engine that times a change after a step from its request instead of the
step (each tried on a copy of the RTL).

``tb_lq_meter_pipe`` (seed 312, on the simulator) fails on each of four
faults tried on a copy of the meter RTL: the row of the frame two ahead left
out of M2, the rows of the frames three and four ahead left out of M1, and
the rebuilt full time left out. Each fault breaks the testbench's own colour
and counter checks as well as the bound checker's row comparison.

The bound checker allows a request in the first cycle of a hold, which the
unit drains, and in the first cycle after it, and forbids one in every other
hold cycle. A command must be carried out with no frame from stage R to M4.
A copy of the testbench that makes one request in the second cycle of every
hold fails ``a_hold_quiet`` 30 times, and a copy of the RTL that carries out
a command without waiting for the stages to empty fails ``a_apply_quiet``.
The testbench's own colour and counter checks pass in both runs.
