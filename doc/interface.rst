===========================================
Lacquer-TSN interface specification
===========================================

1 Overview
==========

Lacquer-TSN is an eleven-port, output-queued, store-and-forward Ethernet
switch for time-sensitive networks. Ports 0 to 7 are 1 Gb/s GMII ports, ports
8 and 9 are 10 Gb/s XGMII ports and port 10 is a 64-bit AXI4-Stream host port.
All ports share one packet buffer of 16,384 chunks of 32 bytes. Every output
port has eight queues, one per traffic class, with IEEE 802.1Qbv gate control
lists and strict-priority transmission selection. Stream identification,
per-stream filtering and policing and a credit shaper can be removed at build
time. One time base drives gates, launch, timestamps and policing.

This document states what is seen at the ports and registers of ``lq_top``.
It is the reference for the testbench and the transaction-level model. The
register offsets are those of the C header ``sw/lq_regs.h``, which is part of
this specification. Where frames or requests meet on one resource, the
outcome is stated, or the order is stated to be free.

1.1 Terms
---------

The following terms are used throughout.

.. list-table:: Terms
   :header-rows: 1
   :widths: 25 75

   * - Term
     - Meaning
   * - frame length
     - Bytes from the first destination address byte to the last FCS byte.
   * - stored length
     - Frame length less the 4 FCS bytes. Frames are stored without FCS.
   * - egress length
     - Stored length of a copy after the tag edit of its egress port
       (section 11.2): 4 more when a tag is inserted, 4 less when one is
       removed. Padding and FCS are not included.
   * - core cycle
     - One period of ``clk``, nominally 3.003 ns (333 MHz).
   * - schedule count
     - The PTP time in nanoseconds, seconds x 10^9 + nanoseconds, modulo 2^64.
   * - monotonic count
     - A 32-bit nanosecond count advanced like the PTP time but never stepped.
   * - queue
     - One of 88 output queues, numbered q = port x 8 + class.
   * - copy
     - One admitted destination of a frame. A frame has one copy per port it is queued to.

2 Ports
=======

2.1 Parameters
--------------

The top level has two build parameters.

.. list-table:: Build parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``LQ_HAS_PSFP``
     - 1
     - Stream identification, stream filters, stream gates and flow meters present.
   * - ``LQ_HAS_CBS``
     - 1
     - Credit shaper present in front of every queue.

The default build has both, the reduced build has neither. ``LQ_CAPABILITY``
reports the build. In the reduced build the registers of the missing features
answer SLVERR and no frame is filtered, policed or shaped.

2.2 Signals
-----------

The signals of ``lq_top`` are listed below. Bus bit group i belongs to port i
(GMII) or to port 8 + i (XGMII).

.. list-table:: Top-level signals
   :header-rows: 1
   :widths: 28 8 10 54

   * - Signal
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Core clock, 333 MHz.
   * - ``rst_n``
     - in
     - 1
     - Core reset, active low, asserted asynchronously.
   * - ``gmii_rx_clk``, ``gmii_rx_rst_n``
     - in
     - 8, 8
     - Receive clock (125 MHz) and reset of ports 0 to 7.
   * - ``gmii_rxd``, ``gmii_rx_dv``, ``gmii_rx_er``
     - in
     - 64, 8, 8
     - GMII receive data, valid and error.
   * - ``gmii_tx_clk``, ``gmii_tx_rst_n``
     - in
     - 8, 8
     - Transmit clock (125 MHz) and reset of ports 0 to 7.
   * - ``gmii_txd``, ``gmii_tx_en``, ``gmii_tx_er``
     - out
     - 64, 8, 8
     - GMII transmit data, enable and error. ``gmii_tx_er`` is high only on
       the byte that ends a frame cut off (section 11.5).
   * - ``xgmii_rx_clk``, ``xgmii_rx_rst_n``
     - in
     - 2, 2
     - Receive clock (156.25 MHz) and reset of ports 8 and 9.
   * - ``xgmii_rxd``, ``xgmii_rxc``
     - in
     - 128, 16
     - XGMII receive data and control, 64 bits and 8 control bits per port.
   * - ``xgmii_tx_clk``, ``xgmii_tx_rst_n``
     - in
     - 2, 2
     - Transmit clock (156.25 MHz) and reset of ports 8 and 9.
   * - ``xgmii_txd``, ``xgmii_txc``
     - out
     - 128, 16
     - XGMII transmit data and control.
   * - ``s_axis_*``
     - in
     - 64 data
     - Host frames into the switch (section 14).
   * - ``m_axis_*``
     - out
     - 64 data
     - Frames to the host (section 14).
   * - ``s_axil_*``
     - in/out
     - 32 data
     - AXI4-Lite register slave, 16-bit byte address (section 15).
   * - ``pps_out``
     - out
     - 1
     - Pulse per second, core clock domain.
   * - ``evt_in``
     - in
     - 4
     - Asynchronous event inputs, stamped by the time base.
   * - ``irq``
     - out
     - 1
     - Interrupt, high while any unmasked sticky cause is set.

Every clock may run within ±100 ppm of nominal, and every clock is
independent of every other. A port clock may stop only while the reset of its
own domain is asserted. The XGMII lane k is data bits [8k+7:8k] with
control bit k. A frame starts with the start character 0xFB in lane 0 or
lane 4. The terminate character is 0xFD, idle is 0x07 and error is 0xFE.

3 Clocks and resets
===================

The design has 21 clock domains: the core, and a receive and a transmit
domain for each Ethernet port. Each domain has its own reset, asserted
asynchronously and released through a synchronizer in that domain. A reset
of one domain clears only that domain's state, and every crossing between
two domains is held in reset while either of its two domains is in reset. A
domain that keeps running sees the other domain's reset through a
synchronizer and clears its side of the crossing synchronously, so no flop of
a running domain is cleared asynchronously.

The effect of each reset alone is given in the table below.

.. list-table:: Reset of one domain
   :header-rows: 1
   :widths: 20 80

   * - Reset
     - Effect
   * - core ``rst_n``
     - All core state is cleared. The MAC table, VLAN table, group masks,
       stream table, filters and counters are swept clear after release, then
       ``LQ_STATUS[0]`` (init done) is set and the INIT_DONE interrupt cause
       is raised, 4,096 to 4,200 core cycles after release. The VLAN table's
       sweep of 4,096 cycles is the longest. The buffer's multicast done
       counts are cleared in the background while frames pass, and this
       sweep ends 16,384 core cycles after release when no multicast copy is
       read. A chunk not yet swept is not handed out, so while multicast
       reads hold the sweep back and the swept chunks are in use, a frame is
       dropped with reason PPD although ``LQ_BUF_FREE`` counts free chunks.
       Until init done receive MACs discard whole frames, transmit MACs take
       no frame and send idle, and ``s_axis_tready`` is low. The AXI4-Lite
       slave accepts no transfer during reset or in the first two cycles
       after its release, and accepts transfers after that, so software can
       poll ``LQ_STATUS``. Software must wait for init done before it starts
       a table operation or sends frames.
   * - port receive reset
     - The frame being received is lost. The core sees it end with status
       ABORT, drops it with reason RX_ABORT and frees its chunks. A frame is
       being received from the first rx clock edge after the edge that
       samples its SFD (XGMII: the word holding it). A reset asserted before
       that edge may lose the frame without any record. A frame whose last
       byte was sampled at least 32 ns before the reset is asserted is
       already received and reaches the core whole, also while the core has
       not yet taken its words. A frame whose last byte was sampled less than
       32 ns before the reset either reaches the core whole or ends with
       ABORT. After release the port receives again from the next preamble,
       once the core has taken every word received before the reset.
   * - port transmit reset
     - The frame on the wire is cut off, and the frames waiting whole in the
       transmit FIFO are lost. Each of them is counted in
       ``LQ_RMON_TX_ABORT``. A frame that egress was still handing to the
       MAC is also counted in ``LQ_EGR_ABORTS``, and the rest of it is read
       from the buffer and discarded, and its chunks are released. While the
       transmit domain is in reset, the port's queues hold their frames, no
       frame is selected, and residence-bound drops continue. Selection
       resumes once the crossing is usable again.

No port accepts a transfer while the logic behind it is in reset. A crossing
is usable again within 20 cycles of the clock of the domain released later,
and 4 cycles of the other clock, after the later of the two releases, so a
frame whose preamble starts 20 receive clocks plus 4 core cycles after a
receive reset is released is received. After a
receive reset the receive crossing of the port also waits until the core has
taken every word received before the reset, which takes longer only while the
buffer holds back that port's receive stream. A frame whose preamble starts
on a GMII or XGMII port before the crossing is usable is discarded whole and
is not counted, because the counters are in the core domain.

4 Frame reception
=================

4.1 Receive MAC
---------------

A GMII frame is a preamble of 0x55 bytes ending with the SFD 0xD5 while
``gmii_rx_dv`` is high, followed by the frame and its FCS. An XGMII frame
starts with 0xFB, then six 0x55 bytes and the SFD 0xD5, and ends at the
terminate character. The MAC checks and strips the FCS and gives every frame
one end status, checked in the order of the table below. The first that
applies is the frame's status.

.. list-table:: Receive end status
   :header-rows: 1
   :widths: 15 45 20 20

   * - Status
     - Condition
     - Drop reason
     - RMON counter
   * - OFLOW
     - Receive FIFO full; the frame is truncated
     - OVERFLOW
     - ``RX_OVERFLOW``
   * - ABORT
     - Receive reset during the frame
     - RX_ABORT
     - ``RX_ABORT`` (counter 28)
   * - PHY
     - ``gmii_rx_er`` high, or an XGMII error character, inside the frame
     - PHY
     - ``RX_PHY``
   * - OVER
     - Frame length above ``LQ_MAC_MAXLEN`` (reset 1,522)
     - OVERSIZE
     - ``RX_OVERSIZE``
   * - RUNT
     - Frame length below 64
     - RUNT
     - ``RX_RUNT``
   * - FCS
     - FCS does not match
     - FCS
     - ``RX_FCS``
   * - OK
     - none of the above
     - none
     - ``RX_FRAMES``, ``RX_OCTETS``, size bin, broadcast or multicast

A frame longer than the maximum is received to its end but stored only up to
the maximum length. Every frame with a status other than OK is dropped at
commit with the reason shown and counted once in ``LQ_BUF_DROP`` of its
ingress port, except a runt of 36 bytes or fewer. The MAC drops such a runt
itself, so that a flood of short runts cannot take the header pipeline from
other ports, and it is counted in ``RX_RUNT`` only. Every runt is counted in
``RX_RUNT``. ``RX_OCTETS`` counts the frame length of OK frames. The size
bins count OK frames by frame length: 64, 65 to 127, 128 to 255, 256 to 511,
512 to 1,023 and 1,024 to the maximum. ``RX_MCAST`` and ``TX_MCAST`` count
multicast destinations other than broadcast. A GMII frame starts after zero or
more 0x55 bytes and the SFD. A frame with any other byte before the SFD, or
whose carrier ends before an SFD, is not received and is counted in
``RX_PREAMBLE``. Every such frame is counted, also when several arrive
close together with ``gmii_rx_dv`` low for at least two cycles between
them. An XGMII frame whose start character lies in the word of
the previous frame's terminate, a gap below the 5 bytes that IEEE 802.3
allows at a receiver, is not received and is counted in ``RX_PREAMBLE``.
Every frame after a gap of 5 bytes or more is received. A start in a later
word than the terminate is received, whatever the gap.

``LQ_MAC_MAXLEN`` holds 11 bits, so the maximum length is at most 2,047
bytes and a stored frame at most 2,043 bytes. ``LQ_MAC_MAXLEN`` must be 64
or more. A tag inserted at egress
(section 11.2) thus gives at most 2,047 bytes, which the egress length
holds. ``LQ_MAC_MAXLEN`` is read by the receive clock domain without a
handshake. It must be changed only while the port's receive is disabled
(``LQ_MAC_CTRL[0]`` = 0). A disabled receive discards whole frames and
counts them nowhere. RMON counter 27 counts frames passed on without a
stamp, because their SFD event was lost, and counter 28 frames cut off by a
receive reset. Counters 29 to 31 read as 0.

4.2 Line rate
-------------

Every Ethernet port receives at full line rate at every frame length from 64
to 1,522 bytes with the minimum gap of 12 bytes (XGMII: an average of 12 with
deficit idle count), on all ten ports at once, with no receive FIFO overflow.
The receive FIFO of a port overflows only when the buffer cannot accept the
port's frames, which this design never causes.

5 Classification
================

5.1 Tags
--------

The parser reads the frame after the source address. A tag is recognized by
its TPID: 0x8100 is a C-tag, and the value of ``LQ_PARSE_STAG_TPID`` (reset
0x88A8) is an S-tag. The frame has zero, one or two tags. A second tag is
recognized only as a C-tag following an outer tag. The outer tag, if any,
gives the VID, PCP and DEI. An untagged frame, or one whose outer VID is 0
(priority-tagged), takes the port's PVID (``LQ_PARSE_CFG[11:0]``, reset 1).
An untagged frame takes the port's default PCP (``LQ_PARSE_CFG[14:12]``,
reset 0). The EtherType is the two bytes after the last tag.

5.2 Traffic class
-----------------

The class is ``LQ_PARSE_PCP_MAP`` of the ingress port indexed by PCP: the
class of PCP i is bits [3i+2:3i]. The reset map is the identity. Class 7 has
the highest priority. A host frame with the direct flag takes the class of
its ``tuser``.

5.3 PTP frames
--------------

A frame whose EtherType equals ``LQ_PARSE_PTP_ETYPE`` (reset 0x88F7) is a PTP
frame. Its message type is the low nibble of the first byte after the
EtherType and its sequence id is bytes 30 and 31 after the EtherType, most
significant byte first. PTP frames of an Ethernet port enter the port's
receive timestamp FIFO (section 12.4) and are marked PTP on the host stream.

6 Forwarding
============

6.1 VLAN table
--------------

The VLAN table has 4,096 entries, one per VID, each with a member set and an
untagged set of 11 ports. Reset clears every entry. A frame whose ingress
port has ingress filtering enabled (``LQ_FWD_PORT(p)[2]``, reset 1) and is
not a member of the frame's VID is dropped with reason VLAN. The untagged set
decides the egress tag edit (section 11.2).

6.2 Port forwarding state
-------------------------

A port whose forwarding bit (``LQ_FWD_PORT(p)[0]``, reset 1) is clear
receives no frame into the buffer (reason PORT_OFF) and is removed from every
destination set.

6.3 MAC table
-------------

The MAC table holds 8,192 entries in 2,048 sets of four ways. The key is the
MAC address and the VID. The set is the XOR of the six 11-bit fields of the
66-bit value {6'b0, VID, MAC}, with the MAC address in bits 47:0 and its
first byte in bits 47:40, as in ``LQ_MACT_KEY0`` and ``LQ_MACT_KEY1``. An
entry holds the key, a port or a group index, a group flag, a static flag, an
age flag and a valid flag. A lookup matches a valid entry with an equal key.
Software reaches the table through ``LQ_MACT_*`` with the operations of the
table below.

.. list-table:: MAC table operations
   :header-rows: 1
   :widths: 15 85

   * - Operation
     - Effect
   * - insert
     - Updates the entry with the key if present, else takes the lowest
       invalid way of the set. Fails, with ``LQ_MACT_STATUS[2]``, when all
       four ways are valid and none has the key.
   * - delete
     - Invalidates the entry with the key. Not found is reported, not an error.
   * - lookup
     - Returns the data and index of the entry with the key.
   * - read
     - Returns key and data of the entry at an index (set x 4 + way).
   * - flush
     - Invalidates every valid entry whose static flag is clear.

6.4 Destination set
-------------------

The destination set of a frame is found as follows.

1. A host frame with the direct flag takes the mask of its ``tuser``. No
   MAC table lookup, learning or VLAN ingress filtering applies to it.
   Stream identification, filtering and policing still apply.
2. A unicast destination found in the table goes to the entry's port. A
   multicast destination found with the group flag goes to the group mask
   (256 masks, ``LQ_GRP_*``). Any other destination (broadcast, unknown
   unicast, unknown multicast) is flooded to the members of the frame's VLAN.
3. The set is reduced to members of the VLAN (not for direct frames) and to
   forwarding ports, and the ingress port is removed.
4. An empty set drops the frame with reason NO_DEST.

6.5 Learning and aging
----------------------

Learning is enabled by ``LQ_FWD_CTRL[0]`` and per port by
``LQ_FWD_PORT(p)[1]``, independently of the port's forwarding bit, so a port
that does not forward can still learn. A frame with a unicast source address asks to learn
when its source is missing, is on another port, or has its age flag clear.
The request is carried with the frame and issued at commit only if the frame
passes its receive checks (status OK), so a frame with a bad FCS never
changes the table. A frame dropped later for another reason (port off, VLAN,
no destination, admission, policing) still issues its request. A learn takes
effect at most 1 us after the frame's last byte has entered the pins, so a
frame whose first byte enters 1 us or more after another frame's last byte
is forwarded with that frame's learn applied. A learn request
re-reads the set, then moves a dynamic entry to the new port and sets its age
flag, or inserts the key into the lowest invalid way. A static entry is never
changed by learning. A full set refuses the request, counts
``LQ_FWD_LEARN_FAIL`` and raises LEARN_FAIL. Learn requests wait in a queue
of 16. A request that finds the queue full is refused and counted in
``LQ_FWD_LEARN_FAIL`` too. Two frames with the same new source never insert
it twice.

The aging sweep, enabled by ``LQ_FWD_CTRL[1]``, visits one set every
``LQ_FWD_AGE_STEP`` core cycles, so every entry is visited once every
2,048 x AGE_STEP cycles. A dynamic entry with its age flag set has it
cleared, and one with its age flag clear is removed and counted in
``LQ_FWD_AGED``. An entry therefore lives between one and two sweep periods
after its last refresh. Values of ``LQ_FWD_AGE_STEP`` below 16 act as 16,
the rate at which the table can serve the sweep while learning and
register operations also use it. A visit is made at most 16 core cycles
after its nominal time, and the delay does not accumulate. While a flush
runs, the sweep pauses and resumes when the flush ends.

A learn request, a visit of the aging sweep and a register operation on the
same set are served one after the other in the order they reach the table.
Their order is free. Each sees the other's result.

7 Stream identification, filtering and policing
===============================================

These functions exist in the default build only.

7.1 Stream identification
-------------------------

The stream table holds 1,024 entries in 256 sets of four ways, keyed by MAC
address, VID and a source flag. The set is the XOR of the eight bytes of the
64-bit value {3'b0, source flag, VID, MAC}, with the MAC address placed as in
section 6.3. A frame is first looked up by its destination address and VID
(source flag 0), then, on a miss, by its source address and VID (source flag
1). A hit gives the frame's stream handle (8 bits). A frame with no hit is
unidentified and bypasses filtering and policing. Software uses ``LQ_STR_*``
with the operations of section 6.3 except flush.

7.2 Stream filters
------------------

The stream handle selects one of 256 filters. Each filter has a maximum SDU
(compared with the stored length, 0 = no limit), a meter enable and index, a
stream gate enable and index, and a block-on-oversize flag. A frame over the
maximum SDU is dropped with reason SDU. With block-on-oversize set, it also
sets the filter's blocked flag, after which every frame of the filter is
dropped with reason SDU until software clears the flag. A frame whose SFD
arrived before the flag was set may pass.

Each filter has the five 32-bit counters of IEEE 802.1Qci, which wrap and
clear only on reset. They count at commit. Every committed frame of the
filter counts in MATCH and, by its drop reason, in one more counter: PASS when
it is kept, SDU for reason SDU, GATE for SGATE and METER for METER. A frame
dropped for another reason counts in MATCH only. The counters count only
frames that reach the filter without an earlier drop reason (port off, VLAN,
no destination). A kept frame whose copies are then all refused for their
queue maximum SDU (section 9.5) still counts in PASS.

No count is ever lost. Counts wait in a queue of 32 commits and are applied
at one commit every two core cycles. That covers every commit pattern of the
switch, because at most 26 frames can wait for commit and frames enter the
header pipeline at most once every four cycles, so no more than
26 + n / 4 filtered commits fall into any n consecutive cycles. A write of
``LQ_FLT_CNT_ADDR`` fetches the counter it names into ``LQ_FLT_CNT_DATA``,
with ``LQ_FLT_STATUS[0]`` set until the value is there. The value includes
every commit made at least 80 core cycles before the write, and a later
commit may or may not be included.

7.3 Stream gates
----------------

Each of the 128 stream gates opens or closes the frames of the filters that
name it, and can give them an internal priority value (IPV). A gate has a
control word, an administrative configuration and an operational
configuration. The control word takes effect when it is written. The
administrative configuration (base time, cycle time, cycle extension, list
and change time) is written by software and becomes the operational one at a
change. Base and change times are 64 bits in the schedule count, cycle time
and extension are 32-bit nanoseconds.

A list is a run of ``count`` consecutive entries of a shared pool of 1,024
entries, starting at entry ``first`` (``LQ_SG_LIST``). Lists may overlap and
share entries. A pool entry holds a state (open or closed), an IPV (0 to 7)
with a valid bit and an interval in nanoseconds (``LQ_SGP_DATA0`` and
``LQ_SGP_DATA1``).

The control word ``LQ_SG_CTRL`` holds the fields below. It resets to 0x2, so
after reset every gate is disabled and open without an IPV.

.. list-table:: Stream gate control word
   :header-rows: 1
   :widths: 12 22 66

   * - Bits
     - Field
     - Meaning
   * - 0
     - enable
     - The gate follows its operational list. When clear, the gate takes the
       fixed state and IPV of this word, and its list, if any, runs on unseen.
   * - 1
     - initial open
     - State of the disabled gate, 1 = open.
   * - 4:2
     - initial IPV
     - IPV of the disabled gate.
   * - 5
     - IPV valid
     - The disabled gate gives its initial IPV.
   * - 6
     - close on invalid receive
     - A frame that finds the gate closed latches the gate closed.

**Gate state.** The operational list runs like a port gate list of section
10.1. Cycles start at base + n x cycle. Within a cycle the entries apply in
order for their intervals. The last entry holds to the end of the cycle,
whatever its interval. The entry that crosses the cycle end is cut there and
later entries are not used in that cycle. Any other entry of interval 0 never
applies. The list unrolled in this way, together with the changes and
restarts below, is a sequence of segments, each with a start, an end and the
state and IPV of its entry.

The state and IPV that a frame finds are decided in this order:

1. A gate whose invalid-receive latch is set is closed.
2. A disabled gate has the state and IPV of ``LQ_SG_CTRL``.
3. An enabled gate without an operational list, or restarting after a time
   step, is closed.
4. Otherwise the gate has the state and IPV of the segment in effect at the
   frame's ingress time. A closed segment gives no IPV, and an open entry
   gives its IPV only when the entry's IPV valid bit is set.

**Frames.** A frame whose filter has the gate enable set is evaluated at its
ingress time t, which is its SFD timestamp in the schedule count. A frame
without an earlier drop reason (PORT_OFF, VLAN, NO_DEST) that finds the gate
closed is dropped with reason SGATE, which takes precedence over SDU, the
blocked flag included. With ``LQ_SG_CTRL[6]`` set, such a frame also sets the
gate's invalid-receive latch (``LQ_SG_STATUS[2]``). The latch holds the gate
closed until software writes ``LQ_SG_CMD`` with bit 2 set for the gate. A
frame with an earlier drop reason neither counts as arriving at the gate nor
sets the latch.

A frame that finds the gate open with an IPV takes the IPV as its class.
Admission (section 8.2) then uses the reserves and thresholds of queue
port x 8 + IPV at every destination port, and the frame joins that queue. The
frame's PCP is kept, and a PCP rewrite at egress (section 11.2) uses the new
class. A frame that finds the gate open without an IPV keeps its class.
Frames of unidentified streams and of filters without the gate enable are not
affected by any gate.

The hardware derives t as the schedule count at the evaluation less the
monotonic time since the SFD stamp. The two are equal unless a time step or
set falls between the SFD and the evaluation.

**Exactness.** The hardware keeps for every gate its current segment, the
state of the segment before it and the state of the segment after it, and
updates them in a sweep that visits every gate within 1 us. The state a
frame finds is the state at t exactly when all of these hold:

* no segment that starts or ends within 2 us of t is shorter than 1 us,
* the gate has not run two consecutive segments shorter than 1 us since its
  last restart,
* the frame reached the gate within 1 us of its SFD. This holds on ports 0 to
  9 while the header arbiter serves every port within 400 ns, and for host
  frames whose first three beats arrive in consecutive cycles,
* no time step or set falls between 2 us before t and the evaluation.

Otherwise the outcome is free: the frame finds closed, or the state and IPV
of some segment of the gate's current or previous list.

**Change.** Software writes the control word and the administrative
configuration by setting ``LQ_SG_ADDR`` and the data registers and writing
``LQ_SG_CMD`` with bit 0 set. A command with bit 1 set also writes them (bit 0
is then ignored) and requests a change. Let Q be the schedule count when the
command reaches the unit, a few core cycles after its AXI write, and C_old the
operational cycle time (0 when the gate has no operational list). The change
takes effect at S, where

* T = max(change time, Q + 65,536 ns + 2 x C_old),
* S = base if base >= T, else the first base + n x cycle at or after T.

The request is refused, and GATE_ERROR is raised, when the cycle time is 0,
the count is 0, first + count exceeds 1,024, or base lies 2^62 ns or more
before, or more than 2^62 ns after, T. Nothing is then pending.

Until S the old list runs, or the gate stays closed if it had no list. Let B
be the last start of an old cycle before S. If S - B is less than both the
old cycle extension and the old cycle time, the old cycle that ends at B is
extended: its final segment holds until S, and the cycle that would start at
B does not start. Otherwise the cycle that starts at B is cut at S. The old
cycle extension is the one written with the request that installed the old
list. At S the new list starts its first cycle. The operational configuration
then becomes a copy of the administrative one, which stays as written. This
differs from the port gates, which swap banks. Because S lies at least two
old cycles after the request, the extension rule always finds a full old
cycle before B.

``LQ_SG_STATUS[1]`` is set from the request until the time has passed S by at
most 1 us, and GATE_SWITCH is raised when it clears. While it is set, a
write command for the gate writes ``LQ_SG_CTRL`` only, and its
administrative configuration and any change request are ignored. A read
command works as usual.

**Time step.** After a time step or set, every gate with an operational list
restarts in the manner of section 10.3, with 65,536 ns in place of 8,192 ns.
Let X be the schedule count just after the step. The gate is closed from the
step until R, the first cycle start of its operational list at or after
X + 65,536 ns, and then runs its list from R. A change pending at the step
is computed again as if it had been requested at X, so it takes effect more
than one cycle after R. Gates without a list stay closed until a change
installs one.

**Register access while gates run.** ``LQ_SG_CTRL`` and the latch clear take
effect for frames evaluated from the cycle after the command, and a frame
evaluated within 8 core cycles of the command may see either setting. An
administrative write never changes the operational list. A pool entry is
read when the segment before its occurrence begins. A write to an entry
that a running list uses applies from the first occurrence whose preceding
segment begins after the write. For an occurrence whose preceding segment
begins within 1 us of the write, either value may apply. The first entry of
a list that a change or restart starts may be read at any time between the
request (or the step) and the list's start, so the entries of a new list
must be written before its change is requested. Software should write new
lists into entries no running list uses and install them by a change.

A stream gate command (``LQ_SG_CMD``) or pool command (``LQ_SGP_CMD``)
written while its status register shows busy is ignored. A command ends
within 64 core cycles. A read command loads the gate's control word and
administrative configuration, or the pool entry, into the data registers.
``LQ_SG_STATUS`` bits 1 to 3 always show the gate named by ``LQ_SG_ADDR``.

7.4 Flow meters
---------------

Each of the 256 meters is a dual token bucket kept in the virtual-scheduling
form of the generic cell rate algorithm ("Quality of Service Control in
High-Speed Networks", sections 3.1.4 and 3.2.1). The committed bucket has rate
CIR and burst CBS, the excess bucket rate EIR and burst EBS. Each bucket keeps
a theoretical arrival time (TAT), the instant at which the bucket is full
again. A filter with its meter enable set sends every frame to its meter,
unless the frame already has a drop reason from its receive status, the
header pipeline or the maximum SDU (section 9.1). Frames that admission drops
later are metered.

7.4.1 Configuration
^^^^^^^^^^^^^^^^^^^

Software writes ``LQ_MTR_ADDR``, ``LQ_MTR_CIR``, ``LQ_MTR_CBS``,
``LQ_MTR_EIR``, ``LQ_MTR_EBS`` and ``LQ_MTR_CFG``, then writes 1 to
``LQ_MTR_CMD``. Rates are in kbit/s and bursts in bytes, 24 bits each. Writing
0 to ``LQ_MTR_CMD`` reads the meter back into the same registers, with the
marked flag in ``LQ_MTR_CFG[5]``. The configuration bits are listed below.

.. list-table:: LQ_MTR_CFG
   :header-rows: 1
   :widths: 10 20 70

   * - Bit
     - Name
     - Function
   * - 0
     - enable
     - The meter colours, counts and drops frames. A frame of a disabled
       meter passes unchanged and is not counted.
   * - 1
     - colour aware
     - A frame with DEI set in its outer tag arrives yellow.
   * - 2
     - coupling
     - Committed credit that overflows the committed bucket goes to the
       excess bucket.
   * - 3
     - drop on yellow
     - Yellow frames are dropped with reason METER.
   * - 4
     - mark all red
     - After one red frame the meter marks itself, and every later frame is
       red.
   * - 5
     - marked
     - Read only. Set by a red frame while bit 4 is set, cleared by a meter
       write.

When a write is applied, hardware derives the values below from the
programmed ones by a sequential engine. Times are in units u of 2^-16 ns.
Every quotient and product is taken exactly and then rounded down.

.. list-table:: Derived meter values
   :header-rows: 1
   :widths: 22 48 30

   * - Value
     - Rule
     - Range
   * - effective rate R'
     - 0 for a rate of 0, 128 for a rate of 1 to 127, the rate otherwise
     - 0, or 128 to 16,777,215 kbit/s
   * - increment I (u per byte)
     - floor(524,288,000,000 / R'), which is 8 x 10^6 x 2^16 / R'
     - 31,250 to 4,096,000,000
   * - tolerance T (u)
     - min(burst x I, 2^46 - 1)
     - below 2^30 ns
   * - coupling ratio P
     - 0 when CIR' or EIR' is 0, else min(floor(CIR' x 2^16 / EIR'), 2^32 - 1)
     - 0 to 2^32 - 1

A bucket with R' = 0 passes nothing, and so does one with a burst of 0. The
length product L x I stays below 2^43 u (134 ms) and a tolerance below 2^30
ns, a quarter of the monotonic count's range, so no sum overflows and no TAT
runs more than 2^30 ns ahead of the count.

A meter write resets both buckets to full and clears the marked flag. It
changes no counter. After core reset every meter reads as all zeros, is
disabled, and has full buckets.

7.4.2 Colour
^^^^^^^^^^^^

A frame of stored length L (below 2,048) is metered at time t, the monotonic count in
whole nanoseconds in the frame's commit cycle (section 9.1), t x 2^16 in u.
For a bucket with theoretical arrival time X the deficit is
D = max(0, X - t), and D = 0 when the bucket has been full since core reset,
a meter write or expiry (section 7.4.4). The frame conforms to the bucket
when R' is not 0 and D + L x I <= T.

A frame at an enabled meter is coloured in this order:

1. With mark all red and marked both set, the frame is red.
2. In colour-aware mode a frame whose outer tag has DEI set arrives yellow.
   Every other frame, untagged frames included, arrives green.
3. A frame that arrived green and conforms to the committed bucket is green.
4. Otherwise a frame that conforms to the excess bucket is yellow.
5. Otherwise the frame is red. With mark all red set, it sets marked.

A green frame sets the committed TAT to t + Dc + L x Ic. A yellow frame sets
the excess TAT to t + De + L x Ie. A red frame changes neither. Note that
t + D is max(X, t).

With coupling, the committed bucket's overflow since it last became full is
moved to the excess bucket at each frame. The committed bucket has been full
for Δ = t - TATc (in u) when that is positive, and for at least 2^46 u when
it has been full since core reset, a meter write or expiry. The credit is

* C = 0 when P = 0 or Δ <= 0,
* C = 2^46 when Δ >= 2^46,
* C = min(floor(Δ / 2^16) x P, 2^46) otherwise,

and the excess deficit becomes De' = max(0, De - C), which replaces De in
step 4 and in the excess update. The credit is Δ x CIR' / EIR', the
committed bytes that overflowed expressed in excess time. With coupling every green or yellow frame writes both TATs, the
committed TAT to t + Dc (plus L x Ic when green) and the excess TAT to
t + De' (plus L x Ie when yellow), so no credit is given twice. A red frame
still changes neither.

A red frame is dropped with reason METER, and so is a yellow frame when drop
on yellow is set. A yellow frame that is not dropped leaves drop eligible
(section 11.2). A green frame and a frame of a disabled meter leave with
their DEI unchanged.

7.4.3 Counters
^^^^^^^^^^^^^^

Each enabled meter counts its frames in three 32-bit counters, green, yellow
and red, by the colour of 7.4.2, whether or not the frame is then dropped.
Every metered frame increments exactly one counter. The counters wrap and
are cleared only by core reset. A write of ``LQ_MTR_CNT_ADDR`` with a meter and
a colour (colour 3 reads as 0) starts a read. ``LQ_MTR_STATUS[0]`` is set until ``LQ_MTR_CNT_DATA``
holds the count, which includes every frame of that meter committed before
the write and none committed after busy clears.

7.4.4 Time and commands
^^^^^^^^^^^^^^^^^^^^^^^

TATs are held in the 32-bit monotonic count with 16 fractional bits, so they
wrap every 4.29 s. A background sweep visits every meter at least once every
512 core cycles and marks as expired each TAT that lies more than 2^30 ns
behind the count. An expired TAT reads as a full bucket. This is the book's
handling of timestamp overflow (section 5.4.2) with its periodic purge
(section 3.2.4).
A meter therefore behaves exactly as if its times did not wrap, however long
it stays idle, and a reference model may compute in unbounded time.

The commit cycle follows the frame's last byte at the ingress pins by the
decision and commit latency of section 11.4. A top-level test treats a
frame's colour as free when it would differ for some t between the frame's
last byte at the pins and 300 ns later. The unit testbench of the meter has
the exact t.

A meter command or counter read pauses commit, waits until no frame is in
the meter, and is then carried out in one cycle, a counter read in two. A
frame committed before the ``LQ_MTR_CMD`` write is metered with the old
configuration and state, a frame committed after ``LQ_MTR_STATUS[0]`` has
cleared with the new ones, and a frame committed in between with either,
wholly. A meter write ends within
256 core cycles, a meter read and a counter read within 16. Every write of a
meter register while busy is ignored, a command and a counter address
included.

8 Admission
===========

8.1 Pools
---------

The buffer holds 16,384 chunks of 32 bytes. A frame occupies
ceil(stored length / 32) chunks. Each queue has a reserved chunk count
(``LQ_BUF_RES_CHUNK(q)``) and a reserved descriptor count
(``LQ_BUF_RES_DESC(q)``), both reset to 0. The shared pool size S is
16,384 less the sum of reserved chunks less 288 chunks held back. The
chunks held back are never charged. They cover the chunks that belong to
no queue yet, which are the two numbers held by each of the eleven write
engines and the chunks written before a frame's decision, and the chunks of
frames being dropped, which are charged to U without a check (section 8.3)
and can take U past S. Software must keep the reserves at or below
16,384 - 288 - 1,024 in total, and must change a queue's reserves only
while the queue is empty.

A charge of n chunks to a queue takes its unused reserve first and the rest
as the queue's shared occupancy. A release gives back shared occupancy
first. U is the sum of the shared occupancies of all queues, so a multicast
frame counts once for every queue it is charged to, plus the chunks of
dropped frames that are charged to no queue. The idle free count is 16,362,
because every write engine holds two chunk numbers.

8.2 Decision
------------

Admission is decided once per frame when its destinations and class are
known, before the frame occupies more than its first chunks. This is early
packet discard. For each destination queue the frame is admitted when one of
these holds:

* the queue's charged chunks are below its reserved chunk count, or
* the queue's shared occupancy is below T = 2^k x (S - U), with
  k = ``LQ_BUF_DT_SHIFT`` (signed, -8 to 7, reset 0). For negative k,
  S - U is shifted right and the fraction dropped. T is 0 while S - U is not
  positive.

In addition a free descriptor must be available to the queue: within its
reserved descriptor count, or from the port's unreserved descriptors (1,024
per port, 2,048 for ports 8 and 9, less all reserves of the port). A copy
refused by the threshold is counted in ``LQ_BUF_COPY_DROP(p, 0)`` of its
egress port, and one admitted by the threshold but refused for descriptors
in ``LQ_BUF_COPY_DROP(p, 1)``. A copy refused by both counts as refused by
the threshold. A refused copy is counted at the decision, also when its frame
is then dropped at commit for its receive status, SDU or METER. A frame with
no admitted copy is dropped. Its reason, counted once against the ingress
port, is DESC if the highest-numbered destination port was refused for
descriptors, and THRESH otherwise.

8.3 Charging and partial packet discard
---------------------------------------

Chunks are charged to every admitted queue as they are written, and to the
physical pool once. At the frame's last byte every chunk not yet written is
allocated and charged at once, so all charging ends before commit. When the
shared pool cannot take a best-effort frame's remaining chunks, the frame is
dropped at that point with reason PPD and counted in
``LQ_BUF_COPY_DROP(p, 2)`` for each admitted copy. A frame is never dropped
after commit. A queue within its reserve never loses a frame to other
traffic.

A frame with no admitted copy, or with a header pipeline reason (PORT_OFF,
VLAN, NO_DEST, SGATE), is charged to no queue. Its stored chunks are charged
to U once, between its last byte and its commit. The chunks of a frame cut
by PPD that its queues have not taken are charged to U the same way.

The chunks of a dropped frame, and those of a copy refused for its queue
maximum SDU, stay charged until they are released. While traffic flows,
every chunk of a frame dropped at commit is back in the free list within
30,000 core cycles of the commit, unless a time step, or a transmit reset or
transmit-enable clear of a 1G port, came in the 6,000 core cycles before the
commit. Once no frame is being received or committed and no copy is held in
a queue or waiting for removal, the chunks of every dropped frame are back in
the free list within 2,400 core cycles.

8.4 Release timing
------------------

A copy leaves its queue at its dequeue, the core cycle in which its queue
answers selection (section 13.2). Its descriptor counts as free in the
admission decisions by the second core cycle after the dequeue. Its chunks
stay charged to its queue until the egress reads them. Each read releases
one chunk, in frame order, and the queue's charge is one chunk lower from
the next core cycle. The chunk returns to the free list two core cycles
after the release of its last reference. No chunk of a copy is released
before its dequeue.

On an Ethernet port the dequeue comes before the copy's SFD at the pins by
a lead within the bounds below. L is the largest ``LQ_TSEL_LEAD`` of the
port written since the port's previous dequeue, the value at that dequeue
included.

.. list-table:: Lead of a dequeue over the copy's SFD
   :header-rows: 1
   :widths: 30 35 35

   * - Bound
     - 1G port
     - 10G port
   * - Least
     - 100 ns
     - 75 ns
   * - Most
     - max(L, 2.4 us) + 17.2 us
     - max(L, 0.6 us) + 2.2 us

The most lead holds while the port's wire plan pairs with its egress stamps
(section 11.1). A time step, a transmit reset or a transmit-enable clear
ends the pairing for the copies not yet at the pins, and it resumes once the
planned wire of the port has been free for 2,048 ns.

While a copy is sent whole on an Ethernet port, the count of its released
chunks stays within the bounds below. C is the copy's chunk count and b the
count of its bytes past the SFD that have left the pins. A copy cut off at transmit (section
11.5) has the rest of its chunks released as the egress discards them.

.. list-table:: Released chunks of a copy being sent
   :header-rows: 1
   :widths: 30 35 35

   * - Bound
     - 1G port
     - 10G port
   * - Least
     - min(C, 1 + floor(b / 32))
     - min(C, 1 + floor(b / 32))
   * - Most
     - 8 + floor(b / 32)
     - 9 + floor(b / 32)

Bound checkers assert the release bounds of sections 8.3 and 8.4 in every
whole-switch test of ``make test``.

9 Commit, drops and queues
==========================

9.1 Commit
----------

At its last byte a frame is committed. One frame is committed per cycle, the
host and 10G ports first, then the 1G ports round-robin. Two frames whose
filters name the same meter are committed at least two cycles apart: a frame
whose meter is that of the frame committed in the previous cycle waits one
cycle, and a frame of another port may take that cycle. A meter command or
counter read (section 7.4.4) pauses commit for at most 8 cycles. A committed frame is
dropped, in this order of precedence, for its receive status, its header
pipeline reason (PORT_OFF, VLAN, NO_DEST, SGATE), SDU, METER, its admission
reason (THRESH, DESC), PPD and QUEUE_SDU. A surviving frame is appended to
the tail of the queue of its class at every admitted port whose maximum SDU
(section 9.5) it does not exceed, all in the same cycle. The class is the one
given by the stream gate's IPV where section 7.3 replaces it.

9.2 Drop reasons
----------------

Every dropped frame or copy increments exactly one counter of the table
below, except a runt of 36 bytes or fewer from an Ethernet port, which the MAC
drops and counts in ``RX_RUNT`` only (section 4.1). The reason codes are those
of ``sw/lq_regs.h``.

.. list-table:: Drop reasons
   :header-rows: 1
   :widths: 6 16 48 30

   * - Code
     - Name
     - Cause
     - Counter
   * - 1
     - FCS
     - FCS error
     - ``LQ_BUF_DROP(ingress, 1)``
   * - 2
     - RUNT
     - frame shorter than 64 bytes (a host frame shorter than 60 bytes), not
       one of 36 bytes or fewer from a MAC, which the MAC drops itself
     - ``LQ_BUF_DROP(ingress, 2)``
   * - 3
     - OVERSIZE
     - frame longer than ``LQ_MAC_MAXLEN``
     - ``LQ_BUF_DROP(ingress, 3)``
   * - 4
     - PHY
     - receive error signalled by the PHY
     - ``LQ_BUF_DROP(ingress, 4)``
   * - 5
     - OVERFLOW
     - receive FIFO overflow
     - ``LQ_BUF_DROP(ingress, 5)``
   * - 6
     - RX_ABORT
     - receive reset during the frame
     - ``LQ_BUF_DROP(ingress, 6)``
   * - 7
     - PORT_OFF
     - ingress port not forwarding
     - ``LQ_BUF_DROP(ingress, 7)``
   * - 8
     - VLAN
     - ingress filtering
     - ``LQ_BUF_DROP(ingress, 8)``
   * - 9
     - NO_DEST
     - empty destination set
     - ``LQ_BUF_DROP(ingress, 9)``
   * - 10
     - SDU
     - maximum SDU exceeded or stream blocked
     - ``LQ_BUF_DROP(ingress, 10)``, filter counter
   * - 11
     - SGATE
     - stream gate closed
     - ``LQ_BUF_DROP(ingress, 11)``, filter counter
   * - 12
     - METER
     - flow meter red, or yellow with drop-on-yellow
     - ``LQ_BUF_DROP(ingress, 12)``, filter counter
   * - 13
     - THRESH
     - no copy admitted, last refusal by the threshold
     - ``LQ_BUF_DROP(ingress, 13)``
   * - 14
     - DESC
     - no copy admitted, last refusal for descriptors
     - ``LQ_BUF_DROP(ingress, 14)``
   * - 15
     - PPD
     - shared pool ran out before the last byte
     - ``LQ_BUF_DROP(ingress, 15)``
   * - 16
     - RESIDENCE
     - copy older than its queue's residence bound
     - ``LQ_OQ_RES_DROPS(q)``
   * - 17
     - TIME_STEP
     - held copy discarded by a time step
     - ``LQ_EGR_STEP_DROPS`` of the egress port
   * - 18
     - TX_ABORT
     - copy cut off by a transmit reset or by clearing ``LQ_MAC_CTRL[1]``
       while egress was handing it to the MAC, or taken by egress and not
       yet started then (section 11.5 for ``TX_ABORT`` of the MAC), or
       handed to the host port while ``LQ_HOST_CTRL[1]`` is clear
       (section 14.2)
     - ``LQ_EGR_ABORTS`` of the egress port
   * - 19
     - QUEUE_SDU
     - copy longer than its queue's maximum SDU (section 9.5)
     - ``LQ_BUF_COPY_DROP(egress, 3)`` for each copy, and
       ``LQ_BUF_DROP(ingress, 19)`` for a frame with no copy left

9.3 Order
---------

Frames of one queue leave in the order they were appended. Frames from one
ingress port to one queue are appended in arrival order. Frames from
different ingress ports that commit in the same cycle window are appended in
commit order, which follows the arbitration of 9.1. Two frames whose last
bytes arrive on different ports within 24 core cycles of each other may
therefore be appended in either order, and the testbench treats that order
as free. The arrival of a host frame is its last accepted beat on
``s_axis``. Queues of one port and different classes have no order between
them.

9.4 Residence bound
-------------------

Each queue has a residence bound (``LQ_OQ_BOUND(q)``, in units of 64 ns, 0 =
none, at most 2^23 - 1 units, about 0.53 s). The arrival time of a frame is
its ingress SFD stamp in the monotonic count. Every cycle each port compares
the arrival time of the head of each of its queues with the monotonic count.
A head older than its bound is removed from the queue, counted in
``LQ_OQ_RES_DROPS(q)`` with reason RESIDENCE, raises the RESIDENCE cause, and
its chunks are released. The next head is checked from the next cycle. A head
that transmission selection has chosen is not removed. A frame is therefore
either sent, or removed within 2 us after its age passes the bound. This is
Active Drop Queue's removal of expired real-time packets, from "Supporting
Excess Real-Time Traffic with Active Drop Queue". Arrival times are compared
by modular difference, as the RAM-based search engine of "Quality of service
control in high-speed networks" handles timestamp overflow.

9.5 Queue maximum SDU
---------------------

Each queue has a maximum SDU (``LQ_BUF_MAX_SDU(q)``, in bytes, 0 = no limit,
reset 0), as the queueMaxSDU of IEEE 802.1Q for scheduled traffic. It is
checked at commit, once for every admitted copy, against the copy's egress
length. A copy whose egress length is greater than the maximum SDU of its
queue is not appended and is counted in ``LQ_BUF_COPY_DROP(p, 3)`` of its
egress port p. A copy whose egress length equals the maximum SDU is
appended. The other copies of the frame are appended as usual.

The check comes last in the precedence of section 9.1, so only copies of a
frame that no other reason drops are checked and counted. When every
admitted copy is refused, the frame is dropped with reason QUEUE_SDU (19)
and counted once in ``LQ_BUF_DROP(ingress, 19)``, besides the count of each
copy. The frame has then already passed its stream filter and meter, so the
meter has taken its tokens and the filter counts it in PASS (section 7.2).

A write of ``LQ_BUF_MAX_SDU`` applies to every copy committed after the write
response. A copy committed while the write is in progress may be checked
against the old or the new value. The chunks of a refused copy stay charged
to its queue until the buffer has released them, within the same time as
those of a dropped frame. Both builds have the check.

10 Gate control lists
=====================

10.1 Lists
----------

Each port has an operational and an administrative gate control list of up
to 128 entries. An entry holds an 8-bit gate mask (bit c open for class c)
and an interval in nanoseconds. A list runs in cycles of ``CYCLE`` ns that
start at base + n x cycle for integer n, all in the schedule count. Within a
cycle the entries apply one after the other for their intervals. When the
intervals end before the cycle does, the last entry's state holds to the end
of the cycle. When they run past the end of the cycle, the list is cut at
the cycle end. An entry with interval 0 is skipped.

While ``LQ_GATE_CTRL[0]`` is clear the port's gates take the fixed states of
``LQ_GATE_CTRL[15:8]`` (reset all open) and no list runs.

10.2 Change
-----------

Software writes the administrative list through ``LQ_GATE_LIST_*``, its
length, base time, cycle time and cycle extension, and the change time, then
sets ``LQ_GATE_CMD[0]``. ``LQ_GATE_STATUS[0]`` is set until the change is
made. The administrative list becomes operational at S, its first cycle start
at or after the change time used, which is given below. The old list runs until S, also between the
change time and S, in the way the operational list of IEEE 802.1Qbv runs
until the configuration change time.

Let B be the last cycle start of the old list before S. If S - B is less than
the old list's cycle extension, the old cycle that ends at B is extended to S
and its last gate states hold from B to S. Otherwise the old cycle that starts
at B is cut at S. The extension of the old list is the one written with the
request that installed it. The old cycle is cut, and never extended, when B
is the first cycle start of the old list since it took over or restarted, or
when B lies less than 34,816 ns after the request time, because the gates may
already have scanned past such a B.

The banks swap at S, so the administrative list then holds the previous
operational list. GATE_SWITCH is raised when the new list starts.

The change time used is the later of the written change time and the request
time plus 36,864 ns. The request time is the schedule count in the fourth
core cycle before the cycle in which ``bvalid`` of the ``LQ_GATE_CMD`` write
rises. A change time in the past, or less than 36,864 ns after the request,
is therefore taken as the request time plus 36,864 ns, and the new list
starts from its first cycle start at or after that point. The lead covers the
range that the gates have already scanned ahead (section 10.4). A request
still pending at a time step or set keeps its change time. It is computed
again after the restart of section 10.3, within 5 us of the step, and a
change time less than 8,192 ns after that computation is taken as the time
of the computation plus 8,192 ns. Such a change always cuts the old cycle
at S.

The rule above is exact for a request made while ``LQ_GATE_STATUS[0]`` is
clear, at least 10 us after the lists restarted from the last time step or
set. A request that replaces a pending one, or that is made between a step
and 10 us after its restart, can take a later change time, up to the end of
the range the gates had scanned when the request was computed, and its list
then starts at the first cycle start at or after that point. Up to that start,
from the earliest instant at which the request or the one it replaces could
change the gates, each gate follows the old list, the old list's extended
last states or the new list, and which of these is not specified.

The gates take a pending list into the operational bank when their scan
reaches its start, less than 36,864 ns before that start. A request made
after this and before the start cannot withdraw the pending change, because
the gates already hold its windows. The administrative list then starts at
the pending start and starts again at the new request's start, found by the
rules above. In either case the list that runs is the administrative list
written before the first request. ``LQ_GATE_STATUS[0]`` stays set until the
later start, and GATE_SWITCH is raised once, at that start.

While ``LQ_GATE_STATUS[0]`` of a port is set, a write to that port's
administrative list entries, length, base time, cycle time or cycle
extension is refused with SLVERR and changes nothing, so the pending list is
exactly the one written before the request. The change time and
``LQ_GATE_CMD`` stay writable, and a new request replaces the pending one.

If a list has a cycle time of 0, length 0, or a base time 2^62 ns or more
before, or more than 2^62 ns after, the change time used, the change is
refused, GATE_ERROR is raised, nothing is left pending, and the old list runs
on. Times are compared by their difference modulo 2^64.

10.3 Time step
--------------

After a time step or set, every running list restarts from its first cycle
start at or after the new time plus 8,192 ns, and all gates of those ports
stay closed until then.

10.4 Window rule
----------------

Transmission selection sees, for every class, the window in which the gate
is open now or opens next, and the window after it, each as an open and a
close time. Where a class stays open beyond the range the hardware has
scanned ahead, the close time is the end of that range, at least 2 us after
now. A frame may then be refused that would have fitted, but none overruns
its gate. A window never spans a list change.

A scheduled frame that does not fit the rest of its class's open window
meets the launch target of section 11.3 at the next window after a closed
gap of any length down to 1 ns, because it is chosen and held while the
current window is still open. This holds for lists whose windows and closed
gaps all last at least 80 ns. Shorter ones can stop the look-ahead before it
reaches the next window of another class.

A head frame that fits no window of its class is never eligible and blocks
its queue. Because selection looks at every window of the class in turn,
software must set the maximum SDU of each gated class (section 9.5) so that
the wire occupancy of a frame of that egress length (section 11.1) fits the
longest window of the class. Where a window of another class can keep the
wire busy at the opening of that window, the occupancy of that class's
longest frame must be subtracted first. A frame that fits only the longest
window waits for it, and the frames behind it in the queue wait too.

11 Transmission selection and egress
====================================

11.1 Selection
--------------

Each port selects one frame at a time. A queue is eligible when it has a
head frame, its shaper allows it (section 13), and one of the two windows of
its class (section 10.4) opens within ``LQ_TSEL_LEAD`` ns (reset 2,000) and
holds the frame's wire occupancy from its start time, ending at or before the
window's close. The earlier window is used when the frame fits both. The wire occupancy of a
frame is preamble and SFD (8 bytes), its egress length after tag edits but
at least 60, the FCS (4) and the gap (12), plus 3 bytes on a 10G port for
the deficit idle count. It is planned at 524,393 / 65,536 ns per byte on a
1G port and 52,440 / 65,536 ns per byte on a 10G port, which are 8 ns and
0.8 ns lengthened by 200 ppm and rounded up, and the product is rounded up
to the nanosecond. The 200 ppm cover a transmit clock 100 ppm slow while the
core clock, and with it the schedule count at the reset addend, runs
100 ppm fast (section 2), so the planned occupancy is never shorter than the
frame's time on the wire. The host port reads one 32-byte chunk of a frame
in each calendar turn of 42 core cycles, so its occupancy is counted in
turns: ceil((max(ELEN, 60) + 4) / 32) chunks at 8,265,802 / 65,536 ns each
(a turn at the reset addend, rounded up), the product rounded up to the
nanosecond, where ELEN is the egress length and the 4 bytes cover a tag
removed at the egress. It bounds the stream on ``m_axis`` only while the
host keeps ``m_axis_tready`` high. The start time is the latest of
the earliest time the egress can present the frame, the time the wire
becomes free and the window's open time. A frame that exactly fills the
rest of its window is eligible.

A head can start when the egress could read it at once: on a 10G port every
chunk of its frame is written, on a 1G or host port its first chunk is. A
head that is held (section 11.3) can always start, because its window and
not its data sets its start. Among the eligible queues whose head can start
the highest class wins. Only when no eligible head can start does the
highest eligible class win, and that frame leaves once its chunks are
written. A head that is still being written therefore never keeps the wire
idle while another eligible frame could be sent, and every Ethernet port
sends at line rate while it has eligible frames.

Chunks are written in the write slots of the frame's ingress port. At commit
at most the last two chunks of a frame are unwritten, and they are written in
the ingress port's next two write slots, within 14 core cycles of the commit
on a 10G port and within 84 on a 1G or host port. Selection counts a chunk
as written from the second core cycle after its write slot and applies the
rule above in every core cycle in which it chooses a frame. A head whose
frame was committed 86 core cycles or more before the choice can therefore
always start. Selection chooses a port's next frame as soon as the egress
has taken the frame chosen before it and has handed the frame before that
completely to the MAC, which on a busy port is shortly before the frame
chosen before it starts on the wire. Where a higher-class head was committed less than 86
core cycles before that point, it may leave before or after a lower eligible
class, and a testbench treats that order as free.

The wire-free time is advanced by each selected frame's planned occupancy
and set again from every egress SFD stamp. The stamped frame is then taken
to have started at the earlier of its planned start and the stamp less the
least launch-to-stamp delay, 77 ns on a 1G port and 28 ns on a 10G port
(sections 12.1 and 12.3), and the frames planned after it are planned again
from there. Neither time lies before its real start. A held frame starts
exactly at its planned start, an unheld frame no later than the later of its
latest presentation and the real end of the frame before it, and no frame
stays on the wire longer than its occupancy, so no planned start lies before
the real one.
The stamp less the least delay lies at most 17 ns (1G) or 16 ns (10G) after
the real start. The wire-free time after a stamp is therefore never earlier
than the real end of the wire, and never later than the plan without the
stamp. A planned start before the stamp less the longest delay (94 ns and
44 ns) shows a wire that started later than planned, and the stamp alone is
used then.

IEEE 802.1Q counts transmission overruns, frames still on the wire when
their gate closes. The switch has no such counter, because the fit check
above starts a frame only when its planned occupancy ends at or before the
window's close, and the plan is never shorter than the wire time. The count
would always be 0. The only frame on the wire while its gate is closed is
one that waited for the wire across a time step (section 11.3), which the
TIME_STEP cause reports.

Frames of one queue are selected in order. No byte of a class is on the
wire while its gate is closed.

11.2 Tag edits
--------------

Each copy is edited for its egress port. When the egress port is in the
untagged set of the frame's VID and the frame arrived tagged, the outer tag
is removed. When the port is not in the untagged set and the frame arrived
untagged, a C-tag (TPID 0x8100) with the frame's VID, PCP and DEI is
inserted after the source address. Otherwise the tags are kept. A copy of a
drop-eligible frame (a yellow frame of section 7.4.2) leaves with DEI set in
every tag it carries, inserted or kept, outer and inner. With PCP
rewrite enabled on the egress port (``LQ_EGR_CFG[0]``), the PCP of the
outgoing outer tag is ``LQ_EGR_PCP_MAP`` indexed by the frame's class. The
transmit MAC pads frames shorter than 60 bytes with zero bytes and appends a
new FCS. Frames to the host port are edited the same way. A copy takes the
untagged set from its frame's VLAN lookup, before commit, and the PCP rewrite
enable and map when it leaves its queue.

11.3 Launch
-----------

A frame's window is the one that selection uses for it (section 11.1),
which is the next window when the frame does not fit the rest of the open
one. A frame whose window opens later than the latest time the egress could
present it is held and launched at its start time. A frame whose window is
already open at the earliest time the egress could present it is not held.
A frame whose window opens between the two is not chosen until the window
is open. It follows the previous frame after the
minimum gap. The time from a held frame's start time to its SFD at the pins
is a fixed latency per port kind, given in section 12.3. Gate windows apply
at the pins delayed by the same latency, so a frame that fits its window in
the schedule count leaves within its window plus that latency.

A held frame whose first words have reached the transmit MAC, from 96 ns
before its start time, counts as launched. A time step in that interval
moves its start time with the step, so it leaves at the planned instant.

A time step discards every other held frame not yet launched, with reason
TIME_STEP, including frames chosen by selection before the step and handed
to the egress up to 1 us after it. This applies whether the frame's class
gate is open or closed at the step. A held frame stays held when the wire,
not its window, sets its start time. Frames already on the wire complete. A
frame that selection chose before the step without holding it, and that
waits only for the wire, is not discarded. It starts once the wire is free,
even while the port's gates are closed for the restart of section 10.3.

11.4 Latency
------------

With its gate open and its queue empty, a frame's SFD leaves the egress pins
at most 120 core cycles after its last byte entered the ingress pins. For the
host port the last byte is the last accepted beat on ``s_axis`` and the SFD is
the first accepted beat on ``m_axis``. This is measured by the testbench on
every port pair kind at 64, 65, 1,518 and 1,522 bytes. The design does not
yet meet it for every pair (the design document, section 7).

11.5 Transmit counters and cut-off frames
-----------------------------------------

The transmit RMON counters (``TX_FRAMES``, ``TX_OCTETS``, the size bins,
broadcast and multicast) count a frame once its FCS has left the pins. A
frame the MAC took but did not complete on the wire is counted in
``TX_ABORT`` instead, and in no other transmit counter. The cases are listed
below.

.. list-table:: Frames cut off at transmit
   :header-rows: 1
   :widths: 35 65

   * - Event
     - Effect
   * - ``LQ_MAC_CTRL[1]`` cleared while a frame is handed to the MAC
     - The MAC takes no further word of it. The part already in the
       transmit FIFO is sent and ended with an error: on GMII one byte with
       ``gmii_tx_er`` high, on XGMII seven error characters and a
       terminate, so the frame carries no valid FCS. A held frame cut this
       way still starts at its start time (section 11.3). The frame is
       counted in ``TX_ABORT`` and, because the egress reads the rest of it
       from the buffer and discards it, in ``LQ_EGR_ABORTS`` with drop
       reason TX_ABORT. Its SFD gives no timestamp FIFO entry. Frames after
       it leave whole.
   * - ``LQ_MAC_CTRL[1]`` clear
     - No new frame is taken, so the port's queues hold their frames as
       during a transmit reset. Frames already whole in the transmit FIFO
       are sent and counted as usual, a held one at its start time, and
       their timestamps are taken as usual. Up to two frames that
       selection had handed to the egress but whose first word had not
       reached the MAC are discarded and counted in ``LQ_EGR_ABORTS`` with
       drop reason TX_ABORT, and in no MAC counter.
   * - ``LQ_MAC_CTRL[1]`` set again
     - Selection resumes. A frame still waiting in
       the transmit FIFO for its start time leaves at that time, ahead of
       the frames selected after the enable was set. Held frames selected
       after it leave at their own start times.
   * - transmit reset
     - The frame on the wire is cut off and the frames waiting whole in the
       transmit FIFO are lost. Each is counted in ``TX_ABORT`` (section 3).
       A frame whose FCS left the pins in the last three core cycles before
       the core sees the reset can be counted in ``TX_ABORT`` too, because
       its end report crosses the same held crossing.

12 Timestamps
=============

12.1 Format
-----------

A timestamp is the PTP time of the SFD at the pins, in seconds and
nanoseconds. It is taken in the core from the synchronized SFD event and
compensated by fixed latencies, so it lands within ±3 ns of the true SFD
instant with random clock phase and ±100 ppm port clocks.

The true SFD instant of a GMII frame is the rising edge of the port clock at
which the SFD byte is presented at the pins. On XGMII it is the rising edge
at which the word holding the SFD is presented, plus 0.8 ns for every lane
before the SFD's lane, because lane 0 is first on the wire. In both
directions this is the edge after which the pins carry the SFD, one port
clock before the edge at which the receiving side samples it. The same rule
gives the instant of any other byte at the pins, such as the last byte of
sections 9.3 and 11.4.

12.2 Compensation
-----------------

The synchronized event is the core clock edge that samples the
synchronized SFD pulse. A receive stamp is the time base at that edge less
``LQ_TIME_COMP_RX_1G`` or ``LQ_TIME_COMP_RX_10G`` ns and, on XGMII, plus
0.8 ns per lane before the SFD's lane. A transmit stamp is the time base at
the synchronized event less ``LQ_TIME_COMP_TX_*`` ns, plus 0.8 ns per lane on
XGMII likewise. The reset values are given in the table below with the
mean latency from the SFD instant of section 12.1 to the synchronized event.
Each reset value is that mean rounded to the nearest nanosecond, halves
upward.

.. list-table:: Compensation reset values
   :header-rows: 1

   * - Register
     - Latency
     - Mean
     - Reset
   * - ``LQ_TIME_COMP_RX_1G``
     - one port clock, then 17 to 20 ns
     - 26.5 ns
     - 27
   * - ``LQ_TIME_COMP_RX_10G``
     - one port clock, then 15.4 to 18.4 ns
     - 23.3 ns
     - 23
   * - ``LQ_TIME_COMP_TX_1G``
     - 9 to 12 ns
     - 10.5 ns
     - 11
   * - ``LQ_TIME_COMP_TX_10G``
     - 9 to 12 ns
     - 10.5 ns
     - 11

The spread of each latency is one core cycle.

12.3 Fixed latencies
--------------------

The launch pulse of a held frame is taken by the transmit MAC's launch
crossing at the first core clock edge at or after its start time, 0 to 3 ns
late. From that edge to the SFD at the pins takes 80 to 88 ns on a 1G port
(mean 84.0 ns) and 25.6 to 32 ns on a 10G port (mean 28.8 ns) to the word
holding the SFD in lane 7. As in section 12.1, the SFD is at the transmit
clock edge at which the switch drives it onto the pins, and a PHY samples
it one port clock later. On a 10G port the SFD instant of section 12.1 lies
5.6 ns after that word's edge.

The fixed latency of section 11.3 is therefore 85.5 ns on a 1G port and
30.3 ns on a 10G port (to the word holding the SFD), with a spread of
±5.5 ns and ±4.7 ns, within one port clock. The design document's budget
section gives these figures with the make target that measured them.

On the host port the first beat of a held frame is accepted on ``m_axis``
0 to 9 ns (three core cycles) after its start time while
``m_axis_tready`` is high, so its fixed latency is 4.5 ns with a spread of
±4.5 ns.

12.4 Timestamp FIFOs
--------------------

Each Ethernet port has a receive and a transmit timestamp FIFO of eight
entries for PTP frames. An entry holds the seconds (low 32 bits), the
nanoseconds, the message type and the sequence id. Reading ``LQ_TIME_TSF_ID``
pops the entry. A full FIFO keeps its entries and drops the new one. PTP_TS
is raised when an entry is added.

13 Credit shaper
================

In the default build every queue has a credit shaper in front of it, the
departure-event-driven dual leaky bucket of "Quality of Service Control in
High-Speed Networks" (sections 3.2.2 and 3.3.1). A shaper is updated only
when a frame leaves its queue. It then computes the queue's due time, and
the next head of the queue is not selected before that time. Arrivals do not
change a shaper, so a frame that arrives after the due time conforms at
once. Bit c of ``LQ_TSEL_CTRL`` enables the shaper of class c of the port. A
disabled shaper passes every head.

13.1 Registers
--------------

Each port has the registers below. The last three are repeated for every
class at ``LQ_TSEL_SHAPER(c)``. Every bit listed reads back as written. The
time unit u is 2^-16 ns.

.. list-table:: Shaper registers
   :header-rows: 1
   :widths: 26 10 64

   * - Register
     - Reset
     - Contents
   * - ``LQ_TSEL_CTRL``
     - 0
     - [7:0] shaper enable, bit c for class c
   * - ``LQ_TSEL_SH_TA``
     - 0
     - [31:0] average-rate interval Ta, u per byte
   * - ``LQ_TSEL_SH_TP``
     - 0
     - [31:0] peak-rate interval Tp, u per byte
   * - ``LQ_TSEL_SH_M``
     - 0
     - [31:0] burst M in bytes, used as min(M, 65,535)

An interval is the time one byte takes at the rate, so a rate of R bit/s is
programmed as 8 x 10^9 x 2^16 / R u per byte (5,242,880 for 100 Mbit/s). An
interval of 0 disables its bucket. The bucket size is
B = min(M, 65,535) x max(Ta - Tp, 0) u, held exactly.

13.2 Frame length and departure instant
---------------------------------------

The length L charged for a frame is its egress length after tag edits
(section 11.2), raised to 60 when shorter, plus 24 bytes for the preamble
and SFD, the FCS and the gap. The rule is the same on every port kind, the
host port included, and a 10G port adds no deficit idle bytes.

The departure instant t_d of a frame is the monotonic count (section 16), in
whole nanoseconds, in the core cycle in which its queue answers the dequeue.
That is two core cycles after selection chooses the frame. A dequeued frame
counts as departed even when it never reaches the pins, as a held frame
discarded by a time step (section 11.3) or a frame cut off at transmit
(section 11.5). A head removed by its residence bound (section 9.4) is not a
departure. Time steps and sets leave the shaper unchanged, because the
monotonic count is never stepped. A slew changes the count's rate and so the
shaper's.

13.3 Update at a departure
--------------------------

Each shaper holds an average level Xa and a peak level Xp, both 48-bit
unsigned numbers in u, the last departure instant t_l, the due time T and an
expired flag. At the departure of a frame of length L at t_d the shaper
takes these steps in order:

1. When the expired flag is set, Xa and Xp are taken as 0. Otherwise the
   elapsed time is E = (t_d - t_l) mod 2^32 ns.
2. Both levels are drained, Xa = max(0, Xa - E x 2^16) and likewise Xp.
3. Both levels are charged, Xa = min(Xa + L x Ta, 2^47 - 1) and
   Xp = min(Xp + L x Tp, 2^47 - 1).
4. The wait is W = max(0, Xa - B, Xp) u.
5. The due time becomes T = (t_d + ceil(W / 2^16)) mod 2^32 ns, t_l becomes
   t_d and the expired flag is cleared.

Every product and difference is exact. The levels keep their fraction, so
the rounding of T does not accumulate over a run of frames. The peak bucket
has no tolerance, so two departures of a queue are at least L x Tp apart,
with L of the earlier frame.

Starting from empty levels, a frame is held back only by the peak bucket
while the lengths L of the frames sent before it in the burst total at most
M. Later frames wait for the average bucket, and the run settles at L x Ta
per frame. For example, with M = 300 and Ta above Tp, the first three frames
of 100 bytes (L = 124) leave at the peak spacing and the fourth waits for
the average bucket.

13.4 Conformance test
---------------------

The head of a queue with an enabled shaper conforms in a core cycle when the
shaper is not updating and either the expired flag is set or
(c - T) mod 2^32 < 2^31, where c is the monotonic count of that cycle. A
shaper updates for seven core cycles from the dequeue answer. The test is
repeated in every core cycle, independently of the window test of section
11.1, and both must pass in the same cycle. A head that does not conform is
not eligible. Lower classes of the port can be selected meanwhile, and the
frames behind the head wait.

A frame held back by nothing but its shaper departs 6 to 10 ns after T,
because the count advances by 3 or 4 ns per core cycle and the dequeue is
answered two cycles after the choice. Selection pauses for up to 25 core
cycles while it re-anchors its wire plan on a transmit stamp (section 11.1),
so a stamp that arrives near T can delay the departure by up to 75 ns more.
Departures of one port are at least ten core cycles apart.

The levels drain whether or not the gate is open. Unlike the credit-based
shaper of IEEE 802.1Q, no credit is frozen while a gate is closed. A queue
that waits for its gate gains at most empty levels, which allow a burst at
the peak rate as above.

13.5 Idle queues and count overflow
-----------------------------------

All shaper times are 32-bit counts, which wrap every 4.29 s. As in the
periodic purge of the reference (section 3.2.4), a sweep visits the eight
shapers of a port in turn, one per core cycle. It sets the expired flag of a
shaper that is not updating and whose last departure lies at least 2^30 ns
back, that is (c - t_l) mod 2^32 >= 2^30. The flag is therefore set between
2^30 ns and 2^30 ns plus eight core cycles after t_l, whether or not the
shaper is enabled, and stays set until the next departure. An expired
shaper conforms, and its next departure starts from empty levels. Core reset
clears both levels, t_l and T, and sets every expired flag.

While the registers are not written under traffic, a departure never comes
before its due time, so W stays below L x max(Ta, Tp), which is under
2^28 ns. With B below 2^29 ns both levels stay below 2^30 ns and are empty
by the time a shaper expires. A reference model may then compute in
unbounded time and ignore the expired flag, however long a queue stays idle.

13.6 Departure at the pins
--------------------------

The departure instant is the dequeue, not the frame's start on the wire. A
frame that is not held for its window (section 11.3), finds the wire free
and has been completely written has its SFD at the pins 120 to 265 ns after
t_d on a 1G port and 84 to 124 ns after it on a 10G port. The spread comes
from the wait for the port's read slot in the buffer calendar, up to 41 core
cycles on a 1G port and 6 on a 10G port, and from the fixed latency of
section 12.3. For the host port only t_d is specified.

A test at the pins can therefore estimate each t_d as the SFD instant less
192.5 ns (1G) or 104 ns (10G), to within ±72.5 ns or ±20 ns. Each due time
depends on one earlier departure instant, the previous one while the peak
bucket limits and the first of the busy period while the average bucket
does, so its estimate has the same tolerance and the error does not grow
over a long run. The SFD of a frame held back by nothing but its shaper then
lies 50 to 425 ns after its estimated due time on a 1G port and 70 to 230 ns
after it on a 10G port. So that every shaped frame meets the conditions
above, the test must keep the gate open, send no other traffic to the port,
and set Tp so that L x Tp exceeds the frame's wire occupancy (section 11.1)
by at least 300 ns.

13.7 Register writes under traffic
----------------------------------

The registers may be written while shaped traffic flows. A write changes
neither the levels nor a due time already computed. A departure answered
from ten core cycles after the write response on uses the new Ta, Tp and B,
because hardware recomputes the bucket sizes of a port's eight classes in
turn. An earlier departure may use the old values, the new ones or both.
Lowering B while the average level is high can make W longer than
2^30 ns. The head then conforms at expiry and the next departure starts from
empty levels.

Clearing an enable bit makes the class's heads conform at once and stops
its departures from being recorded. The levels, t_l, T and the flag are kept
and the sweep goes on. When the bit is set again, the head is tested
against the kept T and flag, and the next departure drains the kept levels
by the time since t_l.

13.8 Reduced build
------------------

With ``LQ_HAS_CBS`` = 0 no shaper is built and every head conforms.
``LQ_CAPABILITY[1]`` reads 0, and ``LQ_TSEL_CTRL`` and the
``LQ_TSEL_SHAPER`` registers answer SLVERR as section 2.1 states.
``LQ_TSEL_LEAD`` is present in both builds.

13.9 Differences from the reference
-----------------------------------

The design differs from the reference in the two points below.

.. list-table:: Differences from the reference
   :header-rows: 1
   :widths: 30 70

   * - Reference
     - Design
   * - A packet departs when its last bit leaves (section 3.3.1.1), so the
       shaped stream conforms on the wire.
     - A frame departs when it is dequeued. A frame held for its window, or
       waiting for the wire, starts later than its departure instant. The
       next frame of its class can then follow it at the pins closer than
       the shaper allows, by as much as that wait, which can reach
       ``LQ_TSEL_LEAD`` plus the wire occupancy of one frame. The stream
       conforms exactly at the dequeue and at the pins only within that
       wait.
   * - A packet's charge is added before the drain (section 3.3.1.3).
     - The drain comes first, as in the cell shaper of section 3.2.2.3, so
       idle time before a departure never offsets that frame's own charge.

14 Host port
============

14.1 Host to switch
-------------------

``s_axis`` carries frames without FCS, one frame from ``tvalid`` of the first
beat to ``tlast``, byte 0 in ``tdata[7:0]``. ``tkeep`` is all ones except on
the last beat, where it is contiguous from bit 0. ``tuser`` is read on the
first beat.

.. list-table:: s_axis_tuser
   :header-rows: 1

   * - Bits
     - Meaning
   * - [9:0]
     - destination port mask, used when direct is set
   * - [12:10]
     - class, used when direct is set
   * - [14:13]
     - reserved, 0
   * - [15]
     - direct: skip lookup, learning and VLAN filtering, keep admission and gates

A host frame of fewer than 60 bytes is dropped with reason RUNT. A host frame
longer than 1,518 bytes is dropped with reason OVERSIZE, and its bytes after
the 1,518th are discarded. The ingress time of a host frame is the PTP time
at the clock edge at which its first beat is accepted, within one core cycle.
``s_axis_tready`` is low while host receive is disabled (``LQ_HOST_CTRL[0]``)
or the switch is not initialized, and drops only between frames.

14.2 Switch to host
-------------------

``m_axis`` carries frames to the host without FCS, padded to 60 bytes. The
host may hold ``m_axis_tready`` low at any time.

``m_axis_tkeep`` is all ones except on the last beat, where it is contiguous
from bit 0.

While ``LQ_HOST_CTRL[1]`` is clear, each frame that egress hands to the host
port is discarded whole and counted in ``LQ_EGR_ABORTS`` of port 10 with drop
reason TX_ABORT.

.. list-table:: m_axis_tuser, first beat
   :header-rows: 1

   * - Bits
     - Meaning
   * - [31:0]
     - ingress time: seconds [1:0] and nanoseconds [29:0]. For a frame from an
       Ethernet port this is its receive timestamp (section 12.1), for a host
       frame the time of section 14.1.
   * - [35:32]
     - ingress port
   * - [38:36]
     - class
   * - [39]
     - PTP EtherType frame
   * - [63:40]
     - 0

15 Registers
============

15.1 Access
-----------

The AXI4-Lite slave has one outstanding read and one outstanding write. AW
and W may arrive in either order. Every register is 32 bits. Byte strobes
are ignored, and a write with any strobe clear writes the whole word. An
access to an offset outside the map (0xB000 to 0xFFFF, or an unused offset in
a unit window) answers SLVERR, and a write there has no effect. When a read
and a write are pending together, the write is served first. A write and a
later read of the same register see the written value.

The register map is given by ``sw/lq_regs.h``. Each define states the access
(RO, RW, WO, W1C), the fields and the reset value. Reserved bits read as 0.
Every register offset is relative to its unit window, so the byte address is
``LQ_UNIT_<unit>`` plus the offset.

The RMON, drop, queue, filter and meter counters are 32 bits and wrap. A
read of a counter returns its value at one core cycle between the request
and the response. An increment that meets the read appears in that read or
the next one and is never lost. An event is counted within 2 us of the
frame's last byte at the ingress pins, or of its FCS at the egress pins for
the transmit counters.

15.2 Table operations
---------------------

Hashed tables (MAC table, stream table) are reached through a key, a data
and a command register. A write of the command register starts the
operation. The status register shows busy until it ends, then ok or found
in bit 1, failed in bit 2 and the index. Direct tables (VLAN, groups,
filters, meters, stream gates, gate lists) are reached through an address,
data and command register. A command written while busy is ignored. An
operation ends within 64 core cycles, except a MAC table flush, which visits
every set and ends within 16,384 core cycles, and a meter write, which ends
within 256 core cycles.

15.3 Interrupts
---------------

``LQ_IRQ_STATUS`` holds sticky causes, cleared by writing one. A cause that
arrives in the same cycle as its clear stays set. ``irq`` is high while any
cause of ``LQ_IRQ_STATUS`` is set whose bit of ``LQ_IRQ_MASK`` is set.

.. list-table:: Interrupt causes
   :header-rows: 1

   * - Bit
     - Cause
     - Raised when
   * - 0
     - INIT_DONE
     - init done is set after a core reset (section 3)
   * - 1
     - LEARN_FAIL
     - a learn request was refused
   * - 2
     - RX_OVERFLOW
     - a receive FIFO truncated a frame
   * - 3
     - BUF_LOW
     - the free chunk count became lower than ``LQ_BUF_LOW_MARK``, by a fall
       of the count or a write of the mark
   * - 4
     - RESIDENCE
     - a copy was removed by its residence bound
   * - 5
     - TIME_STEP
     - a step or set was applied
   * - 6
     - GATE_SWITCH
     - a gate list change took effect, or a stream gate change completed
   * - 7
     - EVENT_TS
     - an event input was stamped
   * - 8
     - PTP_TS
     - a timestamp FIFO received an entry
   * - 9
     - PPS
     - the seconds count advanced
   * - 10
     - SLEW_DONE
     - a slew finished
   * - 11
     - PSFP_DROP
     - a frame was dropped by a stream filter, gate or meter
   * - 12
     - GATE_ERROR
     - a gate list change or a stream gate change was refused

16 Time base
============

The time base keeps the PTP time as 48-bit seconds, 30-bit nanoseconds and
32 fractional bits. Every core cycle it adds the addend of
``LQ_TIME_ADDEND_NS`` and ``LQ_TIME_ADDEND_FRAC`` (reset 3 ns and
0x00C4CE08 / 2^32 ns, that is 3.003 ns). Nanoseconds roll over at exactly
10^9 into the seconds. The schedule count and the monotonic count advance by
the same addend.

Writing ``LQ_TIME_CMD`` bit 0 captures the PTP time, the schedule count and
the monotonic count in one cycle into ``LQ_TIME_CAP_*``. Bit 1 steps the PTP
time and the schedule count by the signed offset of ``LQ_TIME_SET_*`` (bit
31 of ``LQ_TIME_SET_NS`` set for a backward step) in one cycle, and leaves
the fraction unchanged. Bit 2 sets them to ``LQ_TIME_SET_*``. Both take
effect within 40 core cycles of the command write and raise TIME_STEP.
``LQ_TIME_STATUS[0]`` is set until then. Bit 3 starts a slew of
``LQ_TIME_SLEW_NS`` ns: the addend fraction is raised or lowered by at most
``LQ_TIME_SLEW_RATE`` until the offset has been absorbed, then SLEW_DONE is
raised. A slew never steps the time.

A set makes the time equal to the operand, with a zero fraction, in the core
cycle after the clock edge of the later of the AW and W handshakes of the
``LQ_TIME_CMD`` write. Once the set has taken effect, the time is therefore
the operand plus the addend for every cycle since that one. A capture holds the
counts of the second core cycle after that edge. A command write that waits
behind a register read in progress is taken as much later. The
monotonic count shares the fraction of the PTP time, so a set also adds the
fraction of its offset (below 1 ns) to the monotonic count.

``pps_out`` rises in the cycle the seconds count advances, when enabled by
``LQ_TIME_PPS_CTRL[0]``, and stays high for ``LQ_TIME_PPS_CTRL[31:8]``
cycles.

Each event input, when enabled, is synchronized and stamped on the selected
edge, less the synchronizer delay. Each has a FIFO of four entries, read
through ``LQ_TIME_EVT``. Reading ``LQ_TIME_EVT_NS`` pops the entry. A
full FIFO keeps its four oldest entries and drops every later event until an
entry is popped.
