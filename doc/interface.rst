==========================================
Moquegua-VOQ interface specification
==========================================

1 Overview
==========

Moquegua-VOQ is the fabric adapter core of a router line card. It is one
input module IM(i) and one output module OM(i) of a C(8,8,8)
memory-space-memory Clos fabric with eight cores (k = 8), eight host
channels per core (n = 8) and eight fabric links per core (m = 8). Host
packets enter on eight AXI4-Stream slaves, are cut into cells of 240 payload
bytes, wait in 256 virtual output queues (VOQs) in a 2 MiB ingress buffer, and
leave on the fabric links. Cells arriving on the links are put back in order,
reassembled into packets in a 1 MiB egress buffer and sent on eight
AXI4-Stream masters.

This document specifies what is seen at the ports and registers of
``mqv_core``. It gives every rule and number that a reference model and a
testbench need. Section 13 lists the parts of the architecture that are not
built yet and the rules they will follow.

In a static slot fabric link r of core i carries only cells for
OM((i + r) mod 8), and RX link r of core j receives only from core
(j - r) mod 8. When a central arbiter sees a full cyclic diagonal of overload
bits, it orders a discharge slot in which every link of core i carries cells
for one OM (section 12). The method is that of Kleban and Weclewski, *Planowanie
przeplywu pakietow w polach Closa typu MSM z wykorzystaniem stalych schematow
polaczen* (packet dispatching in MSM Clos networks with static connection
patterns).

2 Clock, reset and slot timing
==============================

2.1 Clock and reset
-------------------

One clock, ``clk_i``, drives every port and all logic. It is specified at
384 MHz. ``rst_ni`` is an active-low asynchronous reset for the whole core and
is the only reset domain. It is released inside the core through a two-stage
synchroniser.

The following hold while ``rst_ni`` is low and for the first two rising edges
of ``clk_i`` after it rises:

* every host ``tvalid`` out is low;
* every ``lnk_tx_valid_o`` is low and ``lnk_tx_sleep_o`` is low;
* ``irq_o`` is low.

Every host ``tready`` and APB ``pready`` stay low for one edge more, through
the third rising edge, because each is raised by a run flag that is set at
the first edge after the synchronised release. From the fourth rising edge
after ``rst_ni`` rises the core accepts transfers. A master may present a
transfer while the core is in reset. It completes in the first cycle in which
the core raises ready, which for APB and for a host beat held through reset
is the fourth cycle after release. Every counter, configuration register,
queue and buffer returns to its reset value. Cells and packets held inside the
core are lost without being counted.

A reset of the core ends the packets in progress on its host channels. A host
master starts again with the first beat of a packet, and a host sink drops a
packet whose ``tvalid`` falls without ``tlast`` while the core is in reset.

2.2 Slots
---------

A slot is four cycles (10.42 ns). Each core keeps a 16-bit slot number and a
beat phase from 0 to 3. ``slot_sync_i`` is a one-cycle pulse, synchronous to
``clk_i``, that marks phase 0 of a slot whose chassis number is a multiple of
128. The chassis may pulse every 128 slots or less often, on any multiple of
128.

The first pulse after reset sets the phase to 0 and the slot number to 0. A
later pulse that arrives when the core's phase is 0 and its slot number is a
multiple of 128 changes nothing. A pulse at any other time sets the phase to 0
and clears the low seven bits of the slot number. It is counted in
``SYNC_ERR`` and sets interrupt status bit 0. Only the low seven bits of the
slot number are common to the chassis.

Until the first pulse after reset the core is unsynchronised. Its TX links
send nothing and ``STATUS.synced`` reads 0. Host ingress accepts packets but
no cell is sent until the core is synchronised.

3 Ports
=======

The ports of ``mqv_core`` are listed in the table below. Arrays are packed,
index 0 is channel or link 0, and the host and APB buses use the request and
response struct types given as type parameters (defaults in ``mqv_pkg``).

.. list-table:: Ports of mqv_core
   :header-rows: 1
   :widths: 22 8 14 56

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk_i``
     - in
     - 1
     - core clock, 384 MHz
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``core_id_i``
     - in
     - 3
     - strap, core number i in the chassis; static while out of reset
   * - ``arbiter_en_i``
     - in
     - 1
     - strap, this core hosts the central arbiter (section 12.2)
   * - ``slot_sync_i``
     - in
     - 1
     - chassis slot-sync pulse (section 2.2)
   * - ``axis_in_req_i``
     - in
     - 8 x ``axis_req_t``
     - host ingress slaves: tvalid, tdata (512), tkeep (64), tlast, tid (3),
       tdest (6), tuser (2)
   * - ``axis_in_rsp_o``
     - out
     - 8 x ``axis_rsp_t``
     - host ingress tready
   * - ``axis_out_req_o``
     - out
     - 8 x ``axis_req_t``
     - host egress masters
   * - ``axis_out_rsp_i``
     - in
     - 8 x ``axis_rsp_t``
     - host egress tready
   * - ``lnk_tx_data_o``
     - out
     - 8 x 512
     - TX beat data
   * - ``lnk_tx_sof_o``
     - out
     - 8
     - TX start of cell, with beat 0
   * - ``lnk_tx_valid_o``
     - out
     - 8
     - TX beat valid
   * - ``lnk_tx_sleep_o``
     - out
     - 8
     - TX link may power down (section 15.1)
   * - ``lnk_rx_data_i``
     - in
     - 8 x 512
     - RX beat data
   * - ``lnk_rx_sof_i``
     - in
     - 8
     - RX start of cell
   * - ``lnk_rx_valid_i``
     - in
     - 8
     - RX beat valid
   * - ``lnk_rx_up_i``
     - in
     - 8
     - PHY reports the RX link up
   * - ``apb_req_i``
     - in
     - ``apb_req_t``
     - APB4 slave request: psel, penable, pwrite, paddr (12), pwdata (32),
       pstrb (4), pprot (3)
   * - ``apb_rsp_o``
     - out
     - ``apb_rsp_t``
     - APB4 slave response: pready, prdata (32), pslverr
   * - ``irq_o``
     - out
     - 1
     - interrupt, level, active high

4 Host ingress
==============

4.1 AXI4-Stream rules
---------------------

Each ingress channel c is an AXI4-Stream slave with 64-byte beats. Byte b of a
beat is in ``tdata[8b+7:8b]``, and packet bytes fill beats in order. The first
beat of a packet carries ``tdest = {OM, port}`` (OM in bits 5:3) and
``tuser = class``. These fields are ignored on later beats, and ``tid`` is
ignored. Every beat but the last must have all 64 ``tkeep`` bits set. The last
beat (``tlast``) must have ``tkeep`` contiguous from bit 0 with at least one
bit set. Packets are 1 to 9600 bytes long. A channel accepts one beat per
cycle when ``tready`` is high. Class 0 is the highest priority.

Each channel buffers three cells that the ingress buffer has not yet taken,
and two beats in its input registers. ``tready`` falls when that space is
full and rises again once the buffer takes a cell. With bank sleep off the
buffer takes the cells of all eight channels at one beat per cycle for
packets of four beats or more. The buffer takes a cell late when the cell
must wait for a bank (sections 11 and 15.6) or when two packet ends a cycle
are not enough for short packets on every channel.

4.2 Admission and drops
-----------------------

Admission is decided once per packet, on its first beat. The packet is
admitted when both of the following hold for its VOQ v = {OM, port, class}:

* the cells of VOQ v, counting cells stored and cells already written for
  packets still arriving on any channel, are fewer than ``VOQ_THRESH[class]``;
* all cells in the ingress buffer, counted the same way, are fewer than
  ``SHARED_THRESH[class]``.

The counts may be up to four cycles old when they are compared. Software must
keep every ``SHARED_THRESH`` at or below 7872 (8192 less one 40-cell packet per
channel), so an admitted packet always finds space.

A packet is dropped whole, with the beats up to and including its ``tlast``
accepted and discarded, in the cases in the table below. ``tready`` does not
fall because of a drop.

.. list-table:: Ingress drops
   :header-rows: 1

   * - Case
     - Detected
     - Counter (per channel)
   * - not admitted
     - first beat
     - ``ING_DROP_ADMIT``
   * - ``tkeep`` not all ones on a beat without ``tlast``, or not contiguous
       from bit 0, or zero, on the ``tlast`` beat
     - the offending beat
     - ``ING_DROP_TKEEP``
   * - more than 9600 bytes
     - the beat that passes 9600
     - ``ING_DROP_OVERSIZE``

A packet is counted in one drop counter only. Admission is checked first,
then tkeep, then size, and on one beat a tkeep violation is counted before
an oversize.

Every packet that is admitted and completes without a drop is counted in
``ING_PKT_IN`` and is delivered or counted by the egress side of its
destination (section 8). A packet is cut into cells of 240 bytes. Cell c of a
packet holds packet bytes 240c to 240c + 239, and the last cell holds the
rest. The packet's cells enter its VOQ together, after its last beat.

5 Cells and fabric links
========================

5.1 Cell format
---------------

A cell is 256 bytes sent as four 512-bit beats in four consecutive cycles.
Beat b carries cell bytes 64b to 64b + 63, byte 0 in bits 7:0. Bytes 0 to 11
are the header, bytes 12 to 251 the payload (payload byte p is cell byte
12 + p, and bytes past the cell's length are zero) and bytes 252 to 255 the
CRC-32. The CRC is the value that Python's ``zlib.crc32`` returns over bytes 0
to 251, stored least significant byte first in byte 252.

The header is 96 bits, bit 0 being bit 0 of byte 0. Its fields are given in
the table below.

.. list-table:: Cell header
   :header-rows: 1
   :widths: 18 12 70

   * - Field
     - Bits
     - Meaning
   * - type
     - 1:0
     - 0 IDLE, 1 DATA, 2 SLEEP, 3 RESTART
   * - src
     - 4:2
     - sending core
   * - dst
     - 7:5
     - destination core (OM)
   * - port
     - 10:8
     - destination host channel
   * - class
     - 12:11
     - traffic class
   * - pair_seq
     - 21:13
     - sequence number of the (src, dst) pair, mod 512
   * - flow_seq
     - 27:22
     - cell count of the VOQ, mod 64
   * - sop
     - 28
     - first cell of a packet
   * - eop
     - 29
     - last cell of a packet
   * - length
     - 37:30
     - payload bytes in this cell, 1 to 240
   * - row
     - 45:38
     - overload row (section 12.1)
   * - request
     - 58:46
     - valid (46), VOQ {port, class} (51:47), count (58:52) (section 14.4)
   * - grant
     - 71:59
     - valid (59), flow {port, class} (64:60), count (71:65) (section
       14.4)
   * - decision
     - 95:72
     - arbiter flag (72), target slot (79:73), four entries {discharge,
       shift} of four bits at 80 + 4e for target - 3 + e (section 12.3)

A DATA cell carries a packet segment. An IDLE cell has src set, dst set to the
link's destination in its slot (section 12.5), the row and decision fields
set as for every cell, the request and grant fields of its destination
(section 14.4), the sequence report below, every other field 0 and a zero
payload. SLEEP and RESTART cells are described in sections 15.2 to 15.4.

A DATA cell takes its pair_seq and flow_seq when it enters a TX queue, which
is called stamping. A cell dropped on entry under section 15.4 is not
stamped. pair_seq starts at 0 after reset for every destination
and increases by one for each DATA cell stamped toward that destination, so
every DATA cell sent and every staged cell dropped in its discharge slot
holds one. Each VOQ keeps a stamp count, the DATA cells of the VOQ stamped
mod 128, 0 after reset. A cell's flow_seq is the low six bits of the count
before its own stamp.

The sequence report of an IDLE or SLEEP cell describes one VOQ of the
cell's destination (section 14.6). Each TX link keeps a report pointer, 0
after reset, and its cell names VOQ {dst, pointer}. The pointer advances by
one for each IDLE or SLEEP cell with a report that carries the pair's
messages (section 14.4), which is a cell toward the link's static
destination in a static slot or in a discharge slot of the link's shift. The stamp values are read in the cycle in which the cell's
request field is loaded (section 14.10), before the stamps of that cycle, so
every cell of the VOQ with pair_seq below P is counted and none at P or
above. A cell toward a core in its restart or quiet period carries no
report, and the fields of the table below are then 0.

.. list-table:: Sequence report of an IDLE or SLEEP cell
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Content
   * - eop
     - 1, the cell carries a report
   * - port, class
     - the port and class of the VOQ
   * - pair_seq
     - P, the pair_seq of the next DATA cell stamped toward dst
   * - flow_seq
     - bits 5:0 of the VOQ's stamp count
   * - sop
     - bit 6 of the VOQ's stamp count

5.2 TX timing
-------------

Each TX link sends exactly one cell per slot once the core is synchronised and
the link is enabled in ``TX_ENABLE``. Beat b of the cell is driven in phase b
of the slot, with ``lnk_tx_valid_o`` high for the four beats and
``lnk_tx_sof_o`` high with beat 0. A link with no DATA cell due sends an IDLE
cell. A link disabled in ``TX_ENABLE``, or a core not yet synchronised, drives
``lnk_tx_valid_o`` low for the whole slot. ``TX_ENABLE`` and the sync state
are read at phase 0 of the slot before, so the slot of the first sync pulse is
silent and the first cell goes out in the next slot. The arbiter core applies
a cleared bit three slots later (section 12.8). A disabled link keeps the
cells already queued and sends them in order once enabled again. A DATA cell
cut short by a realigning sync pulse is counted in ``LNK_STAGE_DROP``. A
pulse in phase 1 to 3 cuts the cells in progress from the next cycle, and no
cell goes out in the new slot 0.

5.3 RX rules
------------

A cell arrives as four beats in consecutive cycles with ``lnk_rx_valid_i``
high, the first with ``lnk_rx_sof_i``, at any phase. A beat with
``lnk_rx_sof_i`` while a cell is incomplete, or a cycle without
``lnk_rx_valid_i`` inside a cell, discards the incomplete cell and counts one
CRC error. A valid beat outside a cell without sof is ignored.

Each complete cell is checked in this order:

1. CRC. A bad CRC drops the cell and counts ``LNK_CRC_ERR``.
2. dst. A cell whose dst is not ``core_id_i`` is dropped and counted in
   ``LNK_MISROUTE``.
3. type. IDLE cells are counted in ``LNK_IDLE_RX`` and dropped. SLEEP cells
   are dropped, and RESTART cells are dropped after the check of section
   15.4. DATA cells are counted in ``LNK_CELLS_RX``.

A link is down while ``lnk_rx_up_i`` is low, and from the ``DOWN_CRC``-th
consecutive CRC error on. It is up again after ``UP_GOOD`` consecutive cells
with a good CRC while ``lnk_rx_up_i`` is high. A cycle with ``lnk_rx_up_i``
low restarts the count, and a good cell counts when ``lnk_rx_up_i`` is high in
the cycle after its last beat. Each transition from up to down
is counted in ``LNK_DOWN`` and sets interrupt status bit 1. Cells received
while the link is down are checked and counted toward ``UP_GOOD`` but are not
forwarded, but are counted in ``LNK_CELLS_RX``, ``LNK_IDLE_RX`` and
``LNK_MISROUTE`` as usual. A ``DOWN_CRC`` or ``UP_GOOD`` of 0 acts as 1.
Every link is up after reset.

5.4 Fabric-element contract
---------------------------

The fabric elements FE(0) to FE(7) are outside this IP. TX link r of core i
enters FE(r) at input i, and output j of FE(r) drives RX link r of core j. The
testbench's fabric-element model follows these rules:

* FE(r) connects input i to output (i + r) mod 8 for the cells sent in a
  static slot. For the cells sent in slot T it applies shift s instead,
  connecting input i to output (i + s) mod 8, when a cell from the arbiter
  core that entered FE(r) before slot T carried a discharge with shift s for
  target T, taken with the window rule of section 12.4.
* The first hop has one fixed latency for every link, a whole number of slots,
  so an element switches whole cells.
* The second hop adds a latency per output link, in cycles, with a skew of up
  to 32 slots between links.
* The maximum one-way latency from a TX beat to the matching RX beat is 40
  slots. The bound also covers any duplicate of a cell that the fabric
  delivers.
* A cell is delivered as four beats in consecutive cycles, or not at all.

6 Dispatch and first-stage timing
=================================

This section fixes the ingress pipeline exactly, so the reference model can
predict the slot in which every cell leaves, given the picks that the read
budget of section 6.4 defers or refuses.

6.1 Definitions
---------------

The arrival slot t of a packet is the slot in which its last beat is accepted.
Its departure slot for a cell is the slot in which the cell's beat 0 is driven
on a TX link. The first-stage delay of a cell is its departure slot less its
packet's arrival slot.

Group g is the set of the 32 VOQs of OM g. It sends on its static link
(g - i) mod 8, and on every link in the discharge slots of section 12.5.

6.2 Visibility and picks
------------------------

The cells of a packet with arrival slot t join their VOQ at the start of slot
t + 3, after the cells of packets that joined earlier. Packets of different
channels with the same arrival slot and the same VOQ join in an order the core
chooses. A VOQ is eligible in slot p when it holds a cell that has joined and
has not been picked, and it holds a credit for it (section 14.8).

In each slot p every group with an eligible VOQ picks exactly one cell, the
oldest cell of one VOQ, by the rules below, except in the slots that section
12.5 reserves for discharge slots and the slots in which the read budget of
section 6.4 defers the group. That cell departs in slot p + 4.
The first-stage delay of a lone cell in an idle core is therefore 7 slots,
and the cells of a multi-cell packet leave in consecutive slots when nothing
else competes.

Class selection is strict priority. The group picks from the lowest class
number that has an eligible VOQ in the group.

Port selection within class c of group g is deficit round robin on the link
slot. Every cell costs 240 bytes whatever its length, because it occupies a
whole slot. The state is a pointer P and a signed deficit D[q] for each port q,
all 0 after reset. A pick in class c runs these steps:

1. If port P is eligible in class c and D[P] > 0, port q = P is chosen.
2. Otherwise q is the first eligible port in the order P + 1, P + 2, ..., P + 8
   (mod 8), D[q] is increased by ``DRR_QUANTUM[q]`` and P becomes q.
3. The oldest cell of VOQ (g, q, c) is picked and D[q] is decreased by 240.
4. If, after the pick, the VOQ holds no cell that joined by slot p, D[q]
   becomes 0. A cell that joins in slot p + 1 does not keep the deficit.

Each class has its own P and D. A deficit saturates at 16383 and -16384.
Software must program every ``DRR_QUANTUM`` to at least 240. A smaller value
still gives the port one cell per visit, so the ports alternate cell by cell.

A group does not pick while its static link is disabled in ``TX_ENABLE`` or
the core is unsynchronised, and its cells wait. Group g makes no pick, static
or staging, in the cycle that a restart toward core g is run or while core g
is in its quiet period (section 14.10). A staging cut short this way makes no
further picks. Packets that arrive before the core is synchronised join at a
slot the specification leaves open.

6.3 Departures
--------------

A TX link sends its cells in pick order. A picked cell is guaranteed to depart
in slot p + 4, unless that slot becomes a discharge slot late (section
12.5). This holds wherever the cells are held and whatever ``PWR_CTRL``
holds, because the read budget of section 6.4 bounds the reads that static
and staging picks ask of the ingress buffer. Every figure of the reference
model rests on that latency. The core checks it with an assertion, and a
cell that misses its slot (which the design prevents) goes in the next free
slot.

6.4 Read budget
---------------

Each bank of the ingress buffer reads one cell per cycle, and each TX link
takes one cell per cycle. The buffer accepts a dequeue request in the cycle
in which it is presented, up to eight waiting requests per group, and the
age of a request is that cycle. The requests of a group are read one at a
time in pick order. In every cycle the buffer reads the first waiting
request of each group, unless the first waiting request of another group
that is older, or as old with a lower group number, wants the same bank or
the same TX link. The oldest waiting request is therefore read in every
cycle, and a request is read within as many cycles as it finds older
requests waiting, in whatever banks the cells are held.

The cell of a static pick of slot p is read in time for slot p + 4 up to
phase 2 of slot p + 2, seven cycles after its request in phase 3. A staged
cell of discharge slot T is read in time up to phase 2 of slot T - 2, 15
cycles after the first staging request in phase 3 of slot T - 6. The next
cells of several groups can be held in one bank: under bank sleep in the
active set of section 15.6, and with every bank in use when the write
rotation of section 15.6 places the cells that become eligible together in
one bank, such as every eighth cell of a channel. A read budget therefore
bounds, in every cycle, the requests that a pick can find ahead of it. The
core forms the count Z = Zq + Zv + Zs from the measures in the table below.

.. list-table:: Read budget measures
   :header-rows: 1
   :widths: 10 90

   * - Measure
     - Value
   * - Zq
     - dequeue requests accepted by the buffer and not yet read, at the start
       of the cycle
   * - Zv
     - dequeue requests presented in the cycle, static or staging
   * - Zs
     - groups in one of the eight staging cycles of a discharge (section
       12.5), each of which can present one more request in the next cycle

The static picks of slot p are limited in phase 2 to max(0, 8 - Z). The
groups that would make a static pick in slot p by section 6.2 are taken in
group order from a pointer, and the first max(0, 8 - Z) of them pick. The others are
deferred. A deferred group makes no static pick in slot p, its pointers and
deficits are kept, and it picks in a later slot by the rules of section 6.2.
The pointer is 0 after reset and moves to the first deferred group of a slot,
so the deferred groups go first in the next slot.

A staging group makes its pick in staging cycle j (0 to 7, from phase 2 of
slot T - 6) only while Z' + j is at most 16, where Z' = Zq0 + Zv0 + Zv + Zs
and Zq0 and Zv0 are Zq and Zv of the cycle before. Z' is never below Z,
because a request that waits in a cycle was waiting or presented in the
cycle before or is presented in it. The first pick refused ends the staging. The group
makes no further staging pick for T, the cells stay in their VOQs, and the
links that got no pick send IDLE fill in T (section 12.5). An ended staging
still counts in Zs until its eight cycles are over, and the group still makes
no static pick in slots T - 6 and T - 5. Section 12.1 gives how an ended
staging counts in the row.

Every picked cell therefore departs in slot p + 4 (section 6.3), and every
staged cell in its discharge slot, in whatever banks the cells are held and
whenever ``PWR_CTRL`` changes. While no group stages, at most five requests
wait at the end of phase 1, so at least three groups pick and a group with
an eligible VOQ is deferred in at most two slots in a row. Around a staging,
in slots T - 6 and T - 5, no group may be able to pick, so a group can be
deferred for longer.

The budget counts requests without their banks. Picks are deferred, and
stagings ended, most often when the next cells of several groups are held in
one bank, as after a burst into a small set or when the grants for cells
that waited for credits come for many groups at once, and those groups then
share the four reads per slot of that bank. With the cells spread over the
banks the budget can also defer a pick that the banks would read in time,
when most groups pick in one slot while requests still wait. Which slots are
deferred and which staging picks are refused depends on the banks that hold
the cells and on the order of the reads, which the ports do not show. A
verifier takes from the core the groups deferred in each slot and, for each
staging that the budget ends, the staging cycle of the refused pick. With
them, every departure slot and row field follows sections 6 and 12. What
remains to check of them is that the groups that pick in a slot are the
first ones from the pointer, that the pointer moves as stated, that at most
five groups are deferred in a slot while no group stages, and that a
staging makes no pick after a refusal. A deferred slot or a refused pick
delays the cells that its group picks later, and strict priority can keep a
delayed cell of a low class behind cells of a higher class that join after
it.

7 Egress path
=============

7.1 Resequencer
---------------

Every DATA cell forwarded by an RX link goes to the resequencer of its source
core. The resequencer of source s holds a window of 256 cells. Its head H is
the next pair_seq it expects, 0 after reset. For a cell with pair_seq q the
offset is (q - H) mod 512, and the cell is treated as the table below shows.

.. list-table:: Resequencer check
   :header-rows: 1

   * - Offset
     - Outcome
     - Counter (per source)
   * - 0 to 255, entry free
     - accepted into the window
     - none
   * - 0 to 255, entry taken
     - dropped as a duplicate
     - ``RSQ_DUP``
   * - 256 to 383
     - dropped, out of window
     - ``RSQ_OUT_OF_WINDOW``
   * - 384 to 511
     - dropped as late (behind the head)
     - ``RSQ_LATE``

An accepted cell is written into the egress buffer cell held ready for its
RX link. Each link holds at most one such cell, so while fewer than eight
cells are free some links hold none. A cell that finds no egress cell ready
for its link is kept in the window as a lost entry without data, counted in
``RSQ_NO_BUFFER``. Every cell that a core sends is granted against reserved
egress space (section 14.6), so such a loss is an error that the count makes
visible.

Entries are released in pair_seq order from the head, up to eight per slot
for the whole core. A lost entry is released as a loss notice to reassembly.
For the egress credit scheduler the resequencer presents, for each source
in every cycle, its head and a flag that no release of the source has left
the window without reaching the scheduler (section 14.6).

The resequencer takes the sequence reports of source s (section 5.1) from
the static path of s and passes each one it takes to the egress credit
scheduler in the same cycle (section 14.6). No report of s is taken in the
restart pulse of s or in the restart wait that follows it (section 7.4). It
keeps the P of the last report of s. Every cell of s with pair_seq below P
has been stamped. The P is in use while (P - H) mod 512 lies in 1 to 256, and
it is dropped once the head reaches or passes it, and by a restart pulse of
s.

When the head entry is missing, a loss timer runs, counting slot starts,
while any later entry of the window is present or while no entry is present
and a P is in use. At the slot start at which it reaches ``LOSS_TIMEOUT``,
every missing entry before the first present one is marked for skipping. With
no entry present, the entries from the head up to P are marked instead, at
most 255 of them, so a P 256 beyond the head takes a second timeout for the
last entry. The skip takes effect in phase 2 of that slot. The skips of
all sources whose timers reach ``LOSS_TIMEOUT`` at one slot start take effect
in that same cycle. A marked cell that arrives before phase 2 is kept, and
the skip then covers only the entries before the first entry present in
phase 2, so a head cell cancels it. A marked cell that arrives from phase 2
on is late. A report taken after the entries are marked does not change the
skip. Skipped entries are counted in ``RSQ_LOST``, which sets interrupt
status bit 3. The timer restarts from zero whenever the head advances. While
no entry is present it also restarts whenever a report brings a new P, and
in the cycle in which a cell is accepted, because the cells just below that
P or sent beside that cell may still be on their way. A restart pulse of s
cancels a skip that is marked and has not taken effect.
``LOSS_TIMEOUT`` must exceed the discharge staging time plus the
32-slot skew plus the RX pipeline, and its reset value of 48 slots does. A
cell below P leaves at most the staging time after its stamp, which comes
before the report, so the same bound covers the cells still on their way when
a report arrives. The resequencer also keeps a 12-bit count of the cells it has skipped for each
source, wrapping, and every release carries the count of its source.

A skip that ends at a present entry releases that entry next. A skip up to
P, and the first of the two skips of a P 256 beyond the head, end at a
missing entry and release none. For each of them the resequencer sends a
skip notice instead, a release without a cell that carries the source's
skip count after the skip. The notice takes the second release lane ahead of
a second entry, also one of a flushing source, or the first lane when no
entry is released. Notices leave
one a cycle, the lowest source first, so each leaves the window within nine
cycles of its skip while the release queue has room, and it reaches
reassembly behind at most the eight releases queued before it. The egress
credit scheduler passes over skip notices, and they do not clear the flag
presented with the head.

An entry accepted in slot k has aged from the start of slot k +
``LOSS_TIMEOUT``. A fault-free cell trails a later cell of its source by less
than the timeout, so every missing entry before an aged one is lost. The
head is therefore skipped, as above, whenever it is missing and an aged entry
is present, without waiting for the timer:

* at the slot start at which an entry ages, the skip takes effect in phase 2
  of that slot, as a timer skip does;
* when a release or a skip brings the head to a missing entry while an aged
  entry is present, the skip takes effect at most eight cycles later. The
  rules above for cells that arrive before the skip takes effect apply to
  it as well.

The cells of one source lost together (one per link of a discharge slot, for
example) leave runs of missing entries between present ones. They are
skipped one after another within a few cycles, not one timeout each, so the
head waits one timeout for all of them. With a timeout
for each run, a few runs would hold the head back long enough for the
source's next cells to fall 256 or more beyond it, out of the window.

Entries age only for a ``LOSS_TIMEOUT`` of 2 to 255 slots. At 1 slot and
above 255 slots the timer alone skips, one run per timeout. After a change of
``LOSS_TIMEOUT``, an entry that had aged stays aged, and an entry accepted in
slot k that had not ages at the start of slot k plus the new value if that
slot start comes after the change. Otherwise only the timer skips before
it.

Every ``RSQ_*`` event is counted, up to eight of one kind for one source in
one cycle. A counter shows a cell's event from the eighth cycle after the
cell's last beat on its RX link, and a skip from the fifth cycle after the
cycle in which it takes effect.

Two cells of one source that take different links can arrive up to the skew
apart, and cells of one source may arrive on eight links in one slot. The
resequencer accepts eight cells per slot, all from one source, indefinitely.

7.2 Reassembly
--------------

Reassembly keeps one open packet per flow (source, port, class). A released
cell joins the open packet of its flow when its flow_seq is one more than
that of the flow's previous cell. The first cell of a flow after reset is
taken whatever its flow_seq. The cases below drop cells.

.. list-table:: Reassembly drops
   :header-rows: 1

   * - Case
     - Action
     - Counter (per egress port)
   * - flow_seq not the expected value, or a loss notice for the flow
     - open packet dropped; cells dropped up to the next sop, which starts a
       new packet
     - ``EBM_DROP_GAP``, once per open packet dropped. The cells that
       follow in the same run up to an eop, of a packet whose sop was lost
       too, are not counted again.
   * - 64 or more cells of the source skipped since the flow's previous cell
     - handled as a flow_seq gap
     - ``EBM_DROP_GAP``
   * - a non-sop cell with no open packet
     - cells dropped up to the next sop
     - ``EBM_DROP_GAP``, once for the run
   * - cells of the source skipped after the open packet's last cell, and
       no cell for the packet during ``REASM_TIMEOUT`` slots since
     - open packet dropped
     - ``EBM_DROP_TIMEOUT``

The skip rule catches a loss of a multiple of 64 cells of one flow, which the
6-bit flow_seq cannot see. The following rules complete the table.

* A run of dropped cells ends at an eop cell, or at a loss notice for a sop
  or eop cell. A non-sop cell after that starts a new run and is counted
  again.
* A sop that arrives while a packet is open, even in sequence, drops the open
  packet and is counted in ``EBM_DROP_GAP``. The sop starts a new packet.
* A 40th cell without eop drops the packet and is counted in
  ``EBM_DROP_GAP``.
* A loss notice while no packet is open changes nothing. A gap found while
  cells are already being dropped is not counted again.
* Every cell but the last of a packet is taken as 240 bytes.
* The reassembly timeout runs only for a packet whose source has skipped
  cells (``RSQ_LOST``) since the packet's last cell, as shown by the skip
  count of a later release or skip notice of that source (section 7.1).
  Until then the missing cells of
  the packet can only be waiting at the source or in flight, because a
  source's cells are released in pair_seq order and a run without faults
  skips none. A packet that waits behind higher classes under strict
  priority is therefore never dropped, however long the wait.
* The timeout fires between ``REASM_TIMEOUT`` - 64 and ``REASM_TIMEOUT`` +
  64 slots after the first release or skip notice of the source that shows
  such a skip. Every skip releases its next entry or sends a notice, so
  this follows the skip within a few cycles while reassembly takes
  releases, whether or not the source sends again. The dropped packet's
  stored cells are then freed, each lowering U_p (section 14.6). The reset
  value of 1024 slots frees a lost tail about 11 microseconds after the
  skip. With faults, a packet whose own cells are still coming is dropped if
  an unrelated cell of its source was skipped and the packet then waits
  longer than the timeout.
* ``EBM_*`` counters may trail the drop by a few cycles.

7.3 Host egress
---------------

A packet whose eop cell has joined is complete and waits in the queue of its
port and class. Each port sends whole packets, taking the next from the lowest
class number with a complete packet. Packets of one flow leave in the order
of their cells. Each master sends the packet bytes packed from byte 0 of the
first beat, ``tkeep`` all ones but on the last beat, ``tlast`` on the last
beat, ``tid`` = source core, ``tuser`` = class and ``tdest`` =
{``core_id_i``, port}. It sends at most one beat per cycle and holds the beat
while ``tready`` is low. Each packet sent is counted in ``EBM_PKT_OUT``.

A master reads the cells of its packets from the egress buffer one at a
time, at most one in every second cycle, and frees each cell as it reads it.
It holds up to three cells read ahead of the beat it presents, and that beat
can carry the last bytes of two cells, so up to five cells that it has read
wait for ``tready``. It picks the next
packet in the cycle after the read of the last cell of the previous one, or
once a packet completes if none waits, so a packet picked ahead leaves before
a packet of a lower class number that completes later. A pick chooses among
the packets whose eop cell joined before its cycle, so a packet whose eop
joins in the cycle of a pick waits for the next pick. While packets of one cell and at most 128 bytes wait complete and
``tready`` is high, a master therefore starts a packet in every second
cycle, which is 192 million packets per second. A cell read waits while a
cell write or the read of another master or of a drop walker takes its
bank, and the packet is delayed by as many cycles.

7.4 Restart of a peer
---------------------

The per-peer procedure of section 15.4 flushes the window of x. The flush
starts in the cycle after the procedure runs. It releases the present entries
in pair_seq order and skips each run of missing entries before a present
entry as soon as the head reaches it, without the loss timer. It ends when no
entry is left, and the head then becomes 0. Missing entries after the last
present one are not counted. Each skip of a flush is counted in ``RSQ_LOST``
and declared lost to the egress credit scheduler as a timeout skip is
(section 14.6). A flushing source is served first on the release lanes, but
a skip notice of another source takes the second lane from it (section
7.1), so that the notice keeps its own bound. A flush of r runs of missing
entries and p present entries ends within 4 r + (p + r) / 2 + 8 + m cycles
of the procedure while reassembly takes every release, where m is the number
of skip notices sent in those cycles. A source skips up to a P at most twice
per ``LOSS_TIMEOUT`` slots (the two skips of a P 256 beyond the head). With
the reset ``LOSS_TIMEOUT`` of 48 slots and seven other sources, m is at most
56, so a window of 128 present entries that alternate with 128 missing ones
is flushed within 704 cycles (176 slots).

From the cycle after the procedure runs until the restart wait of x ends
(below), every DATA cell of x is dropped before the window check and counted
in ``RSQ_QUIET_DROP`` of x. Such a cell takes no egress cell and is neither
accepted nor declared lost, so it releases no reservation. A cell that x
sent against a grant made after the quiet period can arrive while the flush
is still running or while its releases wait for reassembly. It is dropped
in the same way, because the scheduler would ignore its release, and its
position is skipped as a lost cell after the wait (section 7.1), which
releases its reservation.
``RSQ_QUIET_DROP`` takes one drop of a source per cycle, so a burst of drops
is counted over the following cycles. A procedure that runs again in the
quiet period continues the flush, or finds the window empty.

The restart wait of x runs from the cycle after the procedure until the
quiet period of x and the flush have both ended and every release of the
flush has passed the release handshake. It ends at most two cycles after
the last of these. In the wait neither the resequencer nor the egress credit
scheduler takes a sequence report of x, and the scheduler ignores the losses
and releases of x (section 14.10). Every cell and report that x sent before
the restart has arrived or been lost by the end of the quiet period (section
15.4), so every report taken after the wait describes the new pair state.
The first DATA stream of x after the wait is therefore treated as any
other, and cells lost at its end are skipped up to the P of the first report
beyond them (section 7.1), also when the fabric loses every one of them.
This holds after a reset of x, whose RESTART run gives this core a restart
pulse of x. A reset of this core gives a restart wait for every peer from
reset to the end of its first quiet period (section 15.4).

Reassembly applies the restart of x in the cycle after the quiet period of x
ends. A flush shorter than the quiet period has then released every cell of
the window. In that cycle every
flow of x is marked as not seen, so that its next cell is taken whatever its
flow_seq, and every flow of x without an open packet becomes idle. The cells
of the flush have joined their packets under the old state, so a packet that
they complete is delivered. The open packets of x are then dropped, one flow
of x per cycle over 32 cycles, their stored cells are freed, and each is
counted in ``EBM_DROP_GAP`` of its port. A flow whose drop meets a full queue
of dropped packets is visited again in another round. The reassembly timeout
scan waits while the flows are visited. Sources whose quiet periods end
together are visited one after the other. No cell that x sends after its
restart can reach reassembly in these cycles, because x sends again only
against a grant made after its quiet period. A flush that outlasts the quiet
period can still release cells of the window in these cycles, and the
outcome for such a cell is not specified.

8 Delivery identity
===================

In a run without faults every packet counted in ``ING_PKT_IN`` at core i for
OM j is delivered exactly once on port ``port`` of core j, with its bytes
unchanged, ``tid`` = i and ``tuser`` = its class. Packets that entered on one
ingress channel for one VOQ leave in the order they entered. Packets of
different ingress channels for one VOQ have no order between them.

Where faults occur, every packet that is not delivered is accounted for by a
packet drop counter (``EBM_DROP_GAP``, ``EBM_DROP_TIMEOUT``) or had every one
of its cells counted lost (``RSQ_LOST``, ``RSQ_NO_BUFFER``, ``LNK_CRC_ERR`` at
the receiver). No packet is delivered twice or with corrupted bytes.

9 Registers
===========

9.1 Access
----------

The APB4 slave is 32 bits wide with 12-bit byte addresses. Accesses complete
with ``pready`` high in the access phase, with no wait states from the fourth
rising edge after the release of ``rst_ni`` (section 2.1). ``pstrb`` must be all ones on writes. ``pslverr`` is raised for an
address outside the map below. Writes to read-only registers are ignored.

Configuration registers are shadowed. A write changes the shadow copy, and a
read returns it. ``COMMIT`` copies every shadow to the active configuration at
a slot boundary, so all cores of a chassis can switch together. The copy is
made at the clock edge that ends phase 0 of the slot, so the new values act
from phase 1 and the picks of that slot already use them. A commit written
before the first sync pulse is applied at the edge that ends phase 0 of
slot 1.

An address with ``paddr[1:0]`` not zero raises ``pslverr``. ``pstrb`` and
``pprot`` are ignored.

9.2 Map
-------

The registers are listed in the table below. Counters are 48 bits at two
addresses, LO (bits 31:0) and HI (bits 47:32 in bits 15:0). A read of LO
captures HI. A read of the HI word of the counter whose LO was read last
returns the captured value, and a read of any other HI word returns its live
bits. Counters are cleared only by reset and wrap at 2^48. A counter counts
every event, also when several of its events fall in one cycle.

.. list-table:: Register map
   :header-rows: 1
   :widths: 12 20 8 60

   * - Offset
     - Name
     - Access
     - Function
   * - 0x000
     - ``ID``
     - RO
     - 0x4D515601
   * - 0x004
     - ``STATUS``
     - RO
     - bit 0 synced, bit 1 ``arbiter_en_i``, bits 6:4 ``core_id_i``, bit 8
       commit pending
   * - 0x008
     - ``COMMIT``
     - RW
     - write: bits 15:0 slot number, bit 16 at-slot mode. With bit 16 set the
       shadows are applied at phase 0 of the slot with that number, otherwise
       at the next phase 0. Read: last value written, bit 31 pending
   * - 0x00C
     - ``IRQ_STATUS``
     - W1C
     - sticky: 0 sync error, 1 RX link down, 2 CRC error, 3 cell lost, 4
       reassembly drop, 5 ingress drop, 6 commit applied
   * - 0x010
     - ``IRQ_ENABLE``
     - RW
     - enables for ``IRQ_STATUS``; ``irq_o`` is the OR of enabled set bits
   * - 0x014
     - ``CLK_HOLD``
     - RW
     - bits 7:0 hold the clock gates of the TX links open (section 15.7)
   * - 0x040 + 4c
     - ``VOQ_THRESH[c]``
     - RW, shadow
     - bits 13:0, VOQ admission threshold of class c in cells, reset 1024
   * - 0x050 + 4c
     - ``SHARED_THRESH[c]``
     - RW, shadow
     - bits 13:0, buffer admission threshold of class c in cells, reset
       7872, 7488, 6912, 6144 for classes 0 to 3
   * - 0x060 + 4p
     - ``DRR_QUANTUM[p]``
     - RW, shadow
     - bits 13:0, DRR quantum of port p in bytes, reset 240
   * - 0x080
     - ``LOSS_TIMEOUT``
     - RW, shadow
     - bits 9:0, slots, reset 48
   * - 0x084
     - ``REASM_TIMEOUT``
     - RW, shadow
     - bits 11:0, slots, reset 1024
   * - 0x088
     - ``LINK_ERR``
     - RW, shadow
     - bits 3:0 ``DOWN_CRC``, reset 4; bits 11:8 ``UP_GOOD``, reset 4
   * - 0x08C
     - ``TX_ENABLE``
     - RW, shadow
     - bits 7:0, one per TX link, reset 0xFF
   * - 0x100
     - ``SYNC_ERR``
     - RO
     - off-schedule sync pulses
   * - 0x200 + 0x20c
     - ``ING_PKT_IN``, ``ING_DROP_ADMIT``, ``ING_DROP_TKEEP``,
       ``ING_DROP_OVERSIZE``
     - RO
     - channel c, at +0x00, +0x08, +0x10, +0x18
   * - 0x400 + 0x40l
     - ``LNK_CELLS_TX``, ``LNK_IDLE_TX``, ``LNK_CELLS_RX``, ``LNK_IDLE_RX``,
       ``LNK_CRC_ERR``, ``LNK_MISROUTE``, ``LNK_DOWN``, ``LNK_STAGE_DROP``
     - RO
     - link l, at +0x00, +0x08, ..., +0x38. ``LNK_CELLS_TX`` counts the
       DATA cells sent and ``LNK_IDLE_TX`` the IDLE cells sent, IDLE fill
       included. RESTART and SLEEP cells count in neither.
   * - 0x600 + 0x40s
     - ``RSQ_LOST``, ``RSQ_LATE``, ``RSQ_DUP``, ``RSQ_OUT_OF_WINDOW``,
       ``RSQ_NO_BUFFER``
     - RO
     - source s, at +0x00, +0x08, ..., +0x20
   * - 0x800 + 0x20p
     - ``EBM_PKT_OUT``, ``EBM_DROP_GAP``, ``EBM_DROP_TIMEOUT``
     - RO
     - egress port p, at +0x00, +0x08, +0x10

Interrupt status bits 2, 4 and 5 are set by any CRC error, reassembly drop
and ingress drop. Bit 3 is set by ``RSQ_LOST`` only. Bit 6 is set when a
commit is applied. A status bit set and cleared in the same cycle stays set.

9.3 Order of concurrent requests
--------------------------------

A write to ``COMMIT`` while a commit is pending replaces it. A write to
``COMMIT`` in the cycle that a pending commit is applied leaves the old one
applied and the new one pending. A register write
in the cycle that a commit is applied reaches the shadow only, and is applied
by the next commit. An APB read of a counter in the cycle it increments
returns the old or the new value, and the next read returns the new one.

10 Errors and counters
======================

Every error case of this release, its action and its counter are listed in
the table below.

.. list-table:: Errors
   :header-rows: 1

   * - Event
     - Action
     - Counter
   * - packet not admitted, tkeep violation, oversize
     - packet dropped at ingress
     - ``ING_DROP_*`` of the channel
   * - RX CRC error or framing error
     - cell and header dropped
     - ``LNK_CRC_ERR`` of the link
   * - dst not this core
     - cell dropped
     - ``LNK_MISROUTE`` of the link
   * - late, duplicate, out of window
     - cell dropped before any buffer write
     - ``RSQ_*`` of the source
   * - no free egress cell
     - entry kept as lost
     - ``RSQ_NO_BUFFER`` of the source
   * - loss timeout
     - missing entries skipped
     - ``RSQ_LOST`` of the source
   * - flow_seq gap, skip of 64 or more, reassembly timeout
     - packet dropped
     - ``EBM_DROP_GAP``, ``EBM_DROP_TIMEOUT`` of the port
   * - slot-sync pulse off schedule
     - realign
     - ``SYNC_ERR``

11 Shared resources
===================

The outcome where two requests meet on one resource is given in the table
below.

.. list-table:: Requests meeting on one resource
   :header-rows: 1

   * - Requests
     - Outcome
   * - two channels complete packets for one VOQ in one cycle
     - both join; their order is free (the design takes them in the order of
       its two append lanes)
   * - a pick and a packet join on one VOQ in one slot
     - the pick sees only cells that joined before the slot (section 6.2)
   * - dequeue requests of several groups on one ingress bank or TX link in
       one cycle
     - the oldest is read, group number breaking ties (section 6.4)
   * - reads and writes on one ingress bank in one cycle
     - the read goes first; writes are steered to other banks and wait,
       lowering ``tready``, when no bank can take them or, for one cycle,
       while the link to the channel's previous cell waits for a link RAM
       port
   * - two cells of one source with one pair_seq
     - the first accepted, the second dropped as a duplicate
   * - a cell and the loss timeout on the same head entry in one cycle
     - the skip wins and the cell is counted late
   * - a counter increment and an APB read
     - section 9.3
   * - a host master's pick and the join of an eop cell for its port in one
       cycle
     - the pick sees only packets whose eop joined before the cycle (section
       7.3)

12 Discharge slots and the central arbiter
==========================================

This section adds discharge slots to the static dispatch of section 6. The
row, the decision fields, the decision table and the counters follow this
section.

12.1 Overload row
-----------------

Each core keeps an overload row R with one bit per OM. For slot p and OM j
the net count is

    N(p, j) = W(p, j) - 8 H(p, j)

where W(p, j) counts the waiting cells of the 32 VOQs of OM j, each VOQ
limited to its balance, at the start of slot p before the picks of slot p,
and H(p, j) is the number of discharge slots toward OM j
(section 12.4) that the core has in its decision table at the start of slot p
and whose staging slot T - 6 is p or later, that is with (T - p) mod 128 from
6 to 64. The OM of a discharge with shift s is (i + s) mod 8 for core i. The
picks that stage a discharge (section 12.5) count as picks of its staging slot
T - 6, although most of them are made in the two slots after it. For
p = T - 5 and p = T - 4, W(p, j) therefore excludes the picks that the
staging would make if it ran to its end. That number is the smaller of the
links that section 12.5 gives its picks to (at most eight) and the sum, over
the 32 VOQs of the group, of the smaller of J_v and the VOQ's credit at the
staging snapshot. A staging that ends early (sections 6.2 and 6.4) in a
staging cycle before the one in phase 1 of slot p (cycle 3 for T - 5, cycle
7 for T - 4, counted from 0 in phase 2 of T - 6) counts in W(p, j) with the
picks that it made.

Each VOQ v adds min(J_v, B_v) to W. J_v is the waiting count of v, the cells
that have joined and have not been picked. B_v is the balance counted with the
same picks: the grants that the balance of phase 1 of slot p holds (section
14.8) less every pick of v of the slots before p, each staging pick in its
staging slot. Cells appended but not yet joined do not count in W.

Row bit j is updated once per slot. It becomes 1 when N(p, j) is at least
``LOAD_ON``, becomes 0 when N(p, j) is below ``LOAD_OFF``, and keeps its value
otherwise, with the thresholds in force in slot p. When both hold, which needs
``LOAD_OFF`` above ``LOAD_ON``, it becomes 1. The row is 0 after reset.

Every cell that a core sends in slot d carries in its row field the row
computed for slot d - 3. The row is carried in every cell type.

12.2 Central arbiter
--------------------

The core with ``arbiter_en_i`` high is the arbiter core a. Exactly one core of
a chassis is strapped so. Its engine holds a row matrix M with one row per
core. Row x (x not a) is the row field of the newest cell from core x that
arrived on x's static path, RX link (a - x) mod 8, with a good CRC, dst = a
and src = x, while that link was up. A cell arrives in the slot in which its
last beat is received, and a row that arrives in slot q is used from slot
q + 2. Row x reads as zero while the static-path link is down in phase 1 of
the slot of use, when no such cell has arrived since reset, and when the newest
one arrived more than ``ARB_ROW_AGE`` slots before the slot of use. Row a is
the row that core a itself sends in the slot of use.

In each slot t the engine decides target slot T = t + L, where L is
``ARB_LEAD``, from M as used in slot t. ``ARB_LEAD``, ``ARB_SPACING`` and
``ARB_ROW_AGE`` are the values in force in slot t, so a commit applied in
phase 0 of slot t already acts on its decision (section 9.1). Shift s (0 to 7)
is full when M[x][(x + s) mod 8] is 1 for every core x. A full shift s is a
candidate unless one of the following holds:

* shift s was ordered for any of the targets T - ``ARB_SPACING`` to T - 1
  (a spacing below 2 acts as 2);
* targets T - 3, T - 2 and T - 1 are all discharge slots;
* a TX link of the arbiter core is disabled in ``TX_ENABLE`` in slot t
  (section 12.8);
* the arbiter core's decision table holds a discharge for target t + 2 at
  the start of slot t, so the first copy of the order would leave in a
  discharge slot (section 12.8);
* the engine is quiet (section 12.6).

The engine keeps a round-robin pointer P, 0 after reset. If there are
candidates, the first of P, P + 1, ..., P + 7 (mod 8) that is a candidate is
ordered as the shift of T and P becomes that shift plus 1 (mod 8). Otherwise T
is a static slot. Each order is counted in ``ARB_ORDERS``.

12.3 Decision fields
--------------------

Every cell that the arbiter core sends in slot d, of any type and on every
link, carries the arbiter flag set, the target field (d + L - 2) mod 128 and
four entries for the targets d + L - 5 to d + L - 2, where L is the lead in
force in slot d - 5. Entry e (bits 83 + 4e to 80 + 4e) holds the decision for
target d + L - 5 + e as {discharge, shift}, discharge in the high bit, as the
core's decision table holds it at the start of slot d - 1 (section 12.4). A
static target has entry 0. A core sends the flag in slot d when
``arbiter_en_i`` was high in phase 0 of slot d - 2, and in slot 1 after its
first sync pulse when the strap was high in the cycle before the pulse. Cells
sent without the flag carry zero in bits 95:72. While the strap stays high,
each decision therefore leaves the arbiter core in four consecutive slots,
also across a change of L, because the lead of slot d - 5 keeps the window on
the decisions made before the change for three more slots. The first copy of
an order made in slot t leaves in slot t + 2, which the engine keeps static
(section 12.2), so it takes every static path. It carries the flag whatever
the strap does after phase 0 of slot t, because the engine reads the strap
in that phase and orders nothing in a slot that starts with the strap low
(section 12.6). Whenever ``arbiter_en_i`` falls, each order of the core
therefore reaches all cores and fabric elements with its first copy, or is
not made. Nothing can write a discharge for t + 2 into the arbiter
core's table after slot t starts, because its own orders target at least 16
slots ahead and the copies that it receives are its own.

12.4 Decision table
-------------------

Every core keeps a decision table of 128 entries indexed by target slot mod
128. A core takes the four entries of every cell that it receives with a good
CRC, dst equal to its core number and the arbiter flag set, on any RX link and
in any slot, while that link is up. A cell that arrives in slot q is taken
at the start of slot u = q + 2, and an entry for target T is written then only
if it is a discharge and (T - u) mod 128 is 1 to 64. The arbiter core writes
its own decision for T at the start of slot t + 1. A static entry writes
nothing, and a discharge for a target that already holds one changes nothing.
When entries taken at the same slot start disagree, the arbiter core's own
decision is written first, then the copy from the lowest-numbered RX link.
An entry is cleared to static at the end of its slot, so a decision is never
used 128 slots later. Cells whose last beat arrives before the cycle of the
first sync pulse after reset are ignored here and by the engine.

The table at the start of slot p is its content in phase 0 of slot p, with the
entries taken at that slot start and without the entry of slot p - 1.

Slot T is a discharge slot with shift s for a core when its table holds the
discharge for T at the start of slot T - 1. The discharge is in time when the
table held it at the start of slot T - 6, the staging slot, and late
otherwise. A late discharge is counted in ``DIS_LATE`` and sets interrupt
status bit 8. ``DIS_SLOTS`` and ``DIS_LATE`` count in slot T - 1.

12.5 Discharge slots
--------------------

In a discharge slot T with shift s every TX link of core i carries a cell for
OM (i + s) mod 8, so the fabric elements connect input i to output
(i + s) mod 8 on every link. Each link sends the cell staged for T on it, or
else an IDLE cell with dst (i + s) mod 8, counted in ``LNK_IDLE_FILL`` of the
link. Static cells never leave in a discharge slot. A static cell whose
departure slot becomes a discharge slot through a late discharge leaves in the
next static slot, after the cells queued before it. Each link holds four static
cells, so a group makes no static pick in slot p while four of its earlier
static picks are still to depart in slot p + 2 or later. Without late
discharges there are at most two such cells (the picks of slots p - 1 and
p - 2) and the rule never acts, but after two late discharges toward a busy
link it skips picks until the link has caught up. Every discharge slot is
counted in ``DIS_SLOTS``.

Group g = (i + s) mod 8 stages the cells of an in-time discharge. In eight
cycles from phase 2 of slot T - 6 it makes one pick per cycle, up to eight
picks in all, by the class and port rules of section 6.2 applied to each pick
in turn. The picks see the cells that joined by the start of slot T - 6, also
in step 4 of the port rule, and they stop when the group has no eligible VOQ
or when the read budget of section 6.4 refuses a pick. Pick k goes to the
k-th link that is enabled in the ``TX_ENABLE`` in force in slot T - 6
(section 9.1), counted from link 0, whether or not the group's own static
link is enabled. The group makes no static pick in slots T - 6 and
T - 5. No group makes a static pick in slot p when slot p + 4 is a discharge
slot that the table holds at the start of slot p. Staged cells take their
pair_seq in pick order with the static picks, as in section 5.1. A staged cell
whose link sends nothing in slot T, by the ``TX_ENABLE`` that section 5.2
reads for that slot, is dropped and counted in ``LNK_STAGE_DROP``. Such a cell
keeps the pair_seq and flow_seq that it took, so the receiver skips it after
its loss timeout. A link that
is enabled in slot T but got no pick sends IDLE fill, also when it was
disabled in slot T - 6. A late discharge stages nothing, so every link sends
IDLE cells in T. Every staged cell that its link sends reaches the link's
discharge queue before slot T - 1 starts, which the read budget of section
6.4 ensures wherever the cells are held, and the core checks it with an
assertion.

The first-stage delay of a staged cell is T less its packet's arrival slot.
Its departure slot is the discharge slot, so it may leave after static cells
of its VOQ that were picked later, by at most six slots. The loss timeout of
section 7.1 covers this.

Each link's discharge queue holds five cells, which covers every discharge
that can be staged at once (targets within six slots with at most three in a
row).

12.6 Lead, latency bound and quiet periods
------------------------------------------

``ARB_MAX_LAT`` holds the maximum one-way latency D of the chassis in slots
(section 5.4). A commit is refused when the shadow ``ARB_LEAD`` is outside 16
to 64 or below D + 13 for the shadow D. A refused commit applies no register,
sets bit 30 of ``COMMIT`` until the next write to ``COMMIT``, and sets
interrupt status bit 7, not bit 6. The bound covers the last of the four
copies (sent in slot T - L + 5), its flight of up to D slots, the two slots to
the table and the six slots of staging. The reset values L = 64 and D = 40
meet it.

The engine is quiet, and orders only static slots, in the slots below:

* slots 0 to L + 3 of the count started by the first sync pulse after reset;
* slot t and the L + 3 slots after it, when ``arbiter_en_i`` in phase 0 of
  slot t differs from its value in phase 0 of slot t - 1, for t from 2 on;
* slot c and the max(L_old, L_new) + 3 slots after it, when a commit applied
  in phase 0 of slot c changes L.

L is the lead in force in the slot that starts the period. Decisions announced
before a quiet period are therefore never contradicted by a later one. An
engine whose core has ``arbiter_en_i`` low in phase 0 of slot t orders nothing
for that slot. Followers need no lead value, because targets are absolute slot
numbers.

12.7 Registers and counters
---------------------------

The registers and counters of this section are listed in the table below.
The configuration registers are shadowed as in section 9.

.. list-table:: Discharge registers
   :header-rows: 1
   :widths: 12 20 12 56

   * - Offset
     - Name
     - Access
     - Function
   * - 0x018
     - ``LOAD_ROW``
     - RO
     - bits 7:0, row R(p - 2) when read in slot p, the row that the cells
       sent in slot p + 1 carry
   * - 0x090
     - ``ARB_LEAD``
     - RW, shadow
     - bits 6:0, lead L in slots, reset 64
   * - 0x094
     - ``ARB_MAX_LAT``
     - RW, shadow
     - bits 5:0, maximum one-way latency D in slots, reset 40
   * - 0x098
     - ``ARB_SPACING``
     - RW, shadow
     - bits 5:0, slots between orders of one shift, reset 2
   * - 0x09C
     - ``ARB_ROW_AGE``
     - RW, shadow
     - bits 7:0, slots after which a row reads as zero, reset 16
   * - 0x0A0
     - ``LOAD_THRESH``
     - RW, shadow
     - bits 13:0 ``LOAD_ON``, reset 8; bits 29:16 ``LOAD_OFF``, reset 4
   * - 0x120
     - ``DIS_SLOTS``
     - RO
     - discharge slots executed
   * - 0x128
     - ``DIS_LATE``
     - RO
     - late discharges
   * - 0x130
     - ``ARB_ORDERS``
     - RO
     - discharge slots ordered by this core's engine
   * - 0x140 + 0x8l
     - ``LNK_IDLE_FILL``
     - RO
     - IDLE cells sent by link l in discharge slots

The counters of this section keep their own HI capture. A read of one of
their LO words captures HI for this group only, and a LO read of any other
counter leaves it unchanged, and the other way round.

Interrupt status bit 7 is set by a refused commit and bit 8 by a late
discharge.

12.8 Disabled links and resets
------------------------------

The engine orders nothing while a TX link of the arbiter core is disabled,
because the fabric element behind that link would never hear the decision.
The copies of an order leave up to five slots after it is made, so the
arbiter core applies a cleared ``TX_ENABLE`` bit three slots later than
section 5.2 states. On the arbiter core a link disabled by a commit applied in
slot c sends its last cell in slot c + 4 instead of c + 1, either a cell
already queued for it or an IDLE cell. Static picks and staging use
``TX_ENABLE`` as it is in force, on every core.

A core that receives a cell with a good CRC and dst equal to ``core_id_i`` on
an RX link that is up, after its reset and before its first sync pulse, has
restarted in a running chassis. Its decision table lacks the discharges
announced before the reset, and their targets lie before slot S + 64, where S
is the slot of its first sync pulse. Such a core makes no static pick in slots
S to S + 59, so no static cell departs before slot S + 64. In those slots its
links send RESTART cells (section 15.4) unless its table holds a discharge for
the slot, which it stages and sends as usual. A RESTART cell sent in a slot
that the fabric elements shift reaches another core, which drops it and
counts it in ``LNK_MISROUTE``. A core that receives no such cell before its first sync pulse
is not held. This is the case when the whole chassis leaves reset together,
because no core sends before the sync pulse.

A reset of the arbiter core loses its engine history. The engine is then quiet
for L + 4 slots after the first sync pulse (section 12.6), so no later order
contradicts one announced before the reset, and the core is held as above.
A copy sent in a static slot reaches all eight cores and all eight fabric
elements, and the first copy of every order is sent in a static slot, slot
t + 2 for an order made in slot t (section 12.2). The outcome of a reset of
the arbiter core in the five slots after an order is given in the table
below. In each case, with every link up, the other cores and every fabric
element apply the same route in the target slot.

.. list-table:: Arbiter core reset after an order made in slot t
   :header-rows: 1
   :widths: 34 16 50

   * - Reset asserted
     - Copies sent
     - Target slot t + L
   * - in slot t + 1, or in slot t + 2 before the first beat
     - none
     - static everywhere, the order is lost
   * - inside a cell of slot t + 2
     - the first, cut short
     - static everywhere, because the cut copy fails its CRC
   * - in slot t + 3, t + 4 or t + 5
     - 1, 2 or 3 whole, and perhaps one cut short
     - discharge slot at every core and fabric element

The fabric elements must therefore take decision fields only from a cell
that has entered them whole with a good CRC, as the cores do. An element
that acts on the first beat would discharge a slot that no core knows of
when a reset cuts the first copy.

The arbiter core's own table loses the order. It sends nothing while it is
in reset or unsynchronised. If its first sync pulse comes before the target
of an order announced before the reset, the RESTART or IDLE cells that it
sends in that slot go out static into a shifted fabric. The cores that receive
them drop them and count them in ``LNK_MISROUTE``. No DATA cell is among
them, because the core is held, and the peers hear RESTART in the other
slots of the quiet period. The case cannot arise when the arbiter core's
first sync pulse comes L slots or more after its reset.

13 Parts not built yet
======================

Every part specified in this document is built in this release. RESTART is
built in the link layer, the arbiter, the dispatcher, credit
accounting, the egress credit scheduler, the resequencer, reassembly and the
restart unit ``mqv_restart`` (sections 7.4, 14.10 and 15.4).

14 Credits
==========

Credits keep the egress buffer from overflowing. The input module of core i
sends a cell of a VOQ only against a credit that the VOQ's output module has
granted, and an output module grants a cell only against egress space that it
reserves for it, at a rate paced per host port. Requests and grants travel as
cumulative counts mod 128 in the request and grant fields of the header
(section 5.1). Credit accounting holds the input side, and the egress credit
scheduler the output side.

14.1 Input module counts
------------------------

For each VOQ v credit accounting keeps three cumulative counts, all 0 after
reset: E, the cells appended to v (all cells of a packet at once, at the IBM's
enqueue event), S, the cells picked from v, and G, the newest credit count granted to v by its
OM. E - S is the number of cells held for v and G - S is its balance. The
waiting cells of v, which the dispatcher and the load monitor use (sections
6.2 and 12.1), are the cells that have joined and have not been picked. They
are never more than E - S (section 14.8). The counts never wrap in the
reference model. The hardware keeps E - S and G - S in 14 bits and
G mod 128, which suffices because the ingress buffer holds 8192 cells and the
balance never exceeds E - S + 63.

A pick consumes one credit of its VOQ in the cycle of its dequeue handshake,
and S counts it from that cycle. A VOQ may be picked only while its balance
exceeds its picks in flight (section 14.8). A pick without credit is a design
error and is caught by an assertion.

The request count of v is Q = min(E, G + W) mod 128, where W is
``CRD_WINDOW``. While W is constant Q never decreases. It advances as grants
arrive, so a VOQ of any depth keeps its request within reach of the OM's
count.

14.2 Output module counts
-------------------------

For each flow f = (x, p, c) of source x, port p and class c the egress credit
scheduler keeps R_f, the newest request count heard, and G_f, the credits
granted, both mod 128 and 0 after reset. The flow has room for k grants while

    D_f = (R_f + A(c) - G_f) mod 128

is at least k and at most 63, where A(c) is ``CRD_ALLOW[c]``, the standing
allowance of class c. A value of D_f from 64 to 127 gives no room (it follows
a decrease of A). With A(c) above 0 the OM grants A(c) cells to an idle flow
without a request, so a flow can restart without a round trip. Each grant adds
1 to G_f.

W + A(c) must lie in 1 to 63 for every class, and every core of a chassis
must hold the same W and A. The OM's grant count then leads the IM's by at
most W + A(c), and the IM's request leads the OM's R_f by at most the same,
so every count that a receiver should apply is 1 to 63 ahead. A commit whose
shadow values break the bound is refused as in section 12.6.

14.3 Message intake
-------------------

A core takes request and grant fields only from the headers that link RX
forwards (good CRC, dst equal to ``core_id_i``, link up, any cell type) on the
pair's static path, which is RX link r, 1 to 7, with src = (i - r) mod 8.
Fields of cells on other links, such as copies sent in discharge slots, and
all request and grant fields on RX link 0 are ignored. The pair from core i to itself is
internal. Its fields pass inside the core (section 14.8) and follow the same
rules.

A grant field {port, class} names VOQ {src, port, class} of the receiving IM,
and a request field {port, class} names flow {src, port, class} of the
receiving OM. A field with its valid bit set is compared with the held count
H (G of the VOQ, or R_f) as d = (count - H) mod 128, and applied as the
table below shows.

.. list-table:: Applying a cumulative count
   :header-rows: 1

   * - d
     - Grant field at the IM
     - Request field at the OM
   * - 0
     - no change
     - repeat: the flow's grant entry is marked (section 14.4)
   * - 1 to 63
     - G becomes G + d
     - R_f becomes the count
   * - 64 to 127
     - stale, ignored, counted in ``CRD_STALE_RX`` of the OM
     - stale, ignored, counted in ``ECS_STALE_RX`` of the source

A repeated request therefore makes the OM send its current grant again, so a
VOQ whose grant message was lost is healed by its next request.

14.4 Message selection
----------------------

The request field of a cell to OM j names one of the 32 VOQs of OM j, and the
grant field of a cell to core x names one of the 32 flows of source x, each by
entry index 4 x port + class. For each pair and direction the sender keeps a
pointer P and, for each entry, the count last sent and a mark, all 0 after
reset. An entry is pending when its count (Q, or G_f) differs from the count
last sent, or when it is marked. The entry chosen is the first pending one in
the order P, P + 1, ..., P + 31 (mod 32), or P itself when none is pending,
and the field carries valid 1, that index and the entry's count. A changed
value therefore goes first, and otherwise the 32 entries are refreshed in
turn, so a lost message heals without a timer.

The field carried by every cell that core i sends to core j in slot d is
chosen in slot d - 2, from the counts after the events of slots up to d - 3
(section 14.8). The message is sent when the pair's static link sends a cell
of any type to j in slot d. Link TX reports this in phase 0 of slot d - 1, and
only then does the sender record the count as sent, clear the entry's mark if
it was set when the entry was chosen, and set P to the index plus 1, before it
chooses for slot d + 1. A mark set after the choice is kept. In a discharge
slot with another shift, or while the static link is disabled or the core is
unsynchronised, the message is not sent and the state is kept. While the
partner is in a restart or quiet period (section 14.10) the partner ignores
the field, so the sender keeps its state as if the message had not been sent.
The internal pair sends in every slot. A field is all zero until the first
choice after reset.

14.5 Grant decision
-------------------

Each port p decides once per slot and grants at most two cells in it. The
decision of slot q uses the state after the events of slots up to q - 1 and
the grants of slots up to q - 1 (section 14.8). It runs these steps:

1. The candidates are the 32 flows of port p with room for a grant.
2. The first grant needs a pacing level B_p above 0, and the second B_p
   above 3840.
3. The grants must fit as ordinary grants, or else as a loan (section 14.6).
4. Ordinary grants are chosen by class weight, then by source weight. The
   second grant is chosen like the first, from the weight state that the first
   left, and the flow of the first stays a candidate only if it had room for
   two.

Class choice uses a pointer PC and a count NC per port, both 0 after reset.
Let K be the classes that hold a candidate. If PC is in K and NC is below the
weight of class PC, class PC is chosen and NC increases by 1. Otherwise the
first class of K in the order PC + 1, PC + 2, PC + 3, PC + 4 (mod 4) is
chosen, PC becomes that class and NC becomes 1. The source within the chosen
class c is chosen the same way over the eight sources, with a pointer PS and
a count NS per port and class and the source weights. The weights are
``EGR_CLASS_WEIGHT`` and ``EGR_SRC_WEIGHT``, and a weight of 0 acts as 1.

Pacing counts bytes. B_p is held in sixteenths of a byte and is 61440 (16
payloads) after reset. With the grants of slot q it becomes

    B_p = B_p + min(RATE_p, max(0, 61440 - B_p)) + F_p - 3840 n_p

held at most 524287, where RATE_p is ``EGR_RATE[p]``, n_p is the number of
grants of port p in slot q and F_p is the refund 16 x (240 - length) summed
over the cells of port p accepted by the resequencer in slot q. A grant is
therefore charged a full payload and its unused bytes come back when the cell
arrives. The refill stops at 16 payloads, but refunds are kept in full,
because they return in bursts a round trip later. The headroom and the full
refunds let B_p ride out those bursts, so that short packets get two grants
in nearly every slot. Lost cells are not refunded. The reset rate of 2083
is 99.98 Gb/s of payload.

14.6 Egress space
-----------------

Every grant reserves one egress cell until the cell is accepted or declared
lost. For each source x the scheduler keeps the reservations in flight

    F_x = grants to flows of x - cells of x accepted - cells of x declared lost

where a cell is accepted when the resequencer takes it into its window
(section 7.1), with or without a free egress cell, and declared lost when the
resequencer skips it (``RSQ_LOST``). F_x is exact, and for every source the
grants equal the accepted cells plus the declared losses plus F_x at all
times.

For each port p the scheduler counts the cells charged to the port, U_p, 0
after reset. U_p increases by 1 for each grant of a flow of p. It decreases
by 1 for each stored cell of p freed (read by the port's master, or dropped
by reassembly), by 1 for each cell of p accepted without an egress cell
(``RSQ_NO_BUFFER``), by g when the resequencer releases a cell or loss
notice of flow f of port p whose flow_seq is g (mod 64) beyond the flow's
expected count, by n when a sequence report of a flow of p resolves, and by
K(x, p) when source x settles, as described below. The expected count e_f
of a flow is a count mod 128, 0 after reset. A release with gap g adds
g + 1 to it, so its low six bits are the released flow_seq plus 1, and g
counts the cells of the flow skipped before the release, less any multiple
of 64.

Cells lost at the tail of a flow show no gap, and neither do 64 cells of a
flow lost at once. The sequence reports of the flow's VOQ take them back.
The scheduler takes the reports of an IDLE or SLEEP cell (section 5.1) that
the resequencer passes on (section 7.1), which come from RX link r, 0 to 7,
and source (i - r) mod 8, so the internal pair gives reports too. A report
names flow f of source x, its stamp count s and its position P. The
scheduler holds at most one report per source and ignores a report of x that
arrives while one is held or while x is held under section 14.10. No report
of x is passed on in the restart wait of x (section 7.4), the span in which
releases and losses of x are ignored, so the scheduler takes and holds none
in it.

The resequencer presents for each source x its head H_x and a flag D_x, set
while no release of x has left the window without reaching the scheduler
(section 7.1). Skip notices are not counted as releases here, and the
scheduler passes over them. D_x is clear from the read of an entry of x out of the
window until its release is presented to the scheduler. A held report of x
resolves in cycle c when H_x equals P and D_x is set, as presented in cycle
c - 1. Every cell of x with pair_seq below P has then been released to the
scheduler or declared lost, and none at P or above has been released. The
resolution reads e_f, K(x, p) and the counts of unused grants after every
event presented up to cycle c - 1, as the settle does, so the
n = (s - e_f) mod 128 cells of the flow that e_f does not count were lost.
It takes n from U_p and from K(x, p), lowers the flow's count of grants not
yet used (below) and the owner's due by n, each down to 0, and sets e_f to
s. It leaves the open state of the flow as it is, because the source may
still hold the rest of the packet and wait for lent grants. F_x does not
change, because the lost cells left it when they were declared lost.

A held report whose (P - H_x) mod 512 lies in 256 to 511, behind the head,
is dropped without effect, and a resolved report is dropped. A settle of x
and a restart pulse of x drop x's report in their own cycle, so that no
report resolves in the cycle of a settle or of a restart. At most one report
resolves per cycle, the one of the lowest source, and a report that could
resolve in the same cycle is kept. The resolution counts as an event
presented in cycle c (section 14.8). The count is exact while fewer than 128
cells of one flow are lost and not yet counted, and n never exceeds K(x, p).

On an awake pair without DATA the report pointer names each of the 32 VOQs
once in 32 slots, so the lost cells of a flow are released within about 32
slots of their skip and the release of the cells before it. A sleeping link
sends a report with each keep-alive SLEEP cell (section 15.2). A report that
the head passes before it resolves is replaced by a later one, and once the
pair has no DATA on its way the head stays at the P of every later
report. A pair that sends DATA in every static slot carries no report, and
its lost cells stay charged until its next IDLE or SLEEP cell, a gap of the
flow or the settle below. Cells lost at the end of a pair's DATA stream, with
no later cell of the pair, are skipped ``LOSS_TIMEOUT`` slot starts after the
resequencer takes the first report of x whose P lies beyond them, and the
skip brings the head to that P (section 7.1). They then leave F_x, and the
report of x held at that P, or else the next report of x, resolves and takes
them from U_p. Where the source's cells stopped while every grant was used, x
settles instead once F_x is 0. This holds for the first DATA stream of x
after a restart as for any other (section 7.4).

For each
source x the scheduler counts the cells of x accepted and not yet released,
0 after reset. A release that is ignored under section 14.10 does not
decrease this count. Source x settles in cycle c when F_x and this count
are 0 and some K(x, p) is above 0 (section 14.10), with the counts taken
after the grants applied up to cycle c and the events presented up to
cycle c - 1. Every grant to x has then been used and its cell accepted or
declared lost, so K(x, p) holds lost cells only. The settling counts as an
event presented in cycle c (section 14.8). Every K(x, p) is taken from U_p and
becomes 0, and the expected count of each flow f of x becomes G_f, the stamp
count of its next cell, so later releases count no gap for the cells taken
back. A flow whose expected count changes by other than a multiple of 64
is no longer open. A standing
allowance A(c) above 0 keeps an idle flow's grants unused, so such a source
does not settle and its lost cells are taken back by the reports alone. U_p
is never below the port's stored cells plus its cells in flight.

U_p is split into a lent part L_p, 0 after reset, and an ordinary part
O_p = U_p - L_p. Every decrease of U_p is taken from L_p first, down to 0, and
the rest from O_p. This holds also while the port has no flow to lend to,
although its ordinary grants may then wait until the lent cells have drained.
Taking the decreases off O_p first would let ordinary grants place cells of
open packets in the space that L_p still counts, and a later loan could then
find too little room to complete any of them (section 15.9). The buffer of N cells (4096) is divided into a share of
M cells (``EGR_PORT_MIN``) and a held-back packet of 40 cells for each port,
and a pool of N - 8 (M + 40) cells shared by all ports. The pool use is the
sum over the ports of max(0, O_p - M).

Ordinary grant k (1 or 2) of port p in a slot fits when all of the following
hold:

* U_p + k is at most C (``EGR_PORT_CAP``);
* O_p + k is at most M, or the pool use plus 16 is at most N - 8 (M + 40);
* the egress buffer's count of free cells less the sum of F_x over the
  sources is at least 24.

No grant of any kind is made while the last condition fails. Eight ports grant
at most 16 cells in a slot, so the margins of 16 keep one slot's grants
within the pool and the free cells. The eight further free cells cover the
egress cell that each RX link holds ready (section 7.1), so a granted cell
never finds none ready for its link while another link holds the last free
cells. The sum of O_p stays at most N - 320, and
with the loans the sum of U_p stays at most N. The bound assumes a constant M.
A commit that changes M while a port holds more than M ordinary cells can
overbook the pool until that excess drains, and only the free cell condition
then keeps the buffer from overflowing.

When port p has a candidate and B_p above 0 but the first ordinary grant does
not fit, the port lends its held-back packet. A loan goes only to the port's
owner flow f and only within its request, so lent grant k fits while
(R_f - G_f) mod 128 lies in k to 63, L_p + k is at most 40 and the free cell
condition above holds. A port therefore lends only where W is at least 1.
Lent grants add to L_p as well as to U_p and leave the weight state
unchanged.

For each of its flows the port counts the grants not yet used, 0 after reset.
A grant adds 1, and a release of a cell or loss notice of the flow whose
flow_seq is g beyond the expected count uses g + 1, down to 0. The owner's
due is the number of its grants up to its last lent grant not yet used. When
lent grants are applied it becomes the owner's count, which includes them,
and it falls with the owner's releases in the same way. The owner is kept while its flow is open or
its due is above 0, even in a slot in which it cannot take a loan.
Otherwise the new owner is the first flow that is open and has room within
its request, in the order of index 4 x source + class from the port's lend
pointer LP (0 after reset), and LP becomes that index plus 1. If no flow
qualifies, the port has no owner and grants nothing. A second lent grant goes
to the owner if its request has room for two. A RESTART of a source, and the
settling of a source, clear the counts of its flows and the due when the
source owns the loan. A resolved report lowers them as given above.

A lent grant that the owner's source uses after the owner's eop is released
opens the flow's next packet, and the owner is kept until that packet is
closed too. Every lent cell still charged therefore belongs to a complete
packet, which drains to the host, or to the owner, and L_p is never more
than those cells. An open packet of up to 40 cells can therefore complete
once the port's earlier loans have drained to the host, so partial packets
cannot fill the buffer. Loans within the request never wait at an idle
source as part of its allowance, where they would hold the owner.

A flow is open from the release of a cell with sop and without eop. After
each release of the flow it is open only if the entry is a cell, not a loss
notice, and either the cell has sop and no eop, or the flow was open, the
cell is in sequence (g = 0) and it has no eop. A reassembly timeout drop of
the flow's open packet (section 7.2) closes the flow in the second cycle
after the timeout scan reads the flow. A release of the flow that passes
the release handshake from that read on follows the drop in reassembly, so
it sets the open state by the rule above and the drop does not clear it.

A loan owner whose lost cells end its stream therefore keeps the loan while
its source holds the rest of the packet, and gives it up when the reassembly
timeout drops its stored part. Where the source sends nothing more, the
port gets its loan back at most ``LOSS_TIMEOUT`` slot starts plus nine
cycles after the resequencer takes the first report of x beyond the lost
cells (section 7.1), and then ``REASM_TIMEOUT`` + 64 slots and the few
cycles of the drop. That is about 1,140 slots with the reset values.
Several flows whose packets lost their tails at one port are each closed
this way, and their stored cells are freed, so the port grants again
without any further cell.

14.7 Control wake
-----------------

Messages ride cells that are sent anyway. So that a pair cannot stall on a
sleeping link, both sides raise a wake request toward a partner core (not
for the internal pair) as follows. A wake request is held until a message to
that core is reported sent. ``CRD_WAKE`` and ``ECS_WAKE`` count every time
K reaches ``CTRL_WAIT``, also while an earlier request is still held.

* IM side, toward OM j. In each slot a count K_j is updated once, in phase 1.
  If some VOQ of OM j is blocked (waiting cells and a balance of 0) and no
  grant from j was applied in the previous slot, K_j increases by 1, and
  otherwise it becomes 0. When it reaches ``CTRL_WAIT`` every blocked VOQ of
  OM j is marked, from the choice made in the same slot, so its request is
  sent as a repeat. The wake request is raised and K_j becomes 0.
* OM side, toward core x. In each slot a count K_x is updated once, in phase
  1. If some grant entry of x is pending and no message to x was reported
  sent in phase 0 of that slot, K_x increases by 1, and otherwise it becomes
  0. When it reaches ``CTRL_WAIT`` the wake request is raised and K_x becomes
  0.

A ``CTRL_WAIT`` of 0 disables both. Together with the repeat rule of section
14.3, a blocked VOQ whose grant was lost gets it back even when both links of
the pair sleep. Section 15.2 gives the effect of a wake request at the link.

14.8 Timing inside the core
---------------------------

Credit accounting and the egress credit scheduler count an event presented
to them in cycle c from cycle c + 2. An event presented in slot q (phases 0
to 3) therefore counts for the choices and decisions made in slot q + 1 and
later. The events and the cycle in which each is presented are given in the
table below. The names in parentheses are signals of ``mqv_core``.

.. list-table:: Credit events
   :header-rows: 1
   :widths: 45 55

   * - Event
     - Presented in
   * - packet append, E increases by its cells
     - the cycle of the IBM's enqueue event (``enq_valid``, ``enq``)
   * - pick, S increases by 1
     - the cycle of the dequeue handshake (``deq_fire``, ``deq``), static
       and staging picks alike
   * - request or grant field of a forwarded header
     - the cycle link RX forwards the header (``rx_hdr_valid``, ``rx_hdr``)
   * - field of the internal pair
     - phase 0 of slot d - 1, for the field of slot d (``crd_int_gnt`` to
       credit accounting, ``crd_int_req`` to the scheduler)
   * - cell accepted, with or without an egress cell
     - the cycle the resequencer classifies it
   * - cells declared lost
     - the cycle of the skip
   * - sequence report of a forwarded header
     - the cycle link RX forwards the header (``rx_hdr_valid``, ``rx_hdr``)
   * - head and release flag of a source
     - every cycle, from the resequencer
   * - release of a cell or loss notice to reassembly
     - the cycle of the release handshake
   * - stored cell freed (read by the port's master, or dropped by
       reassembly)
     - the cycle the cell returns to the free list
   * - egress buffer free count
     - the value in phase 1 of the deciding slot

The dispatcher registers the same enqueue event and joins the cells no
earlier than cycle c + 2 (at once when the append is late, otherwise at a
later slot start, section 6.2). E therefore counts every cell from the cycle
in which a late append joins, and before any other join, so E - S never
falls below the joined cells not yet picked.

Within slot q both units take their counts in phase 1, choose the message
entries and the first grant of each port in phase 2, load the fields and
choose the second grants in phase 3, and in phase 0 of slot q + 1 present the
fields, take the sent reports and apply the grants of slot q. The grants are
applied after the events presented up to phase 3 of slot q, so L_p and B_p
see those events first. The grants of slot q appear on ``ecs_grant`` in
phase 0 of slot q + 1, one cycle.

The balance that credit accounting presents to the dispatcher
(``crd_balance``) in cycle c counts the events presented up to cycle c - 2.
The credit of a VOQ in cycle c is that balance less its picks that the
balance does not count yet. These are the pick handshaken in cycle c - 1 and
a pick whose dequeue request still waits for its handshake, at most two
because a group holds one request and makes at most one handshake per cycle.
A VOQ may be picked only while its credit is above 0. The dispatcher applies
the rule at its snapshot in phase 1 of slot p, as follows.

* Static pick. A VOQ is eligible in slot p when its credit in phase 1 is
  above 0. The group makes no other pick between the snapshot and the
  handshake, and balances only grow between picks, so the rule holds at the
  handshake too.
* Staging picks (section 12.5). At the staging snapshot each VOQ may give at
  most its credit in phase 1, and at most the cells it holds. Grants that
  count later do not add to the staging. A VOQ stopped by this credit limit
  keeps its deficit, because the rule of section 6.2 step 4 looks only at the
  cells it holds.
* Static pick after a staging. The last staging cycle of a discharge in slot
  T is phase 1 of slot T - 4, the cycle of that slot's snapshot. The snapshot
  takes a staging pick of that cycle off the credit and the waiting count of
  its VOQ, because it counts as a pick of slot T - 6.

In slot terms the credit at the snapshot of slot p holds every grant field
forwarded in slot p - 1 or earlier, the internal grant field of slot p, and
every pick of the slots before p, each staging pick in its staging slot.

A pick without a credit is caught by an assertion in every core. The check
counts the balance at the handshake with the grants counted by then.

14.9 Registers, counters and interrupts
---------------------------------------

The credit registers are listed in the table below. Configuration registers
are shadowed as in section 9.

.. list-table:: Credit registers
   :header-rows: 1
   :widths: 12 20 12 56

   * - Offset
     - Name
     - Access
     - Function
   * - 0x01C
     - ``CRD_FREE``
     - RO
     - bits 12:0, free cells less the reservations in flight at the last
       decision, 0 when negative
   * - 0x0A4
     - ``CRD_WINDOW``
     - RW, shadow
     - bits 5:0, request window W in cells, reset 48
   * - 0x0A8
     - ``CRD_ALLOW``
     - RW, shadow
     - bits 8c + 5:8c, standing allowance A(c) of class c in cells, reset
       section 14.11
   * - 0x0AC
     - ``CTRL_WAIT``
     - RW, shadow
     - bits 7:0, slots before a control wake, reset 16, 0 disables
   * - 0x0B0
     - ``EGR_CLASS_WEIGHT``
     - RW, shadow
     - bits 4c + 3:4c, grant weight of class c, reset 1
   * - 0x0B4
     - ``EGR_SRC_WEIGHT``
     - RW, shadow
     - bits 4x + 3:4x, grant weight of source x, reset 1
   * - 0x0B8
     - ``EGR_PORT_MIN``
     - RW, shadow
     - bits 12:0, share M of each port in cells, reset section 14.11
   * - 0x0BC
     - ``EGR_PORT_CAP``
     - RW, shadow
     - bits 12:0, cap C on the cells charged to a port by ordinary
       grants, reset section 14.11. A loan adds up to 40 (section 14.6).
   * - 0x0C0 + 4p
     - ``EGR_RATE[p]``
     - RW, shadow
     - bits 15:0, pacing rate of port p in sixteenths of a byte per slot,
       reset 2083
   * - 0x300 + 0x20j
     - ``CRD_GRANT_RX``, ``CRD_STALE_RX``, ``CRD_WAKE``
     - RO
     - OM j, at +0x00, +0x08, +0x10: grant fields applied, stale grant
       fields, IM-side control wakes
   * - 0x900 + 0x20p
     - ``ECS_GRANTS``, ``ECS_LENT``, ``ECS_NO_SPACE``
     - RO
     - port p, at +0x00, +0x08, +0x10: cells granted, of them lent, slots
       with a candidate and B_p above 0 but no grant
   * - 0xA00 + 0x10x
     - ``ECS_STALE_RX``, ``ECS_WAKE``
     - RO
     - source x, at +0x00, +0x08: stale request fields, OM-side control
       wakes

A commit is also refused, as in section 12.6, when W + A(c) is outside 1 to
63 for a class or 8 (M + 40) exceeds the egress buffer's N cells. Interrupt
status bit 9 is set by every stale request or grant field.

14.10 RESTART
-------------

A core that hears RESTART from core x voids its credits toward x and
releases x's reservations, as follows. The input module side is built in
credit accounting and the output module side in the egress credit scheduler,
and both take the restart pulse and quiet level of the restart unit
(section 15.4).

* IM side: for every VOQ of OM x, S and G become 0 and E becomes the waiting
  count, so the balance is 0 and no cell leaves on an old credit. The
  request entries of the pair are marked.
* OM side: R_f, G_f, the sent counts, the marks, the expected count and
  the open state of x's flows become 0, x's held report is dropped, F_x is
  released, and each port's U_p
  loses the cells of x still charged to it. A loan owned by a flow of x ends,
  because the flow is no longer open. No register counts the released
  reservations.
* Either side ignores the pair's request and grant fields during its own or
  the peer's quiet period, and the OM grants nothing to x in it. Drops in the
  quiet period release nothing.

For the OM side the scheduler keeps K(x, p), the cells of source x charged
to port p, 0 after reset. K(x, p) increases by 1 for each grant of a flow of
x and p, and decreases by 1 for each cell of x and p accepted (with or
without an egress cell) and by g for each gap counted for a flow of x and p
(section 14.6), and it becomes 0 when x settles. A restart of x takes
K(x, p) from U_p and sets it to 0, and it clears the count of cells of x
accepted and not yet released. Source x does not settle in that cycle or
the next, so K(x, p) is taken from U_p once. The cells of x that are stored therefore
stay charged until they are freed, and the cells in flight or skipped are
taken back at once. Like every decrease of U_p, this one comes off L_p
first.

The scheduler has one restart input per source (``peer_restart_i``, a pulse
of one cycle) and one quiet input (``peer_quiet_i``, high during the quiet
period toward x). The table below gives the timing of a pulse for x in cycle
c.

.. list-table:: Restart timing at the output module
   :header-rows: 1
   :widths: 40 60

   * - Cycles
     - Action
   * - c
     - Events of x presented in cycle c are counted as usual.
   * - c + 1
     - The state of x above is cleared, after the events of cycle c. The
       result counts for decisions from cycle c + 2, as any event (section
       14.8).
   * - c + 1 to the end of the quiet period
     - Request fields and sequence reports of x and the sent reports of the
       pair are ignored. A
       grant of x decided earlier is dropped when it would be applied. It is
       neither counted nor charged to B_p.
   * - c + 1 to the end of the restart wait of x (section 7.4)
     - Cells of x declared lost, releases of flows of x and sequence
       reports of x are ignored, because the flush of x's window can outlast
       the quiet period.
   * - while ``peer_quiet_i[x]`` is high
     - Flows of x are not candidates.

The resequencer must present no accepted cell of x from cycle c + 1 until
the quiet period ends, and an assertion checks this. A repeated pulse in the
quiet period finds the state of x at 0 and changes nothing.

A cell that a core sends to x while the pair is in its restart or quiet
period carries request and grant fields of all zero, valid 0 included. The
fields are loaded into the cell at phase 0 of the slot before it leaves.
Only a cell loaded before the procedure runs can still carry a count from
before it, so the last such cell leaves at most one slot after the procedure.

The expected count of 0 is exact only when the next cell of each VOQ of x
toward this core carries stamp count 0, which holds after a reset of x. A
link-up restart must therefore restart the stamp counts of the pair's VOQs
as it restarts pair_seq. Otherwise the first release of each flow of x counts a
false gap, and U_p falls below the cells that it holds.

14.11 Provisioning and reset values
-----------------------------------

A VOQ with a backlog has at most W + A(c) credits in flight. Its OM grants up
to the request it last heard plus A(c), and the IM asks for at most W beyond
the grants it holds. Its rate is therefore at most (W + A(c)) / T cells per
slot, where T is the credit round trip. With one-way latencies L in slots, T
is about 2 L + 10 slots, which is 90 slots at the 40-slot bound of section
5.4. A full-size cell stream at host line rate is 0.54 cells per slot, so a
single VOQ reaches line rate at that bound only with W + A(c) of at least 49.
The reset values give 52.

Each idle flow holds its standing allowance as reservations in flight, so all
flows together hold 8 sum(A(c)) cells of every port. Ordinary grants must be
left room beside them, or a flow with cells could wait for ever behind idle
flows. A configuration is sound when

    8 max(0, 8 sum(A(c)) - M) + 16 < N - 8 (M + 40)

with N the egress buffer's cells, so that the standing allowances leave the
pool at least one slot's grants. A build with a small egress buffer therefore
resets A to 0, and its flows wait one round trip for their first grant. The
reset values of the two builds are given in the table below.

.. list-table:: Credit reset values
   :header-rows: 1

   * - Register
     - N = 4096
     - N = 512
   * - ``CRD_WINDOW`` (W)
     - 48
     - 48
   * - ``CRD_ALLOW`` (each A(c))
     - 4
     - 0
   * - ``EGR_PORT_MIN`` (M)
     - 64
     - 16
   * - ``EGR_PORT_CAP`` (C)
     - 1024
     - 128
   * - ``EGR_RATE[p]``
     - 2083
     - 2083

In general the reset A(c) is 4 when N is at least 2048 and 0 otherwise, M is
the smaller of 64 and N / 8 - 48, and C is N / 4. With N = 4096 the standing
allowances take 1024 cells and 512 cells of the pool of 3264, and the cap
keeps a port whose host holds ``tready`` low to a quarter of the buffer and
one lent packet. With
N = 512 the pool is 64 cells, each port is guaranteed 16 ordinary cells and
its held-back packet, and the buffer cannot overflow, but a port reaches line
rate only while the round trip is short.

Credits bind whenever a VOQ receives more than A(c) cells in a round trip.
Those cells wait for their grant, so first-stage delays with credits exceed
those of section 6 by up to a round trip.

15 Power and recovery
=====================

A core saves power in three ways. A TX link with nothing to send stops and
lets its PHY power down, an ingress bank outside the active set powers its
cell RAM down, and clock gates stop the clock of idle units. RESTART puts the
pair state of two cores back in step after a core reset or a link outage.
Link sleep, bank sleep, RESTART and every clock gate of section 15.7 are
built in this release.

15.1 TX link states
-------------------

Each TX link is in one of the states given in the table below. The state
of slot s is the state in which the link sends, or does not send, the cell
of slot s. It is set at phase 0 of slot s - 1, when the link takes that cell
(section 5.2). That cycle is called the edge of slot s in sections 15.1 and
15.2.

.. list-table:: TX link states
   :header-rows: 1
   :widths: 14 46 20 20

   * - State
     - Held while
     - Sends
     - ``lnk_tx_sleep_o``
   * - DOWN
     - the core is unsynchronised or the link is disabled in ``TX_ENABLE``
       (section 5.2)
     - nothing
     - 0
   * - RESTART
     - the link sends RESTART cells (section 15.4)
     - RESTART in static slots, the cell of the slot in discharge slots
     - 0
   * - AWAKE
     - none of the others holds
     - DATA, IDLE or SLEEP
     - 0
   * - SLEEP
     - from the slot after a SLEEP cell until a wake (section 15.2)
     - nothing
     - 1
   * - WAKE
     - the ``WAKE_SLOTS`` slots after a wake
     - nothing
     - 0

DOWN takes precedence over the other four states. RESTART takes precedence
over AWAKE, and over SLEEP and WAKE only once the link has spent
``WAKE_SLOTS`` slots in WAKE, because a link in SLEEP or WAKE whose RESTART
run starts stays in WAKE until then (section 15.4). A link that leaves DOWN
or RESTART is AWAKE. ``lnk_tx_sleep_o`` is high in all four cycles of a slot
in SLEEP and low in every other slot, so it falls exactly ``WAKE_SLOTS``
slots before the next cell of any type. With ``WAKE_SLOTS`` 0 a wake makes
the link AWAKE, or RESTART during a run, in the slot of the wake.

15.2 Sleep and wake
-------------------

Sleep is allowed in slot s when all of the following hold at the edge of
slot s:

* ``PWR_CTRL.link_sleep`` is 1 and the link's TX bit of ``CLK_HOLD`` is 0;
* the core's measured load is below ``SLEEP_LEVEL`` (section 15.8);
* the core is not the arbiter core, or its engine sees no full shift and
  its decision window holds no discharge (below);
* slot s is not a discharge slot held in the core's table, late or in time,
  and no cell released to the link waits to depart;
* no quiet period toward the link's static destination runs (section 15.4),
  whatever started it (core reset, a RESTART cell heard or an RX link
  outage).

A link in AWAKE sends a SLEEP cell in slot s, in place of an IDLE cell, when
sleep is allowed in slot s, the link sent no DATA cell in the ``SLEEP_IDLE``
slots before s, no wake cause other than a message (below) held in any of
them or holds at the edge of s,
no cell picked before slot s waits to depart on the link, and neither slot s
nor slots s + 1 to s + ``WAKE_SLOTS`` are discharge slots held in the
core's table. It is in SLEEP from slot s + 1. A ``SLEEP_IDLE`` of 0 acts as 1.

A link in SLEEP wakes for each cause in the table below, entering WAKE at
the edge of the slot that the table gives. A link in WAKE whose cause goes
away stays in WAKE and then becomes AWAKE.

.. list-table:: Wake causes
   :header-rows: 1
   :widths: 50 50

   * - Cause
     - Slot of the wake
   * - a cell picked for the link departs in slot d (section 6.3)
     - d - ``WAKE_SLOTS``
   * - an in-time discharge for slot T held in the table (section 12.4),
       for every link
     - T - ``WAKE_SLOTS``
   * - a control wake request toward the link's static destination
       (section 14.7)
     - the first slot whose edge sees the request
   * - the core's row changes, or is not zero, for the static link toward
       the arbiter core
     - the first slot whose edge sees the change
   * - arbiter core only: its engine sees a full shift, or its decision
       window holds a discharge, for every link
     - the first slot whose edge sees the cause
   * - sleep is no longer allowed because the measured load reached
       ``SLEEP_LEVEL``, ``PWR_CTRL.link_sleep`` was cleared, a hold bit was
       set, the slot is a discharge slot
       held in the table, late or in time, or a quiet period toward the
       link's static destination started
     - the first slot whose edge sees the change
   * - a cell released to the link that has not departed (section 6.3)
     - the first slot whose edge sees it
   * - a per-peer restart toward the link's static destination
     - the first slot whose edge follows the restart

A cell picked in slot p departs in slot p + 4, and a TX link takes the cell
of a slot at phase 0 of the slot before (section 5.2). The state of slot
p + 2, set at phase 0 of slot p + 1, is therefore the earliest that a pick
can change, so ``WAKE_SLOTS`` is at most 2 and a value of 3 acts as 2. A
sleeping link then always wakes in time for the cell, and the first-stage delay of section 6 holds with links
asleep. An in-time discharge is held from slot
T - 6, so every link of every core is awake in a discharge slot. A late
discharge wakes a sleeping link at the edge of its slot, too late for it, so
a link in SLEEP or WAKE in that slot sends nothing in it.

The arbiter core is the core whose cells carry the arbiter flag. A core takes
the src of the newest good cell with the flag set that arrived on its static
path as the arbiter core. Its row reaches the arbiter only in cells of that
link, so the link is kept awake while the row is not zero. A sleeping
arbiter link would miss every copy of a decision (finding R1). The arbiter
core therefore orders a shift only while all eight of its TX links are AWAKE
in the deciding slot, and a full shift wakes them first. A link counts as
AWAKE here when its state for the slot after the deciding slot is AWAKE and
it does not send a SLEEP cell in that slot. A full shift seen in the
deciding slot keeps sleep from being allowed at the next edge, and the
decision is in the window from the slot after, so the links stay AWAKE
until its last copy has been sent. Its decision window is the four entries
that its cells carry (section 12.3).

A link that has been in SLEEP for 64 slots wakes, sends one SLEEP cell as
soon as it is AWAKE, and is in SLEEP again from the next slot. This
keep-alive lets the receiver tell a sleeping peer from a broken link
(section 15.3), and its SLEEP cell is not a control cell. With
``WAKE_SLOTS`` 0 the link sends an IDLE cell in the slot of the wake and the
SLEEP cell in the next. A change of
``WAKE_SLOTS`` acts on wakes that start after it. A link whose new wake slot
has passed when the change applies enters WAKE at the first edge that sees
the new value. A cell that departs earlier than the new wake time allows
makes its link AWAKE in its slot.

A control wake request and a change of the row are messages. A link in
SLEEP that wakes for messages alone sends one SLEEP cell as soon as it is
AWAKE. The cell carries the waiting messages, and the link is in SLEEP again
from the next slot, as after the keep-alive. With ``WAKE_SLOTS`` 0 such a
link sends an IDLE cell in the slot of the wake and the SLEEP cell in the
next, as the keep-alive does, and both are dedicated control cells. A row that is not zero and a
quiet period toward the static destination hold a link awake, so a link that
wakes for either sends IDLE cells once AWAKE, each with the waiting
messages, until sleep is allowed again. A link toward a peer whose RX link
is down therefore wakes at the first edge after the restart of the outage
and stays out of SLEEP until the quiet period ends, at least one quiet
length after the RX link comes up. Each IDLE or SLEEP cell that a link sends
after a wake for a message, a row or a restart and before its next DATA cell
is a dedicated control cell, counted in ``LNK_CTRL_TX``. The slots of a
RESTART run send no control cell. Above the sleep level no link sleeps, so no
dedicated control cell is sent.

15.3 Receiving a SLEEP cell
---------------------------

A SLEEP cell has type 2, src, dst, row, request, grant, sequence report and
decision fields as an IDLE cell has (section 5.1), every other field 0 and a
zero payload. A
RESTART cell has type 3, src and dst set and every other field 0.

An RX link that receives a SLEEP cell with a good CRC and dst equal to
``core_id_i`` is asleep until the next such cell of any type. While it is
asleep, silence is not a fault and ``lnk_rx_up_i`` is ignored, so the PHY can
power down without a link-down event. A cell is checked in the two cycles
after its last beat, so a sleep starts or ends in the third cycle after the
last beat of its cell, and in those two cycles the link follows or ignores
``lnk_rx_up_i`` as it did before the cell. A cell with a bad CRC counts as in
section 5.3 and does not end the sleep.

A cell that ends the sleep is taken whatever ``lnk_rx_up_i`` showed with its
last beat. If ``lnk_rx_up_i`` was low with that beat, the link then goes down
as at a fall of ``lnk_rx_up_i``, so ``LNK_DOWN`` counts and the link-down
restart of section 15.4 runs, and the cell does not count toward
``UP_GOOD``. This holds for a SLEEP cell as well, which ends one sleep and
starts the next. SLEEP cells are counted in ``LNK_SLEEP_RX``.

An RX link that is still asleep at the 80th slot start after its SLEEP cell
goes down there, as if ``lnk_rx_up_i`` had fallen, and counts in
``LNK_DOWN``. The
keep-alive of section 15.2 arrives at most 68 slots apart. Without this rule
an outage that starts while the receiver sleeps goes unseen, and a peer that
resets during it sends its new pair_seq into the old window (a case found by
the protocol model, section 15.9). The limit of 80 slots is below the quiet
period, so an outage that hides every RESTART cell of a period takes the link
down first.

15.4 RESTART
------------

A core restarts the pair state toward a peer x in two cases:

* core reset: every TX link sends RESTART cells for one quiet period
  from the first sync pulse, and the core treats every peer as restarted
  (below);
* link outage: when RX link r goes from up to down (section 5.3), the core
  runs the per-peer procedure below for x = (i - r) mod 8, and the quiet
  period toward x does not end while the link is down. When the link comes
  up again the core runs the procedure once more, and its static TX link
  toward x, link (x - i) mod 8, sends RESTART cells in its static slots for
  one quiet period. The peer hears them and runs the same procedure, so both
  ends of the pair restart (finding S2).

After a core reset every peer is in its quiet period from reset until the
period that starts at the first sync pulse ends. The resequencer and the
egress credit scheduler keep a restart wait for every peer over that span
(section 7.4). No sequence report, release or loss of a peer is taken in
it, and every DATA cell of a peer is dropped and counted in
``RSQ_QUIET_DROP``. The window is empty and the credit state is at its
reset values, so no flush is needed and each wait ends with the first quiet
period. A report that a peer sent under its earlier pair state, with a P
far from 0, is therefore never taken.

The procedure runs at the start of an outage because the RESTART cells of a
reset of x can be lost in it. The core would otherwise keep sending to x
against credits that x has voided, and x would take those cells after its
own quiet period as cells of the new pair state. Held in its quiet period,
the core sends nothing to x until both ends of the pair have restarted.

The RESTART cells of a core reset go out in slots S + 1 to S + Q on every
link, where S is the slot of the first sync pulse and Q the quiet length
given below. For a link-up detected in slot s they go out on the static link
toward x in the static slots from s + 2 to s + Q. The arbiter core starts
that run in slot s + 4 instead, so that the copies of an order made just
before the link came up still leave on that link. In a discharge slot a
link in the RESTART state sends the staged cell or the IDLE fill cell of the
slot, as an AWAKE link does. A RESTART cell carries no request or grant
field, so the pair's messages wait for the next static cell of another type.
A restart heard from a peer does not start RESTART cells.

A link in SLEEP or WAKE when its RESTART run starts stays in WAKE until it
has spent ``WAKE_SLOTS`` slots in WAKE, and only then enters RESTART, so that
its PHY gets the wake time before the first cell. The run still ends in slot
s + Q, and the RESTART cells of the slots spent waking are not sent. The
restart at the start of an outage wakes the link, and the quiet period keeps
it out of SLEEP (section 15.2), so this only happens for an outage shorter
than about ``WAKE_SLOTS`` + 1 slots.

A core hears RESTART from core x when it receives a RESTART cell with a good
CRC, dst equal to ``core_id_i`` and src x on x's static path, while the link
is up. RESTART cells on other links are dropped without a count, and a
RESTART cell with another dst is counted in ``LNK_MISROUTE`` as every
misrouted cell is. Each RESTART cell heard runs the per-peer procedure for x,
which does the following at once:

* the next DATA cell to x carries pair_seq 0, the next DATA cell of each VOQ
  of OM x carries flow_seq 0 (section 14.10), and every cell picked or
  staged toward x that has not left is dropped and counted in
  ``LNK_STAGE_DROP`` of its link. A cell has left once its link has taken
  it at phase 0 of the slot before its own. A dropped cell is counted in the
  slot in which it would have left, and that slot carries the cell that it
  would carry without it (IDLE, IDLE fill in a discharge slot, or RESTART).
  A cell toward x that reaches a TX queue during the quiet period toward x
  was picked before it and is dropped the same way. Dropped cells take no
  pair_seq or flow_seq;
* on the arbiter core, x's row is cleared in the row matrix and reads 0
  until a header from x brings a new one;
* the credit state toward x is voided and x's reservations released as
  section 14.10 gives;
* the resequencer window of x is flushed: the entries present are released in
  order, the missing entries before the last present one are counted in
  ``RSQ_LOST`` of x, and the head becomes 0 (the flush takes the cycles that
  section 7.4 gives);
* the open packets of x's flows are dropped and counted in ``EBM_DROP_GAP``
  of their ports, and the next cell of each flow of x is taken whatever its
  flow_seq (when the quiet period ends, section 7.4);
* the quiet period toward x starts again.

During the quiet period toward x, and during its own first quiet period
after reset, a core accepts no DATA cell from x (counted in
``RSQ_QUIET_DROP`` of x), ignores x's request and grant fields, grants
nothing to x and picks no cell for OM x. The procedure is counted once per
quiet period in ``RSQ_RESTART`` of x, and each RESTART cell heard in
``LNK_RESTART_RX`` of x. A quiet period that starts in slot s runs to the end
of slot s + Q. A link-up period runs one slot longer, and three slots longer
on the arbiter core, because its RESTART cells start that much later than
those of a core reset. A restart inside a running period starts it again but never
shortens it, so a commit that lowers ``QUIET`` cannot end a period while
RESTART cells toward the peer still go out. ``RSQ_RESTART`` counts a restart
that finds no quiet period toward x running, so the core's own first quiet
period is not counted, and a RESTART cell heard inside it adds only to
``LNK_RESTART_RX``.

The row of x is cleared because a peer that has reset sends RESTART cells,
whose row field is 0, through its own first quiet period, in which it can
stage nothing. No diagonal that needs x is full in that time, so no discharge
slot is ordered that x would fill with IDLE cells. After a link-up restart
the next cell from x brings its row back within a few slots. The engine
orders nothing while a TX link of the arbiter core runs RESTART cells,
counted from the link-up and including the three slots of delay, because a
RESTART cell carries no decision field and the fabric element behind the
link would miss the order (section 12.8).

The new pair state needs no handshake, because credits order it. A core sends
a DATA cell to x only against a grant that x made after its own quiet period
ended, so x then expects pair_seq 0 and every stale cell has arrived and been
dropped. A cell sent just before a peer hears RESTART can arrive one latency
later still, so the quiet period must exceed twice the maximum one-way
latency plus the RX pipeline (finding R5). The same holds for a request or
grant field loaded before the peer heard RESTART. Applied by x after its
quiet period, such a grant would give x a credit that the peer no longer
reserves. It must also exceed the RX sleep
limit of section 15.3. The quiet period is therefore the largest of
``QUIET``, 2 ``ARB_MAX_LAT`` + 4 and 81 slots, with the values in force when
it starts. The reset value of 96 slots is the largest for the 40-slot
fabric.

A link that is down when its core leaves reset runs the link-up restart when
it comes up. A run of RESTART cells that all fail their CRC takes the link
down after ``DOWN_CRC`` of them, so the peer is restarted on link up.

15.5 Losses on a restart
------------------------

When core x resets under traffic, every cell is delivered once or counted by
the hardware or by the testbench, as the table below shows.

.. list-table:: Losses on a core reset
   :header-rows: 1
   :widths: 46 54

   * - Cells
     - Counted by
   * - held inside core x (ingress buffer, TX queues, egress buffer,
       resequencer windows, open packets)
     - the testbench, because they and x's counters are lost with its state
   * - arriving at x while it is in reset or before its first sync pulse
     - the testbench
   * - of x, cut short on a link by the reset
     - ``LNK_CRC_ERR`` of the receiving link
   * - of x, missing from a peer's window before its last present entry
     - ``RSQ_LOST`` at the peer, and their packets ``EBM_DROP_GAP``
   * - of x, missing after the last present entry, that arrive in the peer's
       quiet period
     - ``RSQ_QUIET_DROP`` at the peer
   * - sent by a peer to x that arrive in x's first quiet period
     - ``RSQ_QUIET_DROP`` at x
   * - picked or staged at a peer toward x when it hears RESTART
     - ``LNK_STAGE_DROP`` at the peer
   * - waiting in a peer's VOQs for OM x, of packets that had sent no cell
       before the restart
     - not lost; they leave against new grants after the quiet periods
   * - of a packet that a peer had begun to send to x when it restarted the
       pair, whatever was sent of it before or after
     - ``EBM_DROP_GAP`` at x, for the open packet dropped after the quiet
       period and for the run of cells without sop that follows it
   * - dropped by the fabric (a link held down by the testbench)
     - the testbench's fabric model

A link outage is accounted the same way, without the first two rows. The
cells sent into a down link are dropped by the fabric, and the per-peer
restart on link up releases their reservations. A cell counted lost at a
flush that still arrives in the quiet period is counted again in
``RSQ_QUIET_DROP``, so a cell can be counted twice but is never missed.

15.6 Bank sleep
---------------

With ``PWR_CTRL.bank_sleep`` 1, the ingress buffer writes only into an active
set of the lowest A banks (banks 0 to A - 1) and lets the other banks sleep.
A is 8 while ``PWR_CTRL.bank_sleep`` is 0. Otherwise A is never below the
floor F, which is ``BANK_MIN`` (1 where ``BANK_MIN`` is 0, 8 where it is
above 8). At phase 0 of every slot p the core takes the measures in the table
below and changes A by the rules that follow it.

.. list-table:: Active set measures
   :header-rows: 1
   :widths: 10 90

   * - Measure
     - Value
   * - H
     - cells held in banks 0 to A - 1 (written and not yet read or freed) in
       the last cycle of slot p - 1, limited to C
   * - C
     - credited waiting cells of the core, the sum of W(p - 1, j) over the
       eight OMs (section 12.1)
   * - D
     - in the last cycle of slot p - 1, the host channels that offer a cell to
       the buffer or have a packet open in it (cells written, packet end not
       yet taken), plus the groups with a VOQ eligible in slot p - 1
       (section 6.2)
   * - N
     - bank reads and writes of all banks in slots p - 4 to p - 1
   * - O
     - banks among 0 to A - 1 that hold at most 960 cells (at least 64 free)
       in the last cycle of slot p - 1
   * - O'
     - the same count over banks 0 to A - 2

* A grows when the largest of F, A - O plus the rounded-up half of D, and
  A + 1 where H is at least A x ``BANK_FILL`` or N is above 8 A, is above A.
  A then takes that value, limited to 8.
* Otherwise A shrinks by one, to at least F, when H is below
  (A - 1) x ``BANK_FILL`` - ``BANK_FILL`` / 2, N is at most 4 (A - 1) and D
  is at most 2 O' at ``BANK_HOLD`` consecutive slot starts without a change
  of A.
* Otherwise A is kept.

A channel at the full beat rate writes about one cell per slot, and a group
picks at most one cell per slot, so D counts the bank accesses per slot that
the traffic can ask for, and the set keeps the rounded-up half of D banks
with room beside the banks that are nearly full. A cell that waits for its
grant cannot be read, so a group whose cells all wait for credits is left out
of D, and H counts no more cells than C. Cells held for a credit round trip
(section 14.11) therefore stay in their banks without growing the set by
fill, and count once their grant arrives. Once they leave a bank fewer than
64 free cells, the bank no longer counts in O and the set grows past it, up
to all eight banks, where admission (section 4.2) refuses further packets.
A bank leaves O while it still has more free cells than it can take before
an added bank wakes. The set is kept at no more than half of the budget of
four accesses per bank and slot, so the awake banks can take a rise of the
demand while the added banks wake. Demand takes the set to its size in one
step, while fill and access rate add one bank a slot.

Writes are placed as in section 11, within the active banks that are awake.
While at most a quarter of the banks of the set are AWAKE, as after a burst
into a small set, each of them takes at most eight writes, counted from the
cycle before the first such cycle. The other cells wait in their channels
until more banks are awake, so the cells of the burst are spread over the
grown set instead of gathering in the banks that were already awake. While
banks 2 to 7 have been unable to take a write for eight cycles, as in a set of
one or two banks, each write takes the lowest bank that can take it, so bank 1
takes only the writes that bank 0 cannot and empties soon after it leaves the
set. Otherwise writes rotate over the banks. Reads go to the bank that holds
the cell, in or out of the set.

Each bank is AWAKE, SLEEP or WAKING. A bank outside the active set that
holds no cell and has had no access for two cycles enters SLEEP: its cell
RAM is powered down and its clock gate is closed. A bank in SLEEP that
enters the active set is WAKING for ``BANK_WAKE`` cycles and then AWAKE. A
bank takes writes only while AWAKE and in the active set. A bank whose
``CLK_HOLD_UNIT`` bit is set never sleeps. The descriptor and link RAMs of a
bank stay powered, so its free list survives sleep. A bank-cycle is enabled
when the bank is AWAKE or WAKING in it, and is counted in ``BANK_EN_CYCLES``
of the bank.

One awake bank writes one cell per cycle, while eight channels at the full
beat rate make 2.13 cells per cycle. A burst into a small set therefore
leaves cells without a bank until the added banks wake. Such a cell waits in
its channel, which holds it and lowers ``tready`` once its segmentation is
full (section 4.1), so no cell is lost and every channel keeps its order.
The cycles in which a cell waits while a bank of the set is WAKING are
counted in ``BANK_WAIT_CYCLES``.

A cell that waits delays the join of its packet (section 6.2). With bank
sleep on, the last cell of a packet is written within ``BANK_WAKE`` + 16
cycles of the acceptance of its last beat. A cell then departs no more than
L = ceil(``BANK_WAKE`` / 4) + 6 slots (10 slots with the reset ``BANK_WAKE``
of 16) after the slot that section 6 gives it, with the deferrals and
refusals of the read budget (section 6.4) taken as given. A deferral in a
slot after the one in which section 6 picks a cell whose join was delayed
moves that cell further, and strict priority can keep such a cell of a low
class behind cells of a higher class that join after it. Neither is bounded
here. The arrival slots
are those in which the core accepted the last beats, so a beat held by
``tready`` moves its packet's arrival.

A cell can also depart earlier than section 6 gives, when a cell ahead of it
in its group was delayed. The overload row of section 12.1 follows the VOQ
counts, so after a delayed join a row bit can differ from the one section
12.1 gives for up to L slots.

15.7 Clock gates
----------------

Clock gates close while their unit has no work. They change no port
behaviour, register or counter. The gates are listed in the table below.

.. list-table:: Clock gates
   :header-rows: 1
   :widths: 22 50 28

   * - Gate
     - Closed in a cycle when
     - Held open by
   * - ingress bank b, cell RAM
     - the cell RAM has no access in the cycle
     - ``CLK_HOLD_UNIT`` bit 8 + b
   * - TX link l
     - the link is in DOWN or SLEEP in the slot of the cycle and in the next
       slot (in phase 0, the slot before)
     - ``CLK_HOLD`` bit l
   * - RX link l
     - the link is asleep (section 15.3) and no beat arrives in the cycle or
       the three cycles before it
     - ``CLK_HOLD_UNIT`` bit l
   * - host channel c, ingress
     - ``tvalid`` of the channel is low and its segmentation holds no beat,
       no cell, no packet end and no counter event
     - ``CLK_HOLD_UNIT`` bit 16 + c
   * - host channel c, egress
     - the egress master has no packet
     - ``CLK_HOLD_UNIT`` bit 16 + c
   * - arbiter engine
     - the phase is 0 or 2 and ``arbiter_en_i`` has been low for the last 80
       slots, in which ``ARB_LEAD`` did not change
     - ``CLK_HOLD_UNIT`` bit 24

A hold bit of an ingress bank also keeps the bank out of SLEEP, and the TX
bit of ``CLK_HOLD`` keeps its link out of SLEEP (section 15.2). The gates of
the host channels, the links and the arbiter engine are open while the core
is in reset.

A TX link takes the cell of slot s + 1 at phase 0 of slot s and drives its
last beat in phase 3 of slot s + 1, so its gate closes only in slots without a
cell in either stage. After a loss of sync the gate closes from the next
cycle. An RX link needs three cycles after a beat to check the cell and report
it. Its sleep limit, link state and ``LNK_DOWN`` count run while the gate is
closed.

The arbiter engine keeps its phase 1 and phase 3 edges, which take the target
slot, the header target and the lead history, and it runs for 80 slots after
reset, a fall of ``arbiter_en_i`` or a lead change, which outlasts the longest
quiet period of section 12.6. A core whose ``arbiter_en_i`` rises then starts
a quiet period of at least L + 3 slots, in which every RX link that is up
refreshes the row it holds, so its engine orders the same discharges as an
ungated one. The 80 slots are counted at phase 3 while the core is
synchronised.

15.8 Registers and counters
---------------------------

The power registers are listed in the table below. The configuration
registers are shadowed as in section 9. ``CLK_HOLD`` (0x014, section 9.2)
and ``CLK_HOLD_UNIT`` are not shadowed and act from the cycle after the
write.

.. list-table:: Power registers
   :header-rows: 1
   :widths: 12 20 12 56

   * - Offset
     - Name
     - Access
     - Function
   * - 0x020
     - ``PWR_STATUS``
     - RO
     - bits 7:0 TX links in SLEEP, bits 15:8 banks AWAKE or WAKING, bits
       26:16 measured load, bits 30:28 active set size A - 1
   * - 0x024
     - ``CLK_HOLD_UNIT``
     - RW
     - hold bits: 7:0 RX links, 15:8 ingress banks, 23:16 host channels, 24
       arbiter engine, reset 0
   * - 0x0E0
     - ``PWR_CTRL``
     - RW, shadow
     - bit 0 ``bank_sleep``, bit 1 ``link_sleep``, reset 0
   * - 0x0E4
     - ``LINK_SLEEP``
     - RW, shadow
     - bits 7:0 ``SLEEP_IDLE`` in slots, reset 8; bits 9:8 ``WAKE_SLOTS``,
       reset 2; bits 26:16 ``SLEEP_LEVEL`` in cells per 256 slots, reset 222
   * - 0x0E8
     - ``QUIET``
     - RW, shadow
     - bits 7:0, quiet period in slots, reset 96
   * - 0x0EC
     - ``BANK_SLEEP``
     - RW, shadow
     - bits 5:0 ``BANK_WAKE`` in cycles, reset 16; bits 13:8
       ``BANK_FILL`` in cells, reset 12; bits 19:16 ``BANK_MIN``, reset 1;
       bits 31:24 ``BANK_HOLD`` in slots, reset 16
   * - 0xB00 + 0x8b
     - ``BANK_EN_CYCLES``
     - RO
     - bank b, enabled bank-cycles
   * - 0xB40 + 0x20l
     - ``LNK_SLEEP_SLOTS``, ``LNK_SLEEP_TX``, ``LNK_CTRL_TX``,
       ``LNK_SLEEP_RX``
     - RO
     - link l, at +0x00, +0x08, +0x10, +0x18: slots in SLEEP, SLEEP cells
       sent, dedicated control cells, SLEEP cells received
   * - 0xC40 + 0x20s
     - ``RSQ_QUIET_DROP``, ``RSQ_RESTART``, ``LNK_RESTART_RX``
     - RO
     - source s, at +0x00, +0x08, +0x10: DATA cells dropped in a quiet
       period, restarts run, RESTART cells heard from s
   * - 0xD40
     - ``BANK_WAIT_CYCLES``
     - RO
     - cycles in which a host channel offers a cell that is not written
       while a bank of the active set is WAKING

The measured load is the number of cells written into the ingress buffer in
the last complete period of 256 slots, counted from the first sync pulse.
The reset ``SLEEP_LEVEL`` of 222 cells is 0.2 of the host line rate
(0.2 x 8 x 0.5425 x 256). A link-slot is asleep when the link is in SLEEP,
so the fraction of link-slots asleep is the sum of ``LNK_SLEEP_SLOTS`` over
the links divided by eight times the slots. The fraction of bank-cycles
enabled is the sum of ``BANK_EN_CYCLES`` divided by eight times the cycles.
``BANK_WAIT_CYCLES`` counts only while ``PWR_CTRL.bank_sleep`` is 1.

Interrupt status bit 10 is set by every restart that ``RSQ_RESTART``
counts, for any peer.

The power counters keep their own HI capture, as the counters of section
12.7 do.

15.9 Protocol model
-------------------

The Murphi model ``dv/murphi/mqv_restart.m`` checks the rules of sections
15.2 to 15.4 with two cores. Core A sends DATA to core B on a static link and
a slower discharge link, and B returns grants on its static link. Both static
TX links sleep and wake, with the keep-alive, the control wakes of section
14.7 and the SLEEP cell that carries the waiting messages after a wake for
messages alone, CRC losses on the static links, an outage of A's static
link, and resets of either core at any time. It checks that no cell is accepted twice,
out of order, from an earlier incarnation of A or without a reservation,
that no cell is skipped while still in flight, that egress reservations
never leak or overbook, that a receiver never sees a link go down without a
fault, and that every state can drain (deadlock freedom). With the sizes of
the file it explores 2,096,511 states in 115 s (``make model`` at commit
``00d2dc8``).

Each rule was removed in turn and the model produced the counterexample
given in the table below. Each counterexample is a case of the test plan.

.. list-table:: Model counterexamples
   :header-rows: 1
   :widths: 30 70

   * - Rule removed
     - Counterexample
   * - control wakes (section 14.7)
     - B grants while its link sleeps and A's link sleeps with a blocked
       VOQ. Neither message is ever sent, so the VOQ never drains (case S1).
   * - RX sleep (section 15.3)
     - the PHY powers down after a SLEEP cell and the receiver takes the link
       down in fault-free traffic
   * - restart on link up (section 15.4)
     - A resets during an outage of its static link, every RESTART cell is
       lost, and B accepts A's new pair_seq 0 into its old window (case S2)
   * - RX sleep limit and keep-alive (sections 15.2, 15.3)
     - the same, with the outage starting while B's receiver sleeps, so B
       never sees the link go down
   * - ``QUIET`` above twice the latency (finding R5)
     - with a quiet period of two slots B takes a stale DATA cell of A's
       previous incarnation from the discharge link

The model leaves out the following, which the chassis tests cover instead:
more than one VOQ and flow per pair, data from B to A, the discharge link
from B to A, cell duplicates (checked by the fabric message model), row and
arbiter wakes and the load level (sleep is always allowed in the model),
counts of ``DOWN_CRC`` and ``UP_GOOD`` above 1, the loss of every RESTART
cell of a period without a link-down, ``WAKE_SLOTS`` and ``CTRL_WAIT``
above 1, and a link-down of the B to A direction. B runs no restart at the
start of an outage, a link may sleep in a quiet period, and a RESTART run
makes a sleeping link AWAKE at once, so the sleep rules of sections 15.2 and
15.4 for a quiet period and a RESTART run are checked only by
``unit_link_pm`` and the chassis tests.

The Murphi model ``dv/murphi/mqv_lend.m`` checks the egress space and the
loans of section 14.6 at one host port. Two flows of different sources share
the port, which has a share M of 1 cell and a held-back packet of 3 cells,
and each input module queues one packet of 1 to 3 cells at a time. Requests,
grants and cells are messages with any delay, the cells of a flow arrive in
order, and the host takes the cells of complete packets at any time. The
fabric may lose one cell in a run. The loss is declared by the next cell of
the flow, as a gap, or at any time by a skip up to P whose report resolves
with the lost cell as its tail. Reassembly drops the open packet at a gap,
discards cells up to the next sop, and drops the open packet by its timeout
once a skip has been seen since its last cell. The scheduler keeps its open
state apart from reassembly, by the rules of section 14.6. The sources may
stop appending packets and resume only once the port is at rest, so that a
port whose sources send nothing more must still drain. The port decides a
grant at any time between the messages, and it keeps the owner's due of
section 14.6. Without a loss, a cell that its reservation or its packet
state does not expect is an error. The model checks that O_p stays within the
share, that L_p stays within the held-back packet and within U_p, that U_p
equals the cells in flight and stored, that a loan goes only to a flow that
is open or has a due, that an open packet with nothing in flight and no
complete packet waiting can still be granted, that a packet stored by
reassembly keeps its flow open, and that every state can drain with every
packet complete (no deadlock of reassembly). With the sizes of the file it
explores 217,684 states in 5 s on one thread. Packets of 3 cells are the
smallest at which the second counterexample below appears. A queue of two
packets per input module with the loss gave 11.7 million states, and the
liveness check did not end in five minutes, so the queue holds one.

Each rule was changed in turn and the model produced the counterexample
given in the table below.

.. list-table:: Lending model counterexamples
   :header-rows: 1
   :widths: 30 70

   * - Rule changed
     - Counterexample
   * - no loans
     - the first cell of a packet fills the share and the packet never
       completes (case S4)
   * - decreases off O_p first while no flow can borrow
     - after a loan completes a packet and ends, ordinary grants open a
       3-cell packet on each flow while the lent cells drain. U_p reaches 4
       with two cells of each packet stored, O_p at the share and L_p at 3,
       so neither packet can get its last cell.
   * - a skipped lost tail closes the open state
     - a 2-cell packet stores its sop and loses its eop, which the skip
       declares lost. The flow is closed while reassembly still holds the
       sop, so the stored cell waits for the timeout with no loan to its flow
       (invariant that a stored packet keeps its flow open)
   * - the reassembly timeout drop leaves the open state
     - the eop of flow 1 is lost and its stored sop is dropped by the
       timeout. Flow 1 stays open and keeps the loan with nothing more to
       send, while the stored sop of flow 0 fills the share, and the port
       grants nothing more (deadlock)
   * - L_p folded into O_p when no flow can borrow
     - a new loan starts while the folded cells are still held, and U_p
       passes M + 3, so the port takes space that it does not own (the
       check of O_p against the share is left out for this case, because
       folding breaks it at once)

The deadlock that the due prevents needs more flows with open packets at
once than the model holds: a lent grant used after its owner's eop opens a
packet that no later loan completes, and such packets of several flows fill
L_p while U_p is at the cap. At the sizes of the file the owner rule without
the due passes as well, so the case is left to ``unit_ecs`` (a port at its
cap whose loans pass between owners while its host stalls and then drains).

The model leaves out the following, which the unit and chassis tests
exercise instead: the pool and the other ports, the cap C and the free cell condition
(the port owns the whole buffer of M + 3 cells), pacing and the second grant
of a slot, class and source weights (the ordinary choice is plain round
robin), the request window W and the allowance A(c) (every appended cell is
requested at once, so an open flow stays a candidate until its packet is
granted and a loan is always within the request), more than one loss,
losses of 64 cells, RESTART and the resequencer's window and timers.

The Murphi model ``dv/murphi/mqv_report.m`` checks the sequence report of
section 14.6 on one pair with two VOQs at two ports. The input module stamps
cells against grants with W and A(c) of 1, the fabric loses any DATA cell and
reorders them, reports are produced at any time and may be lost, delayed or
overtaken by one cell, and the resequencer releases in order through a
release queue. It skips missing entries behind a present one, and with no
entry present it skips those before the P of the last report it took, at
most one entry fewer than the window at once (section 7.1). A skip up to P
sends a skip notice through the release queue. The source may stop sending
DATA at any time, after which only reports follow. While it still sends,
the output module may hear RESTART from it. Both ends then restart pair_seq
and the stamp counts, the source's reservations and charges are released,
and the window is flushed. Cells and reports sent before the restart that
are still in the fabric are dropped in the quiet period, which ends only
once none is left (section 15.4), and both units take reports under the
one restart wait of section 7.4. pair_seq is held mod 8, the counts mod 8
and flow_seq mod 4, so that wrap and the multiple-of-64 case appear, with
wider ghost counts beside them. The model checks that the charge of a flow
never falls below its unused grants plus its cells in flight, that n never
exceeds the charge, that a report never counts a cell still to be released,
that the charge is exact after every resolution, that F_x equals the unused
grants plus the cells neither accepted nor skipped, that no skip covers a
cell still in flight or a position not yet stamped, and two liveness
properties: that every lost charge can still be released, and that
reassembly can always come to see the source's last skip count. With the
sizes of the file it explores 5,296,764 states in 150 s (``make model`` at
commit ``5b70759`` on a shared eight-core machine), and in 215 to 298 s on
two threads. Each rule was changed in turn and
the model produced the counterexample given in the table below.

.. list-table:: Sequence report model counterexamples
   :header-rows: 1
   :widths: 30 70

   * - Rule changed
     - Counterexample
   * - resolve without D_x
     - a cell of the flow is in the release queue when the head reaches P,
       and the report counts the delivered cell as lost
   * - resolve when the head has passed P
     - a cell stamped at P is released and e_f passes s, so n is
       (s - e_f) mod 8 = 7, above the charge
   * - counts as wide as flow_seq
     - four cells of one flow are lost, each skipped behind a cell of the
       other flow, and the report gives n = 0 mod 4, so all four stay
       charged
   * - P read after a stamp that the count misses
     - the report counts one cell fewer below P than there are, and once
       that cell is released n is 7, above the charge
   * - no skip up to P with no entry present
     - the last cell that the source sends is lost and the source stops, so
       the head waits before it and its charge is never released
   * - skip up to P before the cells below P have landed
     - a cell below P is still in flight when the skip covers it, and it
       would arrive behind the head
   * - skip one entry past P
     - the skip covers the position that the next stamp takes, so the next
       cell of the pair would arrive behind the head
   * - reports taken only after the first cell accepted after a restart
     - after a restart and its quiet period the source is granted and
       stamps one cell, which the fabric loses, and stops. Its reports are
       never taken, so the cell is never skipped and its charge never
       released
   * - quiet period ended with cells or reports of the earlier epoch in
       the fabric
     - a report sent before the restart arrives after the quiet period,
       after one new cell was granted, stamped and lost. The report's count
       gives n = 2, above the charge of 1
   * - no skip notice
     - a released cell waits in the release queue, the next cells of the
       pair are lost and skipped up to the P of the reports that follow, and
       the source stops. The release left the window before the skips, so
       no later release carries the new skip count to reassembly

The model leaves out the time that a flush takes (it is done at once and
its releases are dropped, so the drain condition of the restart wait is
checked only by ``unit_reseq`` and ``unit_ecs``), a restart after the source
has stopped (so that a restart never stands in for the release that the
liveness properties look for), the packets of reassembly and their timeout
(reassembly is reduced to the last skip count it has seen), message loss of
requests and grants, loss notices, several classes per port, loans and the
owner's due, the open state, the limit of one resolution per cycle, and
eight or more lost cells of one flow before a resolution. It holds one report on its
way at a time, so reports are never reordered, and at most one lost entry
in the window, so a skip up to P covers one entry. The loss timer is
abstracted by skipping only once every cell below P has landed or been
lost. A report is kept only
while the head is less than 256 beyond its P when it arrives. DATA cells
sent after a report overtake it by at most the 32-slot skew, which is at
most about 231 cells of the pair, so a late report is dropped as behind the
head and never taken for one ahead of it.
