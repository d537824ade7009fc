=====================================
Lacquer-TSN unit interfaces
=====================================

1 Conventions
=============

Every unit runs on the core clock ``clk`` with the synchronized core reset
``rst_n`` unless stated. Records are flat vectors whose fields are addressed
with the localparams of ``rtl/include/lq_defs.vh``
(``rec[LQ_EREC_LEN_LSB +: LQ_LEN_W]``). Per-port buses are concatenated with
port 0 in the least significant position, and per-queue buses with queue
``q = port x 8 + class``. A pulse is high for exactly one core cycle. Byte 0 of
a frame (the first destination address byte) is carried in bits [7:0] of a
word or chunk.

The connections are those of ``rtl/top/lq_top.v``. The rules below are the
contract that each unit's bound checker asserts at its inputs and outputs.

2 Receive stream (lq_mac and lq_csr to lq_buf, observed by lq_parse)
======================================================================

One stream per port, ports 0 to 9 from lq_mac and port 10 from lq_csr.

.. list-table:: Receive stream signals
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``rx_valid``, ``rx_ready``
     - A word moves when both are high. lq_buf drives ready.
   * - ``rx_data[63:0]``
     - Frame bytes without preamble, SFD and FCS.
   * - ``rx_sof``, ``rx_eof``
     - First and last word of a frame. A one-word frame has both.
   * - ``rx_nbytes[3:0]``
     - Valid bytes in the word, 8 except on the last word (1 to 8).
   * - ``rx_status[2:0]``
     - End status on the last word (``LQ_RXST_*``). Anything but OK drops the frame.
   * - ``rx_stamp[109:0]``
     - Compensated SFD stamp, valid with ``rx_sof``.
   * - ``rx_meta[15:0]``
     - Host port only, valid with ``rx_sof``: direct mask, class and direct flag.

Every started frame ends with ``rx_eof``. A frame cut short by FIFO overflow
or by a port reset ends with status OFLOW or ABORT. ``rx_sof`` never appears
inside a frame. lq_parse sees ``rx_fire = rx_valid & rx_ready``.

3 Header pipeline (lq_parse to lq_fwd to lq_psfp to lq_buf)
=============================================================

Each stage passes ``hdr_valid``/``out_valid`` with an ``LQ_PREC_W`` record and
fills its own fields (parse, fwd, psfp groups in ``lq_defs.vh``). Valids are at
least 4 cycles apart, which leaves each table two lookup and two update cycles
per header. There is no back-pressure. lq_parse issues exactly one record per
frame, in frame order per port, including frames that end before their header
is complete (``SHORT`` set). A record is issued once 22 bytes or the frame end
have been seen, whichever is first. A PTP frame's record waits for its
sequence id, up to byte 14 + 4 x tags + 32. The stages take at most: lq_parse 6 cycles from arbitration,
lq_fwd 10, lq_psfp 3 (exactly), lq_buf admission 4, so 23 from arbitration to
decision.

``DROP`` holds the first reason found (``LQ_DROP_*``). A later stage never
overwrites a non-zero reason. lq_psfp writes SDU or SGATE only into a record
whose ``DROP`` is NONE, and writes a stream gate's IPV into ``CLASS``, which
admission and enqueue then use. ``DMASK`` is the final destination set before
admission, with the source port removed. ``UNTAG`` is the VLAN's untagged set.
``LEARN`` asks for a learn or age refresh at commit.

4 Commit requests from lq_buf
=============================

``learn_valid`` (pulse) with MAC, VID and port goes to lq_fwd for every frame
whose record had ``LEARN`` set and which ends with status OK and is not
dropped for a receive error. lq_fwd queues up to 16 requests and counts the
ones it must refuse.

``pcm_valid`` (pulse) goes to lq_psfp once per committed frame that carried a
filter or a meter and has no drop reason so far other than SDU or stream
gate. ``pcm_drop`` is that reason (SDU, stream gate or none), ``pcm_dei``
the DEI of the frame's outer tag and ``pcm_late`` is set when admission will
drop the frame (THRESH, DESC or PPD), which lq_psfp needs for the PASS
counter. Exactly ``LQ_PSFP_CM_LAT`` (4) cycles later
lq_psfp answers with ``pcm_rsp_valid``, ``pcm_rsp_drop`` (meter says drop) and
``pcm_rsp_de`` (yellow and not dropped, so the copies leave drop eligible).
Two requests for the same meter are at least two cycles apart: the arbiter
does not pick a frame whose meter is that of the frame it picked in the
previous cycle. While lq_psfp holds ``pcm_hold`` high the arbiter picks no
frame, so no request reaches lq_psfp in a cycle that follows a cycle with
``pcm_hold`` high. lq_psfp counts the five stream filter counters from these
requests.

5 Enqueue (lq_buf to lq_oq)
===========================

``enq_valid`` (pulse), ``enq_mask[10:0]`` and an ``LQ_EREC_W`` record. Every
output port in the mask appends one descriptor to queue ``CLASS`` in that
cycle. Admission has reserved the descriptor, so an enqueue cannot fail
(asserted). At most one enqueue per cycle. lq_oq derives the tag edit and the
egress length from ``NTAGS`` and its own ``UNTAG`` bit: remove when the bit is
set and the frame is tagged (length - 4), insert when the bit is clear and the
frame is untagged (length + 4), keep otherwise.

6 Descriptor release and discard (lq_oq to lq_buf)
==================================================

``free_valid[p]`` (pulse) with ``free_class`` returns one descriptor of port p
to the admission count, at most one per port per cycle. It follows an accepted
dequeue or a discard request taken by lq_buf.

``disc_valid[p]``/``disc_ready[p]`` with an ``LQ_DISC_W`` record hands a copy
removed by its residence bound to the discard walker. lq_oq keeps the copy on
a per-port discard list, descriptor still allocated, until lq_buf takes it.

7 Heads and dequeue (lq_oq and lq_tsel)
=======================================

``head_valid[q]`` and ``head_rec[q]`` (``LQ_DREC_W``, ``DESC`` names the
descriptor) show the head of each queue every cycle, from flops.
``lock[q]`` is high while lq_tsel has chosen the head of queue q and not yet
had an answer; lq_oq never removes a locked head by residence.
``deq_valid[p]`` (pulse) with class and descriptor asks to dequeue. Exactly one
cycle later lq_oq answers ``deq_ack[p]`` (removed) or ``deq_nak[p]`` (head
changed, nothing removed). The next head of that queue is shown from the
cycle after the answer.

8 Windows (lq_gate to lq_tsel)
==============================

For every queue, ``win_valid[q]`` and ``win_open[q]``, ``win_close[q]`` in the
schedule count: the current or next open window of the class. When the gate is
open now, ``win_open`` is not later than now. ``win_valid`` low means no open
window within the scanned range. Times are compared by signed 64-bit
difference. ``gate_state[q]`` is the operational gate state now.

9 Selection hand-off (lq_tsel to lq_egr)
========================================

``sel_valid[p]``/``sel_ready[p]`` with the descriptor record, ``sel_start``
(schedule count at which the preamble starts on the wire) and ``sel_hold``
(the frame waits for its launch, because its window opens later than the
frame could be presented).
``sel_start`` is the start planned at the choice. A time step between the
choice and the hand-off does not move it, and lq_egr discards every held
frame handed to it in that time.

10 Frame reads (lq_egr and lq_buf)
==================================

``rreq_valid[p]``/``rreq_ready[p]`` with an ``LQ_RREQ_W`` record asks the
port's read engine for a frame. The engine returns its ``CCNT`` chunks in
order on the shared bus ``rd_valid``, ``rd_port``, ``rd_data[255:0]``,
``rd_last`` (last chunk of the frame). lq_egr has ``LQ_RD_CREDITS`` chunk
places per port and returns each place with a ``rd_credit[p]`` pulse; lq_buf
starts from that many credits after reset. The engine never reads a chunk
above the writer's written-up-to mark, starts a frame for a 10G port only when
it is completely written, and releases every chunk after reading it.

lq_buf also shows lq_tsel the marks of every write engine, two entries per
port at index 2 x port + n: ``mark_held_valid`` and ``mark_held_chunk`` (the
numbers held for chunks not yet written) and ``mark_open_valid`` and
``mark_open_first`` (the first chunk of each frame with a full staged chunk).
A queued frame leaves both sets once and never enters them again. lq_tsel
uses them to decide whether a head can start and whether it is planned with
the write wait.

11 Transmit stream (lq_egr to lq_mac and lq_csr)
=================================================

Same word format as the receive stream, without status and stamp. Frames are
not padded and carry no FCS. ``tx_hold`` on the first word marks a held
frame, which the MAC starts on the port clock at which the next
``tx_launch[p]`` pulse arrives. lq_egr fires ``tx_launch`` at the start time
less the launch synchronizer delay. ``host_tuser`` is valid with the first
word of port 10. ``ts_valid[p]`` pulses once per frame handed to a MAC, in
order, with ``ts_ptp`` and ``ts_info`` ({message type[19:16], sequence
id[15:0]}), for the transmit timestamp FIFOs.

12 Time bus and stamps (lq_time)
================================

``time_sec``, ``time_ns`` (PTP time), ``time_sched`` (schedule count, the PTP
time in ns modulo 2^64) and ``time_mono`` (never stepped) hold the current
cycle's values. ``time_step`` pulses in the cycle in which a step or set is
applied, and ``time_step_delta`` is the signed change of the schedule count.
An SFD event ``rx_sfd[p]`` or ``tx_sfd[p]`` (pulse, with the XGMII lane)
returns a compensated stamp ``*_stamp_valid`` / ``*_stamp`` exactly two
cycles later, in ``LQ_STAMP_*`` layout. lq_time pairs transmit stamps with lq_egr's
``ts_*`` records in order and clears both of a port while its
``tx_path_up`` is low. ``tx_up[p]`` is high while the port's transmit domain
is usable, its transmit is enabled and ``core_ready`` is high, and gates new
frames into selection and egress. ``tx_path_up[p]`` is the same without the
enable, and gates the launches and the stamp pairing of frames already in the
MAC.

13 Register bus (lq_csr to every unit)
======================================

``rb_req`` (pulse, one bit per unit in the order CSR, MAC, PARSE, FWD, PSFP,
BUF, OQ, TIME, GATE, TSEL, EGR) with ``rb_wr``, ``rb_addr[11:0]`` (offset in
the unit's 4 KiB window) and ``rb_wdata`` held until the unit answers with an
``rb_ack`` pulse, 1 to 16 cycles later, with ``rb_rdata`` and ``rb_err``
(offset not mapped). lq_csr issues one request at a time. Table operations
are started by a register write, which is acknowledged at once, and report
completion through a busy bit.

14 Interrupt causes and initialization
======================================

``irq_evt`` carries cause pulses at the bit positions ``LQ_IRQB_*``. A unit
that sweeps a table after reset raises ``init_done`` when it has finished and
keeps it high. lq_mac accepts frames, and lq_csr accepts host frames, only
while ``core_ready`` (all ``init_done``) is high.

15 Table hashes
===============

The MAC table set is ``lq_mac_hash(MAC, VID)`` and the stream table set is
``lq_str_hash(MAC, VID, source)`` of ``rtl/include/lq_hash.vh``. An insert
takes the lowest-numbered invalid way of the set and fails when all four are
valid. A lookup matches a valid entry with an equal key.

16 Flow meter (lq_psfp_meter inside lq_psfp)
============================================

lq_psfp passes every commit request to its meter unit and returns the
unit's answer. The unit's ports are listed below. A request with
``req_metered`` low is answered with no drop and no mark.

.. list-table:: lq_psfp_meter ports
   :header-rows: 1
   :widths: 24 6 8 62

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``, ``rst_n``
     - in
     - 1, 1
     - Core clock and reset.
   * - ``time_mono``
     - in
     - 32
     - Monotonic count. Its value in the request cycle is the frame's t.
   * - ``req_valid``
     - in
     - 1
     - One commit request (pulse).
   * - ``req_metered``
     - in
     - 1
     - The frame is metered: its filter's meter enable is set and it has no
       drop reason yet.
   * - ``req_meter``
     - in
     - 8
     - Meter index.
   * - ``req_len``
     - in
     - 11
     - Stored length L.
   * - ``req_dei``
     - in
     - 1
     - DEI of the outer tag, 0 for an untagged frame.
   * - ``rsp_valid``
     - out
     - 1
     - Answer, exactly ``LQ_PSFP_CM_LAT`` (4) cycles after ``req_valid``.
   * - ``rsp_drop``
     - out
     - 1
     - Drop with reason METER.
   * - ``rsp_de``
     - out
     - 1
     - Yellow and not dropped.
   * - ``rsp_colour``
     - out
     - 2
     - 0 green, 1 yellow, 2 red, 3 not metered (meter disabled or
       ``req_metered`` low).
   * - ``hold``
     - out
     - 1
     - Pause commit. ``req_valid`` must stay low in every cycle that follows a
       cycle with ``hold`` high.
   * - ``rb_req``, ``rb_wr``
     - in
     - 1, 1
     - Register request of lq_psfp's window (section 13).
   * - ``rb_addr``, ``rb_wdata``
     - in
     - 12, 32
     - Offset and write data.
   * - ``rb_mapped``
     - out
     - 1
     - ``rb_addr`` is a meter register, combinational.
   * - ``rb_rdata``
     - out
     - 32
     - Read value of ``rb_addr``, combinational.
   * - ``init_done``
     - out
     - 1
     - The sweep after reset has cleared the configuration and state rows.

Two requests with ``req_metered`` set and the same ``req_meter`` are at least
two cycles apart. No request arrives before ``init_done``. The colour, the
updates and the registers are those of the flow meters,
with t taken from ``time_mono`` in the request cycle (interface specification,
section 7.4).

17 Slot pipeline (lq_buf_slot inside lq_buf)
============================================

The slot pipeline of the shared buffer runs the check, grant and access
stages of each calendar slot and contains the packet and link RAMs. Each
slot has one owner, given by the calendar two cycles ahead (slot a, check
stage) and one cycle ahead (slot b, grant stage). The engines, the walker
and the free list stay in lq_buf, and the pipeline is connected to them by
the ports listed below. Per-port buses carry port 0 in the least
significant position, and the held and open marks carry two entries per
port.

.. list-table:: lq_buf_slot ports
   :header-rows: 1
   :widths: 24 6 8 62

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``, ``rst_n``
     - in
     - 1, 1
     - Core clock and reset.
   * - ``run``
     - in
     - 1
     - Initialization has ended. No slot is granted before it.
   * - ``cal_a_port``, ``cal_a_write``
     - in
     - 4, 1
     - Owner and kind of the slot in the check stage.
   * - ``cal_b_port``, ``cal_b_write``
     - in
     - 4, 1
     - Owner and kind of the slot in the grant stage.
   * - ``wr_req``, ``wr_chunk``, ``wr_link``, ``wr_data``
     - in
     - 11, 11 x 14, 11 x 14, 11 x 256
     - Each write engine's oldest full chunk, its link and its data.
   * - ``wr_grant``
     - out
     - 11
     - The write is granted in this slot (one-hot).
   * - ``pop_req``, ``pop_grant``
     - in, out
     - 11, 11
     - Free FIFO pop asked and granted in a write slot.
   * - ``pop_owner``
     - out
     - 11
     - Owner of the pop answer, aligned with the free list's ``pop_valid``.
   * - ``hold_valid``, ``hold_chunk``
     - in
     - 22, 22 x 14
     - Held chunk numbers of the write engines.
   * - ``open_valid``, ``open_first``
     - in
     - 22, 22 x 14
     - First chunks of frames with a staged chunk (open marks).
   * - ``rd_cand_valid``, ``rd_cand_chunk``, ``rd_cand_start``,
       ``rd_cand_last``, ``rd_cand_copies``, ``rd_cand_class``
     - in
     - 11, 11 x 14, 11, 11, 11 x 4, 11 x 3
     - Each read engine's next chunk, with its frame start and end, copy
       count and queue class.
   * - ``rd_grant``
     - out
     - 11
     - The read is granted in this slot (one-hot).
   * - ``rd_link``
     - out
     - 11
     - ``link_rdata`` holds the link of the chunk that this engine read, when
       that chunk was not the last of its frame.
   * - ``wk_job_first``, ``wk_job_complete``
     - in, out
     - 14, 1
     - First chunk of the walker's frame, and no open mark names it.
   * - ``wk_cand_valid``, ``wk_cand_chunk``, ``wk_cand_copies``,
       ``wk_cand_count``, ``wk_cand_last``
     - in
     - 1, 14, 4, 4, 1
     - The walker's next chunk, its copy count, the copies it releases and
       its frame end.
   * - ``wk_cand_unc_mask``, ``wk_cand_unc_class``
     - in
     - 11, 3
     - Queues uncharged by the walker's release.
   * - ``wk_grant``, ``wk_link``
     - out
     - 1, 1
     - The walker takes this slot, and ``link_rdata`` holds the link of the
       chunk that it walked, when that chunk was not the last of its frame.
   * - ``link_rdata``
     - out
     - 14
     - Link RAM read data, one cycle after the access.
   * - ``push_room``, ``wb_room``, ``walk_room``
     - in
     - 1, 1, 1
     - Room in the free list's release and write-back queues. A read or walk
       is granted only with room for its release.
   * - ``pop_c``
     - out
     - 1
     - Free FIFO pop in the access stage.
   * - ``rel_c``, ``rel_chunk_c``, ``rel_copies_c``, ``rel_count_c``
     - out
     - 1, 14, 4, 4
     - Chunk release in the access stage, with the copy count and the
       copies released.
   * - ``unc_valid``, ``unc_mask``, ``unc_class``
     - out
     - 1, 11, 3
     - One chunk uncharged from the queues of the mask, in the access stage.
   * - ``rd_valid``, ``rd_port``, ``rd_data``, ``rd_last``
     - out
     - 1, 4, 256, 1
     - Read return bus of lq_buf (section 10), in the cycle after the access.

18 Gate walker (lq_gate_walk inside lq_gate_port)
=================================================

Each gate port holds its registers (``lq_gate_regs``), its change and restart
sequencer and the look-ahead walker (``lq_gate_walk``, with the list banks of
``lq_gate_fetch``). The sequencer hands the walker a computed start and reads
back where the walker stands. The walker's ports towards the sequencer are
listed below. The list bank ports pass the register side's bank access to
``lq_gate_fetch`` unchanged, and the segment ports feed ``lq_gate_win``.

.. list-table:: Walker ports towards the sequencer
   :header-rows: 1
   :widths: 24 6 8 62

   * - Port
     - Dir
     - Width
     - Function
   * - ``now``, ``now_horizon``
     - in
     - 64, 64
     - Time of the previous cycle, and that time plus ``HORIZON``.
   * - ``pend_len``, ``pend_base``, ``pend_cycle``, ``pend_ext``
     - in
     - 8, 64, 32, 32
     - Pending list, installed as the operational one at the switchover.
   * - ``change_ready``, ``change_start``
     - in
     - 1, 64
     - A change is pending and its start ``S`` is computed.
   * - ``restart_ready``, ``restart_time``
     - in
     - 1, 64
     - A restart start ``R`` is computed and no change waits for its start.
   * - ``freeze``
     - in
     - 1
     - Stop emitting segments while a change is computed.
   * - ``cut``, ``cut_offset``
     - in
     - 1, 64
     - Cut the current cycle (or an extension) at ``cut_offset`` from its
       start (pulse).
   * - ``installed``
     - out
     - 1
     - The new list becomes operational in this cycle (pulse). The
       sequencer clears the pending change and waits for the time to reach
       ``S``.
   * - ``restart_taken``
     - out
     - 1
     - The walker takes ``R`` in this cycle (pulse).
   * - ``walker_on``, ``drained``, ``adjustable``
     - out
     - 1, 1, 1
     - The walker runs a list, its segment stages are empty at a point
       where it can be frozen, and it is inside a cycle or extension that a
       cut can shorten.
   * - ``cycle_start``
     - out
     - 64
     - Start of the cycle the walker is in, the base of ``cut_offset``.
   * - ``walk_ok``, ``walk_pos``
     - out
     - 1, 64
     - End of the scanned range (``P0``), valid once a segment has been
       emitted since the last step.
   * - ``underrun``
     - out
     - 1
     - The scanned end fell behind the time (pulse, once per episode).
   * - ``running``, ``oper_len``, ``oper_base``, ``oper_cycle``, ``oper_sel``
     - out
     - 1, 8, 64, 32, 1
     - Operational list and its bank, for reads and restarts.

A time step clears the walker's segment stages and sends a running walker to
wait for its restart. Every segment that the walker emits is at most
``PIECE`` (512 ns) long, asserted by ``lq_gate_chk``.

19 Stream gate start time engine (lq_psfp_sgate_engine inside lq_psfp_sgate)
=============================================================================

The engine takes one gate at a time, restarts before changes, and computes
the start time of the gate's next list as in the design of the stream gates.
Its ports are listed below. Gate vectors hold one bit per gate.

.. list-table:: lq_psfp_sgate_engine ports
   :header-rows: 1
   :widths: 24 6 8 62

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``, ``rst_n``
     - in
     - 1, 1
     - Core clock and reset.
   * - ``time_step``
     - in
     - 1
     - A time step in this cycle. The engine drops its gate and goes idle.
   * - ``init_done``, ``init_cfg``
     - in
     - 1, 1
     - The initial sweep has ended, and it holds the admin RAM in this cycle.
   * - ``restart``, ``restart_ready``, ``requested``
     - in
     - 128 each
     - Gates that must restart, that have a restart row waiting for the
       sweep, and that have a change request.
   * - ``list``
     - in
     - 128
     - Gates with an operational list, whose old cycle time counts in a change.
   * - ``step_time``, ``from_step``
     - in
     - 64, 1
     - Schedule count at the last step, and whether the chosen gate's change
       is timed from it.
   * - ``gate``, ``restart_run``
     - out
     - 7, 1
     - Gate in work and whether its job is a restart.
   * - ``walk_req``, ``walk_ack``, ``walk_row``
     - out, in, in
     - 1, 1, 399
     - Read of the gate's walk row from the sweep, held until acknowledged.
   * - ``cfg_read``, ``cfg_rdata``
     - out, in
     - 1, 277
     - Read of the gate's admin row, data in the next cycle.
   * - ``next_req``, ``next_ack``, ``next_row``
     - out, in, out
     - 1, 1, 213
     - Write of the next-list row (list fields and start time), held until
       acknowledged.
   * - ``done``, ``refuse``
     - out
     - 1, 1
     - Pulse when the row is written, and when a change is refused for a bad
       list or a base too far from its start.
   * - ``error``
     - out
     - 1
     - Registered refusal, the GATE_ERROR cause.

20 MAC table row rule (lq_fwd_mact_rule inside lq_fwd_mact)
===========================================================

The rule gives the new row and the outcome of one engine operation on the
row it read. It is combinational. Its ports are listed below.

.. list-table:: lq_fwd_mact_rule ports
   :header-rows: 1
   :widths: 24 6 8 62

   * - Port
     - Dir
     - Width
     - Function
   * - ``kind``
     - in
     - 3
     - Operation (``LQ_MTBL_*``: learn, insert, delete, lookup, read, flush,
       age, bad).
   * - ``row``
     - in
     - 304
     - The set's four ways as read, after the write bypass.
   * - ``key``, ``data``
     - in
     - 60, 16
     - Key {VID, MAC} and data word of the operation (the port for a learn).
   * - ``index_way``
     - in
     - 2
     - Way named by a read by index.
   * - ``match``, ``free``
     - in
     - 4, 4
     - Ways whose valid key equals ``key``, and invalid ways.
   * - ``new_row``, ``new_write``
     - out
     - 304, 1
     - Row to write back and whether it must be written.
   * - ``outcome_ok``, ``outcome_fail``, ``outcome_way``
     - out
     - 1, 1, 2
     - Result of a register operation and its way.
   * - ``removed``, ``added``, ``learned``
     - out
     - 3, 1, 1
     - Entries removed and added, and a new learned entry, for the counters.

