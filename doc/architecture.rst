=================================
Moquegua-VOQ design description
=================================

1 Design
========

``mqv_core`` is one input module and one output module of a C(8,8,8) Clos
fabric. Host packets enter on eight AXI4-Stream slaves, are segmented into
240-byte cells and wait in 256 VOQs in an 8192-cell ingress buffer. Each of
the eight groups of VOQs (one per destination OM) feeds its static fabric
link, and a link layer frames, sequences and protects every cell with a
CRC-32. A load monitor reports the overloaded OMs in every header, and a
central arbiter in one core orders discharge slots, in which one group sends
on all eight links. On the egress side a resequencer restores the order of each source's
cells, and the egress buffer reassembles packets and sends them on eight
AXI4-Stream masters. Every unit runs on the one 384 MHz clock, and a slot is
four cycles.

The units are connected as shown below.

.. code-block:: text

   AXI-S in x8 --> host ingress --> IBM (8 banks x 1024 cells) --> link TX x8 --> fabric
                      |  ^            ^  |  enqueue                   ^
                      |  |  dequeue   |  v                            | depart
                      |  +--------- dispatcher (8 groups, SP + DRR) ---+
                      |                  ^ counts      ^ views    | row, decisions
                      |             load monitor ---> arbiter -----+
                      |                                  ^ rows, decisions
   fabric --> link RX x8 --> resequencer (8 x 256 window) --> EBM (8 banks x 512) --> AXI-S out x8
                                                             registers (APB4, counters, commit)

The build-time configuration is the one struct ``mqv_cfg_t`` in ``mqv_pkg``.
The core, port and link counts are fixed at eight in this release because the
header fields are sized for them. Buffer, bank and window sizes scale.

2 Unit descriptions
===================

2.1 Slot timer and reset
------------------------

``mqv_reset_sync`` releases the core reset two cycles after ``rst_ni`` rises.
``mqv_slot_timer`` counts phases and slots from the chassis sync pulse. The
pulse cycle is phase 0 of its slot, so the count resumes at phase 1 in the
next cycle. An off-schedule pulse realigns the count and raises
``sync_err_o``.

2.2 Host ingress
----------------

Each host channel has a two-entry input register. Its ``tready`` is high while
the second entry is free and the unit's run flag is set. The flag is a flop
that is cleared by the reset and set at the first edge after the release, so
a beat held through reset is taken on the second edge after the release. A
merge stage places chunk k (16 bytes) of beat j at cell chunk (4j + k) mod 15,
so cell c starts at packet byte 240c and the offsets in the beat run 0, 48, 32
and 16. Cells are built in place in a three-entry buffer, and a last beat may
complete two cells. The buffer is held in one RAM column of three 16-byte
words per chunk position, so the end of one cell and the start of the next
are written in one cycle at two entries. Every cycle the columns read the
entry that will be at the head in the next cycle, and the chunks written in
the cycle of that read are taken from a copy of the beat, so a cell is
offered in the cycle after its last chunk is written, as from flops. Bytes
past ``tkeep`` are zeroed, chunks past the cell's length are zeroed on the
read, and the arrival slot is the low seven bits of the slot of the last
beat.

Admission is decided in the cycle in which the first beat leaves the input
register. The committed count of the packet's VOQ plus the cells written by
every channel for packets not yet handed over must be below
``VOQ_THRESH[class]``, and the same total over the buffer below
``SHARED_THRESH[class]``. Cells are counted per channel as they are written
and move to the per-VOQ counts at the commit handshake, so the counts never
depend on the append latency of the buffer manager. The 256 committed counts
are updated in their own registered stage from at most two commits and one
dequeue per VOQ per cycle. A round robin lets at most two channels offer a
packet end at once, which matches the two appends per cycle of the buffer
manager. An end is held back while another channel has an ungranted end with
an older arrival slot, or a granted end of the same VOQ with an older slot that
the buffer manager has not yet appended, so the ends of one VOQ reach its list
in arrival-slot order. With no backpressure the last cell of a packet is offered two cycles
after its last beat and the end three cycles after. Dropped packets are
consumed at one beat per cycle.

2.3 Ingress buffer manager
--------------------------

The IBM stores cells in eight single-port banks of 1024 x 1920 bits. Each
bank has a descriptor RAM (length, sop and eop, or the next free index while
the cell is free) and a link RAM. A bank does one thing per cycle: a dequeue
read, a cell write, a step of draining an aborted packet, or nothing.

A dequeue issues in the cycle it is accepted. It reads payload, descriptor and
link together and frees the cell at once, and the cell reaches its TX lane
one cycle later. Each group issues in request order, the oldest request first
across groups, at most one per bank and one per lane per cycle. A dequeue of
the same VOQ in the next cycle takes its address straight from the link being
read. The read cannot move to a later cycle, because eight static picks of
one slot from one bank, handshaken in phase 3, put the last cell in its TX
queue in phase 3 of slot p + 2, the last cycle before the link takes it.
Each lane registers the bank that feeds it and takes that bank's read data
through an eight-to-one select.

Writes are allocated by rank matching over the banks that are awake, have a
free cell and are not wanted by a dequeue in that cycle, so the k-th
requesting channel gets the k-th usable bank. A channel is granted when its
rank among the requesting channels is below the count of usable banks, and
the bank of each rank is formed beside it, so the allocator adds only a few
balanced counts and compares after the dequeue decode. The parked links,
the drain steps and the read index of each bank are decided for all
channels or groups side by side. Each bank's free list hands out indices
from a fill counter first and then from a LIFO chained through the
descriptor RAM, so no initialisation loop runs after reset. The active bank
set of bank sleep restricts the usable banks. A counter of the cycles in
which banks 2 to 7 were unusable holds the rotation start at bank 0 once it
reaches eight, which gathers the writes of a small set in bank 0. The fill
measure of the power controller is limited by the sum of credited waiting
cells, which the load monitor forms beside its per-OM sums in phase 3. The
controller registers one flag per bank that tells whether the bank holds at
most 960 cells, and the demand term of the set size adds the banks of the
set without it. While at most a quarter of the set is awake, each awake
bank counts its writes and leaves the usable banks after eight. The count adds the registered
write of the cycle before, so the gate is formed from flops and reaches the
allocator ahead of the dequeue decode.

The allocator cannot work from the read banks of the cycle before. A write
planned that way must give way to a new read of its bank, and about a
quarter of the writes then wait a cycle, which moves some packet joins past
their slot start. Nor can the read move a cycle later, for the reason given
above.

Each channel links its packet as the cells arrive. At packet end the whole
chain joins its VOQ in one step, two packets per cycle, and a link write is
forwarded to a read of the same address in the same cycle. The address
compare of the forwarding runs in the cycle after the access, beside the
link RAM read. An aborted chain is walked back onto the free lists in idle
bank cycles. The power controller registers the write, free and access
vectors of the banks before it counts them, and keeps one running count of
held cells for each set size, so its sums start at flops. The head, tail and
14-bit count of every VOQ are held in flops, and an assertion checks in every
cycle that all 8192 cells are accounted for.

2.4 Dispatcher
--------------

The dispatcher holds a visible, unpicked count for every VOQ in flops. Three
join bins per VOQ age by one at each slot start, and the oldest joins the
count, so cells stamped with arrival slot t become eligible at phase 0 of slot
t + 3 exactly. In each slot every group registers an eligibility snapshot in
phase 1, in which a VOQ needs a joined cell and a balance above its pick
handshaken in phase 0, chooses in phase 2 by strict class priority and then the deficit
round robin of the specification, and presents its dequeue request in phase
3. The deficit and the count are updated at the end of phase 3. A per-link
count of picked and not yet departed cells stops picking at the static queue
depth of four, and a group does not pick while its link is disabled. Each pick
is released to its static link at the slot start three slots after the pick
slot.

The read budget acts in every cycle, whatever PWR_CTRL holds, because the
write rotation can place the cells that become eligible together in one bank
with bank sleep off as well as on. The sum of the dequeue queue counts of
the buffer manager, the request registers and the staging groups is formed
from flops only. In phase 2 each group reports whether
it would pick, and its rank among those groups from the pointer of the last
deferral, compared with eight less the sum, gates the pick. The queue counts
are taken in the cycle of use rather than registered, so the reads of the
cycle before are already off the count and fewer picks are deferred. The
staging limit, the number of staging cycles in which a pick still fits,
takes the queue count and the request registers of the cycle before from a
register and adds the request registers and staging groups of the cycle, so
the queue count, which arrives late, does not reach the staging pick. Each
staging group compares the limit with its own cycle count beside the port
search. A refused staging pick sets a stop flag that
holds the group's remaining staging cycles idle, so the staging count and
the static pick block keep their eight cycles. The bank of a picked cell is
not needed, which matters because the next cell of a VOQ is known only
after the link read of the cell before it, up to seven cycles after the
pick. The dequeue path of the buffer manager is unchanged, and its queue
counts reach the dispatcher through one adder before a register.

The visible count of a VOQ takes a pick as a borrow over the sum of the
count and its join, which is formed before the pick is known. The pick
flips the bits of the sum up to its lowest set bit, so it reaches the count
register through two gates rather than a carry chain. This keeps the path
from a group's staging snapshot through the port search into the counts
within the clock (section 4).

When the decision view names a discharge for slot p + 6, the staging group
loads, in the snapshot cycle, each VOQ's count and its credit (balance less
the pick of phase 0), both saturated at nine, and the ranks of the enabled
links. A VOQ drops out of the staging when either runs out, and only the
count decides whether its deficit is cleared. It then makes one pick per cycle for eight cycles,
from phase 2 of slot p to phase 1 of slot p + 2. A staging pick touches only
the deficits of its class, so the credited value of every port of that class
is formed beside the port search and the loop closes in one cycle. The picks
share the dequeue request register with the static picks and carry the link
and target slot. Static picks stop while a group stages and in every group
when slot p + 4 is a discharge slot. The group also reports the staging picks
still to come, which the load monitor takes off its sample. Their total is
summed over the snapshot in four registered parts in the first staging cycle
and completed in the second. The count reads 0 until then, which the load
monitor never sees, because it takes the count in phase 1.

2.5 Load monitor
----------------

The load monitor sums min(waiting, balance) over the 32 VOQs of each OM in
three registered stages, four VOQs per adder in phase 1, then halves and the
total in phases 2 and 3. The comparison limits are ``LOAD_ON`` and
``LOAD_OFF`` plus eight times the held discharges plus the staging picks still
to come, so N = W - 8H is never formed. The row is updated in phase 0 and
copied for the headers at the end of that slot. The balance is the one that
credit accounting presents to the dispatcher.

2.6 Central arbiter
-------------------

Every core has the follower part. A header from the arbiter core is screened
by the window rule as it arrives and held per RX link until the slot end,
when the 128-entry decision table in flops takes the own decision first and
then the lowest link. Each entry also holds whether it was in time, and the
entry of the ending slot is cleared. At the same edge three views are
registered for the next slot: the discharge of the next departure slot, of
the pick slot p + 4 and of the staging slot p + 6. The held count per OM is
summed over groups of sixteen entries in phase 0 and over the groups in
phase 1.

The engine, active in the strapped core, keeps the newest row of each core's
static path with its age. It forms the matrix in phase 1, screens the eight
shifts in phase 2 (full diagonal, spacing, three discharges in a row, quiet
period, all TX links enabled) and orders by round robin in phase 3, so one
decision leaves the engine every slot. A three-deep history and a lead history
give the header's target field across a lead change. The header's arbiter
flag is a register that takes the strap in phase 0, the sample that also
enables the engine for the slot, and the TX links latch it one slot later.
The first copy of an order therefore always carries the flag, and a strap
that falls later cannot leave the order in the own table alone. The property
that a shift is ordered only on a full diagonal is an assertion of one clocked
expression in ``mqv_arb_engine``, so the formal run can reuse it.

A core that receives a cell before its first sync pulse has restarted in a
running chassis. The arbiter unit then holds the static picks for 60 slots
after the pulse, until its table is complete.

2.7 Fabric link layer
---------------------

The pair sequencer stamps pair_seq per destination and flow_seq per VOQ at the
TX handshake, from a 7-bit stamp count per VOQ. Each link reads the pair
counter and the stamp count of its report pointer's VOQ through a read port
of its own when it loads a slot's message fields, for the sequence report of
its IDLE and SLEEP cells. The whole cell (1953 bits) is written into a 9-entry
``mqv_ram_1r1w`` per link, whose entries 0 to 3 are the static queue and 4 to
8 the discharge queue. The target slot of each staged cell is kept in flops
beside the RAM. At phase 0 of slot q an enabled, synchronised link takes the
static queue head when a release is owed, or builds an IDLE cell otherwise.
When slot q + 1 is a discharge slot it takes the discharge queue head if that
cell's target is q + 1, or else builds an IDLE fill cell for the discharge OM,
and a static release stays owed. A staged cell whose slot passes unsent is
dropped at a slot edge, one per slot, and counted. On the arbiter core each
link enable is held for three slot edges after ``TX_ENABLE`` clears it, so the
decision copies already announced still leave. A cell picked in slot p is thus taken at phase 0 of slot p + 3 and
departs in slot p + 4, and its bank read may issue up to seven cycles after
the dequeue request. Releases that find the link disabled are counted and paid
in order once it is enabled again. The link reads the queue in phase 0, loads
header and payload in phase 1, runs the CRC from phase 2 to phase 1 and drives
beat b in phase b of slot q + 1.

The CRC is the sum of two linear terms. A 96-bit header step includes the
advance over the 1920 payload bits, and the payload runs through four
registered 480-bit steps from zero. Their XOR, inverted, is the zlib value,
sent least significant byte first. The RX registers the pins, frames cells at
any phase and runs one registered 512-bit step per beat. After the fourth beat
it compares the remainder with the CRC-32 residue 0xDEBB20E3, then checks dst
and type. Forwarded cells and headers appear three cycles after the last beat.
The TX state machine has the states DOWN, RESTART, AWAKE, SLEEP and WAKE.
The sleep control (``mqv_link_pm``) gives it the quiet slots of SLEEP and
WAKE.

Each TX and RX link has its own clock gate. The TX link keeps its state,
queue, take stage (the registers loaded at phase 0) and drop count on the free
clock and gates the build, CRC and beat stages. A cell taken at phase 0 of
slot s stays in those stages until phase 3 of slot s + 1, so the enable is
the OR of two flops, one for the state set at the last slot edge and one for
the state set at the edge before it, each telling whether that state sends,
with bit l of ``CLK_HOLD`` and the run flag. A sleeping or disabled link that
goes straight to a sending slot thus opens its gate at phase 1, in time for
the build register. Beat data is driven as zero between cells, so a closed
gate holds the value that an open one would load. The RX link keeps the PHY
up flag, the up state with its error and good runs and the down and rise
events on the free clock. Its gate enable is ``lnk_rx_valid_i``, ORed with a
three-cycle history of it, the inverted sleep flag, bit l of
``CLK_HOLD_UNIT`` and the run flag. The port reaches the ICG latch without a
register, so the first beat of a cell that ends a sleep is captured at the
next edge, and the input delay of ``lnk_rx_valid_i`` must leave the setup
time of the ICG enable before the rising edge. The sleep control
(``mqv_link_pm``) with its keep-alive and silence counters, the slot timing
and the pair sequencer stay ungated.

2.8 Resequencer
---------------

The resequencer holds a 256-entry window for each of the eight sources, with
present bits in flops and entry descriptors in four 1R1W banks that are
written through per-lane holding registers. Every arriving cell is classified
against its source's head in its arrival cycle, before any buffer write, as
accepted, duplicate, out of window or late. An accepted cell takes its lane's
egress token, or becomes a lost entry when no token is offered. Entries leave
in pair_seq order, up to two per cycle, through an eight-entry queue toward
reassembly. When the head has been missing for ``LOSS_TIMEOUT`` slots while a
later entry is present, every missing entry before the first present one is
skipped in one step, added to the source's 12-bit skip count and reported as
lost. Each source also keeps the P of its last sequence report, taken from
the RX header of its static link. While no entry is present and P lies 1 to
256 beyond a missing head, the timer runs as well, and the skip ends at P.

Release selection takes two cycles. The first registers, for every source,
whether each of the four entries from its head is present and written to its
bank. The second picks up to two entries from these flags, read past the
entries released in the cycle before. Each source has its own skip search,
which also takes two cycles. It starts in the slot-start cycle in which the
source's timer expires and finds the first present entry in the next cycle,
so the skips of every source that expires at one slot start land together in
phase 2. The P of a source enters the search as one more stop bit, decoded
from a registered index and gated by a registered flag that no entry was
present or accepted in the cycle before, so the search tree gains one OR at
its leaves. A P a whole window ahead sits on the head's own index, so its
stop bit goes one entry back and the last entry takes a second timeout. A non-head cell accepted before phase 2 shortens the skip to the
entries before it, and an accepted head cell cancels it.

Each source's head and drain flag go to the egress credit scheduler. The
flag is cleared in the cycle in which an entry of the source is read out of
the window, and it stays clear while the entry waits in the read register or
the release queue. It is set again in the cycle of the entry's release
handshake, two cycles after the read at the earliest.

2.9 Egress buffer and reassembly
--------------------------------

The egress buffer holds 4096 cells of 240 bytes in eight single-port banks
of 512 cells. Each lane holds one token, drawn from the bank whose free list
holds the most cells among the banks that can give one. A bank carries at
most four tokens and staged writes together. A write always wins its bank,
and the oldest staged write of a bank goes first, so every write lands one
to four cycles after the resequencer issues it and before the lane's next
cell. A bank takes one write per cycle, so eight lanes that write in the
same cycle need tokens from several banks. Drawing every token from the
fullest free list keeps the free lists level however unevenly the lanes
write, and every bank can then give tokens until the buffer is nearly full.
A lane left without a token takes the token of a lane that has not written
for seven cycles, so one receiving lane can fill every bank. Each bank's
free list is a never-used counter, a RAM FIFO and a two-entry prefetch.

The refill is decided in the cycle in which a lane writes, so that a lane
holds its next token one cycle after its write. To keep that decision short,
the load of each bank is held in a counter, which only pops raise and bank
writes lower, every lane rank is a count of its own over the rotated order,
and the staged write of each bank is picked by comparing the lanes
pairwise. The bank order is registered from the free counts of the cycle
before, so each bank rank is a count over flops and the count compares stay
off the refill path. The never-used counter applies its pop one cycle late
and gives its head as the counter plus that pop.

Released cells pass a four-stage reassembly pipeline that keeps one open
packet per flow (8 sources x 8 ports x 4 classes) in flops, with same-flow
chaining so that two releases per cycle may belong to one flow. A scan beside
the pipeline visits one flow per cycle for the reassembly timeout, which
runs for an open packet only after its source has skipped a cell. Complete
packets join per-port, per-class queues linked through a link RAM, and each
port serves the lowest class holding a complete packet. Each of the eight
masters keeps three cells in flight and shifts them in 16-byte steps onto
64-byte beats, at one beat per cycle. A master takes a packet off its queue
when it starts it. It reads a cell in every second cycle at most, since the
address of each further cell comes back with the link entry of the cell
before. The next packet is started in the cycle after the grant of the last
cell, from the queue head or, where the queue has linked the successor to
that cell, from the link entry returned with it. A ready port with packets
waiting therefore sends one-cell packets in every second cycle. Dropped
packets are returned to the
free lists by two walkers, and a read of a cell is held while a write of its
link entry is still queued.

Each master runs on its own clock gate, which is open while a class queue of
its port is busy or the master still holds a read, a cell or a beat, and
while its run flag is clear after reset. Bit 16 + c of ``CLK_HOLD_UNIT``
holds the gate of port c open. A busy queue opens the gate in the cycle
before the master starts the packet, so the gated master behaves as an
ungated one.

2.10 Credit accounting
----------------------

Credit accounting keeps, per VOQ in flops, the waiting count E - S, the
balance G - S, both in 14 bits, and the newest grant count mod 128. Appends,
picks and grant fields are registered in the cycle they arrive and applied one
cycle later, so the balance seen by the dispatcher and the load monitor counts
events up to two cycles back. The dispatcher takes off the pick of the
previous cycle itself. Each partner core has a request choice that snapshots
the counts in phase 1, searches the 32 entries from its pointer in phase 2 and
loads the field in phase 3. The link TX latches the field of its slot
destination at phase 0, with the row and decision fields, and reports a sent
message when the static link carries a cell of any type to its own OM. The
pair from a core to itself is passed inside ``mqv_core``.

2.11 Egress credit scheduler
----------------------------

The scheduler holds R_f, G_f, the sent counts, marks, the 7-bit expected
count and open state of 256 flows, the reservations in flight per source and
the charged and lent cells per port. Each ``mqv_ecs_port`` makes the two grant
decisions of its port in phases 2 and 3 from the pacing level, the class and
source weights and the space test. The free count of the egress buffer is
sampled in phase 1. Grants are applied in phase 0 of the next slot and carried
back to the sources in the grant fields, and the grant of the internal pair
goes straight to credit accounting.

A grant is dropped when its source is held in the cycle that applies it,
and the hold follows ``peer_quiet_i`` of that cycle. The counts that the
grants change are therefore formed from registers both with and without
each source's grants, and the hold of the source selects one at the end.
These are the charge per source and port, the reservations in flight, the
settle test, G_f, and each port's unused grants and owner's due. A port adds
its ordinary and lent grants after the release of the cycle has been taken
off. The release of a port takes a restarting source's charge as
registered, less its accepts of the cycle, so that no updated charge enters
the sum. The accepts and losses that leave the reservations in flight are
summed from the registered per-source counts.

One sequence report per source is held in flops. The resequencer's heads
and drain flags are registered, and a report resolves in the next cycle when
they meet it, one per cycle with the lowest source first. The lost count is
the report's stamp count less the flow's expected count, read with the
releases of the cycle before forwarded from the release lanes. It is
registered and applied in the following cycle to the port's charged count,
the source's charge and the flow's unused grants, in the same way as a
release gap, and the release lanes forward the new expected count.

2.12 Registers
--------------

The register block is an APB4 slave with no wait states, whose ``pready``
follows the synchronised reset. Shadow configuration is copied to the active
configuration at the phase 0 edge of the slot that ``COMMIT`` names, or of
the next slot. The 161 counters of 48 bits are generated from a table of base,
stride, units and fields, and a LO read captures the HI word. Interrupt status
is sticky and write-one-to-clear, and ``irq_o`` is the registered OR of the
enabled bits.

3 Protocol models
=================

Two Murphi models, run by ``make model``, checked the fabric protocol before
the resequencer RTL was written.

.. list-table:: Murphi models
   :header-rows: 1

   * - Model
     - Checks
     - Size
     - Leaves out
   * - ``dv/murphi/mqv_fabric.m``
     - in-order delivery without duplicates, no cell accepted from an
       earlier incarnation after RESTART, no cell without a reservation,
       reservations equal to unused grants plus unresolved cells, drain
       liveness, deadlock
     - one pair, one flow, two links, pair_seq space 8, window 4, counts mod
       8, two egress cells, latencies of 1 and 2 slots
     - rows and decisions, traffic in the reverse direction, loss of RESTART
       cells, duplicates older than the latency bound
   * - ``dv/murphi/mqv_staging.m``
     - static cells overtake a staged cell by at most S_prep, no fault-free
       cell skipped by the loss timer, no queue overflow, staged cells leave
       in slot T, discharge picks done in the staging slot
     - S_prep 4 and static latency 2 (scaled from 6 and 4), two links, one
       group, one VOQ, skew of 6 cycles
     - the buffer manager (its order is request order), link-down drops

The models settled the following rules.

* The loss timeout must exceed the trail of a fault-free cell. A timeout equal
  to the skew skips a cell still in flight.
* The RESTART quiet period must cover the round trip of the static and the
  slowest discharge path, or a stale cell joins the new incarnation.
* A cumulative count is applied only when it is ahead, even on the static
  path, because a duplicated cell moves it backwards otherwise.
* The fabric's latency bound must also cover duplicated cells.
* Five discharge slots can be staged at once with S_prep of 6 and no four
  discharge slots in a row, so the discharge queue needs five entries, or the
  arbiter must allow at most four discharges in any S_prep window.
* Discharge picks take priority in the staging slot. Eight of them and a
  static pick do not fit in four cycles, so they spread over the slots
  T - S_prep and T - S_prep + 1.

4 Synthesis and timing
======================

``make synth`` runs the synthesis of the stock OpenROAD flow on each unit
named in ``SYN_DESIGNS``, at full size, on ASAP7. The RAM wrappers place cell
banks on ``fakeram7_256x256`` and deep 1R1W arrays on ``fakeregfile_128x64``.
Each netlist is timed at 384 MHz (2,604 ps), for setup at the slow corner (WC)
and for hold at the fast corner (BC). Clocks are ideal and the netlist has no
wire load, so the figures are a bound that layout can only worsen. Every unit
port is given 30% of the period as input and output delay, which leaves 70% of
the period to a path from a port to a flop and 70% to a path from a flop to a
port. A path between two units is timed only as these two halves, in two runs,
so it may take up to 1.4 cycles (``doc/known_issues.rst`` section 2). Before
placement the reset port drives every asynchronous reset pin of a unit with no
buffer tree, so the constraints file cuts the paths into those pins, and a
path from the reset into a data pin, a clock-gate enable or a port is timed
like any other. The flow carries the constraints as read at synthesis into
every later stage, so recovery and removal are not timed in ``make synth``.
Layout lifts the cut once the reset tree is buffered (section 5). The report of a
unit is written to ``BUILD/syn/<unit>.rpt`` and lists its size, its worst path
and the worst path of each of its ten worst register pairs.

The table below gives every unit that ``make synth`` has finished, with the
commit of the tree that it ran on and the synthesis time of its flow step as
wall time on a shared machine and, in parentheses, the processor time of its
Yosys run. The runs on ``6e8f07e`` and on the later commits named, which
change only the documents, were made two at a time at a load of 13 to 30 on
eight cores. ``mqv_link_rx`` and ``mqv_reseq`` were not run again on that
commit, so their figures predate the later changes to those units.
``mqv_ecs`` was run on ``43a6fb6`` at a load of about 20. The last rows
give ``mqv_regs``, ``mqv_host_ingress`` and ``mqv_arbiter`` again after the
run flags of section 2 and the RAM columns of the segmenter staging
(section 2.2), beside their earlier rows. They were
run under ``nice`` at a load of 20 to 28 on eight cores, host ingress and the
arbiter at the same time. Section 2 of ``doc/known_issues.rst`` lists the
units that did not finish.

.. list-table:: Synthesis at 384 MHz, slow corner (``make synth``)
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Macros
     - Worst setup slack (ps)
     - Synthesis time
     - Commit
   * - ``mqv_host_ingress``
     - 408,921
     - 60,819
     - 0
     - -14,030
     - 38 min 53 s (33 min 24 s)
     - ``6e8f07e``
   * - ``mqv_ibm``
     - 679,587
     - 14,650
     - 384
     - -791.7
     - 23 min 12 s (22 min 54 s)
     - ``a460d6a``
   * - ``mqv_credit``
     - 170,855
     - 13,826
     - 0
     - +390
     - 21 min 35 s (17 min 16 s)
     - ``6e8f07e``
   * - ``mqv_load_mon``
     - 45,154
     - 1,752
     - 0
     - +616
     - 4 min 33 s (4 min 02 s)
     - ``6e8f07e``
   * - ``mqv_dispatch``
     - 238,219
     - 18,210
     - 0
     - +12.6
     - 18 min 44 s
     - ``7d76478``
   * - ``mqv_arbiter``
     - 71,507
     - 1,796
     - 0
     - -3,460
     - 37 min 08 s (33 min 42 s)
     - ``9a9ef99``
   * - ``mqv_link_tx``
     - 111,260
     - 22,772
     - 0
     - +611
     - 6 min 31 s (5 min 27 s)
     - ``6e8f07e``
   * - ``mqv_pair_seq``
     - 29,211
     - 1,608
     - 0
     - +586
     - 2 min 34 s (1 min 54 s)
     - ``6e8f07e``
   * - ``mqv_link_rx``
     - 18,686
     - 4,119
     - 0
     - +1,531
     - 1 min 32 s (1 min 02 s)
     - ``1f76fb3``
   * - ``mqv_reseq``
     - 120,482
     - 6,525
     - 32
     - +704
     - 67 min 59 s (14 min 59 s)
     - ``fe276aa``
   * - ``mqv_ecs``
     - 275,314
     - 17,200
     - 0
     - +173.0
     - 49 min 14 s (4 min 13 s)
     - ``43a6fb6``
   * - ``mqv_regs``
     - 79,582
     - 17,702
     - 0
     - -49,846
     - 12 min 48 s (10 min 27 s)
     - ``6e8f07e``
   * - ``mqv_regs``, run flag
     - 79,511
     - 17,705
     - 0
     - +161
     - 26 min 29 s (5 min 16 s)
     - ``5ef0713``
   * - ``mqv_host_ingress``, run flag and RAM staging
     - 352,734
     - 19,436
     - 240
     - +251
     - 30 min 29 s (12 min 44 s)
     - ``90a2d0f``
   * - ``mqv_arbiter``, gate enable without reset
     - 70,010
     - 1,796
     - 0
     - +587
     - 36 min 47 s (18 min 12 s)
     - ``90a2d0f``
   * - ``mqv_ebm``
     - 958,815
     - 99,093
     - 192
     - -1,135
     - 57 min 17 s (27 min 28 s)
     - ``a90ab74``
   * - ``mqv_ebm``, token refill restructured
     - 948,349
     - 99,133
     - 192
     - +73.5
     - 92 min 10 s (28 min 43 s)
     - ``9e4a7cb``
   * - ``mqv_reseq``, entry ages
     - 152,800
     - 7,158
     - 36
     - -601
     - 33 min 26 s (9 min 06 s)
     - ``49d9aec``
   * - ``mqv_reseq``, registered age rows
     - 150,368
     - 7,271
     - 36
     - +106
     - 23 min 02 s (8 min 26 s)
     - ``2f1a0fa``

The ingress buffer manager fails on logic paths, with -791.7 ps on the worst
of 52,238 failing ends over 23 cell levels. Its worst path starts at a
dequeue request (``deq_i``), decodes the banks that the dequeues read in
``mqv_ibm_deq`` and selects a bank's RAM address between the read index and
the free cell. That select drives the address pins of the bank's 32 cell RAM
macros and the row decode of its descriptor RAM, a net of 39 pins (164 fF)
that the per-module synthesis leaves unbuffered, and the path ends at a
descriptor RAM read enable. The same select reaches the cell RAM address pins
with -651.3 ps. The chain from ``deq_i`` through the write allocator
(``u_wr/u_alloc``) into the free-list count has -635.8 ps over 51 levels.
Each row of a cell RAM gates its own write enable, so a bank's write valid
from the allocator drives one gate per row and not the 32 macro pins. The
chain of dequeue, allocation and write in one cycle is listed in
``doc/known_issues.rst`` section 2.

The unit was restructured, up to commit ``d88712e``. The dequeue decode
and the write allocation still share a cycle, for the reasons given in
section 2.3, so the chain was shortened rather than cut. The allocator grants
by rank against the count of usable banks, the parked links, drain steps,
read indices and link write ports are decided for all channels or groups
side by side and merged by balanced OR trees, the forwarding compare runs in
the cycle after the access, and the power controller counts from registered
vectors. A generic synthesis made by hand (Yosys ``synth -noabc`` of
``mqv_ibm`` with the RAM macros as black boxes, not part of ``make synth``)
gives the cell counts in the table below.

.. list-table:: Generic cells of ``mqv_ibm`` by part (Yosys ``synth -noabc``, by hand)
   :header-rows: 1

   * - Part
     - ``47d80c2``
     - ``d88712e``
   * - ``mqv_ibm`` in all
     - 513,080
     - 382,443
   * - ``mqv_ibm_voq``
     - 80,037
     - 80,037
   * - ``mqv_ibm_wr`` with the allocator
     - 22,098
     - 16,130
   * - ``mqv_ibm_deq``
     - 14,367
     - 14,591
   * - ``mqv_ibm_pwr``
     - 2,456
     - 3,259
   * - ``mqv_ibm_free``
     - 2,032
     - 2,032

The rest is the top level, whose cell crossbars and RAM row selects were
about 392,000 cells before and about 266,000 after, the saving being the TX
lane select. In a second generic netlist, flattened and with each RAM macro
modelled as a register (Yosys ``ltp -noff``), the longest path was 276
cells on ``47d80c2``, from the append stage through the parked-link chain,
the allocator and the drain chain into the link RAM read enable. On
``d88712e`` it is 68 cells, from ``pwr_cfg_i`` through the set-size choice
of the power controller at a slot start (``BANK_FILL`` times the set size,
compared with the held cells) into ``size_q``, and the dequeue chain is
shorter than that. Generic cells are not timed, so these counts only rank
the paths.

The resequencer's entry ages (``mqv_reseq_age``) first reached ``make
synth`` on ``49d9aec``, with -601 ps on 225 ends over 61 cell levels. The
path ran from the accept registers through the pick of each source's newest
accept, a serial chain over the eight lanes, into the slot's merged entry and,
at a ``LOSS_TIMEOUT`` of one slot, through the row being closed into the aged
entry and the skip search. The newest accept is now picked in a tree of
pairs, the closing row is written into its RAM one cycle after the slot tick
from a register, and entries age only from a timeout of two slots, so the
aged check reads only the RAM. The unit then has +106 ps, on the path from
an accept offset to ``acc_valid_o`` over 37 levels. Both runs were made at a
load of 25 to 40 on eight cores, beside other syntheses and simulation
builds.

In the earlier runs three more units failed, only on paths from the reset
port, which reached data pins through the unbuffered reset net. In
``mqv_regs`` ``pready`` was the synchronised reset (-49,846 ps). In
``mqv_host_ingress`` the reset reached the enables of the channel clock gates,
``tready`` and the skid registers of the segmenters (-14,030 ps on the worst
of 9,504 failing ends). In ``mqv_arbiter`` it reached the enable of the
engine's clock gate (-3,460 ps on one end). Each of these signals now comes
from a run flag of its unit, a flop that is cleared by the reset and set at
the first edge after the release, and the arbiter's gate enable takes only
its settle counter, which is reset to a nonzero count. In the later runs no
path of the three units starts at ``rst_ni``, and every figure is a logic
figure. ``mqv_regs`` keeps +161 ps, on the path from the APB address
through the read data select to ``prdata``, the same path as before.
``mqv_arbiter`` keeps +587 ps, from the slot phase (``phase_i``) into the
follower's header entry (``hdr_entry_o``) over 27 cell levels, against
+602 ps for its worst logic path before.

Host ingress keeps +251 ps. Its worst path runs from ``cell_ready_i``
through the head advance of a segmenter into the compare of the forwarding
flags (``fwd_hit_q``), and the same advance reaches the read address pins of
the staging macros with +624 ps. The staging of each channel is 15 RAM
columns of three 128-bit words on two ``fakeregfile_128x64`` macros each, so
the unit has 240 macros and 19,436 flops, against 60,819 flops before. Of
its 352,734 cells the eight segmenters hold about 31,200 each, mostly the
beat rotation, the read forwarding and the length mask, and the admission
counts about 96,000. The macros take 66,045 um2 of the 105,880 um2 that the
synthesis gives the unit (section 3 of ``doc/known_issues.rst``).

The egress buffer synthesizes to the end, because the payload select of each
bank and the read data select of each requester are instances of
``mqv_onehot_mux``, so the flow maps each as a netlist of its own. On commit
``a90ab74`` its worst path (-1,135 ps on 363 ends) ran from the token
address register of ``mqv_ebm_alloc`` through 65 cell levels of token refill
logic into the pop of a free list and its fresh-cell register, and a second
failing pair ended in the receiving lane of a token move (``move_to_q``,
-994 ps). The refill was then restructured as section 2.9 describes, with
the same decisions in every cycle. ``mqv_ebm_alloc`` synthesized alone on
commit ``9e4a7cb`` (``make synth SYN_DESIGNS=mqv_ebm_alloc``) has 145,382
cells and 15,718 flops, and only its combinational path from ``wr_valid_i``
to ``pop_o`` fails (-98.6 ps over 25 cell levels), because a unit port pair
has 40% of the period. Inside ``mqv_ebm`` that path starts at the 30% input
budget and ends one gate into the free list. On commit ``9e4a7cb`` no path
of ``mqv_ebm`` fails. Its worst path (+73.5 ps over 18 cell levels) runs
from the bank write select of the allocator (``bank_lane_q``) through the
bank access of ``mqv_ebm_banks``, where a write wins its bank, to the freed-
cell port ``out_free_o``, the same path that kept +144 ps on ``a90ab74``,
before the write select also drove the load counters. The refill keeps +515
ps from ``wr_valid_i`` through a pop into the prefetch count of a free list,
and +588 ps into the receiving lane of a move. The synthesis took 92 minutes
at a machine load of 25 to 40 on eight cores. The free-count bank order of
section 2.9 came after that run and has not been synthesized. Its compares
end at a register, and it takes the lane writes out of the bank ranks.

The worst paths are given in the table below, with the worst logic path of
each of the three units in the earlier runs.

.. list-table:: Worst setup path of each unit (``make synth``)
   :header-rows: 1

   * - Unit
     - Start point
     - End point
     - Cell levels
   * - ``mqv_host_ingress``
     - ``rst_ni``
     - ``gen_chan[1].u_chan_gate/u_icg/ENA``
     - 2
   * - ``mqv_host_ingress`` (logic)
     - ``cfg_i[289]``
     - ``gen_chan[5].u_segmenter/end_q[51]``
     - 34
   * - ``mqv_ibm``
     - ``deq_i[125]``
     - ``g_bank[4].u_desc/g_macro.g_row[4].g_col[0].u_macro/ren_in``
     - 23
   * - ``mqv_credit``
     - ``core_id_i[0]``
     - ``ev_o[2]``
     - 15
   * - ``mqv_load_mon``
     - ``voq_credit_i[1941]``
     - ``quad_q[558]``
     - 24
   * - ``mqv_dispatch``
     - ``slot_i[0]``
     - ``g_group[0].u_group/u_join/g_voq[2].count_q[13]``
     - 32
   * - ``mqv_arbiter``
     - ``rst_ni``
     - ``u_engine_gate/u_icg/ENA``
     - 2
   * - ``mqv_arbiter`` (logic)
     - ``phase_i[1]``
     - ``u_follower/hdr_entry_o[3]``
     - 27
   * - ``mqv_link_tx``
     - ``core_id_i[0]``
     - ``crd_sent_o``
     - 11
   * - ``mqv_pair_seq``
     - ``voq_i[17]``
     - ``flow_seq_o[12]``
     - 12
   * - ``mqv_link_rx``
     - ``core_id_i[2]``
     - ``rx_valid_o``
     - 8
   * - ``mqv_reseq``
     - ``cfg_i[83]``
     - ``find_vec_q[112]``
     - 25
   * - ``mqv_ecs``
     - ``acc_i[16]``
     - ``rel_gap_q[7]``
     - 37
   * - ``mqv_regs``
     - ``rst_ni``
     - ``apb_rsp_o[33]``
     - 2
   * - ``mqv_regs`` (logic)
     - ``apb_req_i[45]``
     - ``apb_rsp_o[8]``
     - 20
   * - ``mqv_regs``, run flag
     - ``apb_req_i[46]``
     - ``apb_rsp_o[7]``
     - 21
   * - ``mqv_host_ingress``, run flag and RAM staging
     - ``cell_ready_i[7]``
     - ``gen_chan[7].u_segmenter/fwd_hit_q[2]``
     - 7
   * - ``mqv_arbiter``, gate enable without reset
     - ``phase_i[1]``
     - ``u_follower/hdr_entry_o[9]``
     - 27
   * - ``mqv_ebm``
     - ``u_alloc/alloc_addr_o[23]``
     - ``g_free[2].u_free/fresh_q[9]``
     - 73
   * - ``mqv_ebm``, token refill restructured
     - ``u_alloc/bank_lane_q[23]``
     - ``out_free_o[0]``
     - 18

The dispatcher has no failing end in ``make synth`` on commit ``7d76478``,
where the read budget acts in every cycle. Its worst path (+12.6 ps over 33
levels) runs from ``slot_i`` through the arrival age of an append and the
join bins into a visible count (``count_q``). The same path had +69.3 ps on
``d40284a`` and on ``768e9a8``, with the budget switched by bank sleep, so
runs of nearly the same logic differ by about 60 ps on it. With the read budget
as first built (``89b59ba``) the path from a group's ``avail_q`` through the
staging pick into a visible count failed by 7.3 ps on 12 ends. The pick now
enters the count as a borrow (section 2.4), the staging limit takes the
queue count of the cycle before (-53.4 ps on 71 ends from ``deq_queued_i``
on ``43fcf5f`` without it), and the staging total is summed over two cycles
(-15.3 ps on 28 ends from ``crem_q`` on ``596cc6c`` without it). None of
these paths is among the worst of the last run. Most of the unit's flops
are the join bins. The synthesis time of this run is wall time only, at a
load of about 8 on eight cores.

The dispatcher (229,895 cells) and credit accounting (170,855 cells) are the
largest units after the buffer managers and host ingress. A generic
synthesis made by hand (Yosys ``synth -noabc`` with the slang frontend,
reading the design as ``syn/elab.ys`` does, not part of ``make synth``) gives
the cells of each part in the table below, on commit ``9e4a7cb``. The share
of a source line is taken from the ``src`` attribute of the generic cells,
which a sixth of the group cells, three tenths of the join cells and two
fifths of the credit cells do not carry, so the line figures are lower
bounds.

.. list-table:: Generic cells of ``mqv_dispatch`` and ``mqv_credit`` by part (Yosys ``synth -noabc``, by hand)
   :header-rows: 1

   * - Part
     - Cells
     - Flops
   * - ``mqv_dispatch`` in all
     - 301,018
     - 17,967
   * - eight ``mqv_dispatch_join``, bins and visible counts
     - 131,528
     - 10,496
   * - eight ``mqv_dispatch_group`` without the join
     - 168,904
     - 7,424
   * - in each group, credit less the uncounted picks (32 VOQs)
     - 3,600
     - 0
   * - in each group, eligibility snapshot with the staging hit
     - 3,143
     - 0
   * - in each group, staging snapshot of counts and credit
     - 2,553
     - 0
   * - in each group, sum of the staging picks still to come
     - 1,904
     - 0
   * - ``mqv_credit`` in all
     - 173,537
     - 13,826
   * - request counts of the 256 VOQs (``request_count``)
     - 48,943
     - 0
   * - request compare with the sent counts, blocked flags
     - 10,752
     - 0
   * - table update of waiting, balance and granted counts
     - 12,312
     - 8,960

No part of either unit is a candidate for a RAM wrapper or a banked table,
because every table is read in full in one cycle. The visible counts of the
join feed the eligibility snapshot, the staging snapshot and the load
monitor in every cycle, and the bins of every VOQ join their counts at the
same slot start. In credit accounting, the request counts of all 256 VOQs
are taken in phase 1 and compared with the sent counts, and a time-shared
evaluation would first need a copy of the 8,960 bits of the tables. The
cells are spread over per-VOQ arithmetic of 9 to 15 bits, repeated 256 times.
Each bin of the join has two adders, one for the hold and one for the shift,
which take 4,512 generic cells in each group. An operand select ahead of a
single adder would save up to about half of them. The change was not made,
because the dispatcher could not be synthesized again in the time available
to check its +31 ps.

The worst paths of ``mqv_credit``, ``mqv_link_tx`` and ``mqv_pair_seq`` are
combinational paths from an input port to an output port, which have 40% of
the period, and so is the worst logic path of ``mqv_regs``, from the APB
address through the read data select to ``prdata`` (+161 ps). The worst
logic path of host ingress in the earlier run went from ``cfg_i`` through
the admission check into the packet-end queue of a segmenter (``end_q``),
and it keeps +498 ps in the later run.
The load monitor's worst path takes a VOQ's credit balance
through the minimum with its waiting count and the first four-input sum. The
worst path of ``mqv_link_rx`` runs from the ``core_id_i`` port through the
destination check, and its CRC step has more slack than that. The worst path
of ``mqv_ecs`` runs from the acceptance input ``acc_i`` through the hold of
a flushing source into the gap of a release lane. Its grant counts, which
take the quiet input of the cycle last, keep +180 ps into the total of
reservations in flight, and the release sum of a port into its ordinary
count keeps +204 ps.

The resequencer netlist contains the two-cycle release selection and skip
search of section 2.8. Its worst path runs from the ``LOSS_TIMEOUT`` field of
``cfg_i`` through the timer compare and the source pick into the copied window
of the skip search (``find_vec_q``). Its ports carry the payloads of eight
lanes in and out (about 31,000 bits), which makes its timing step slow.

The flow defines ``MQV_ASAP7_ICG``, so ``mqv_clock_gate`` is built from the
platform's integrated clock-gate cell (``ICGx1_ASAP7_75t_R``) and the timer
checks it as a clock gate. Without the define the wrapper falls back to its
behavioural latch, which the timer treats as a data path.

The egress write allocator registers, beside each staged write, which lane
feeds each bank, so a bank's write data is a one-hot AND-OR over the eight
staged lanes one cycle after the lane write. Each IBM TX lane registers the
bank that feeds it and takes that bank's read data through an eight-to-one
select, which needs half the gates of the one-hot AND-OR that it replaced.
The write data of each IBM bank is an eight-to-one select of the channels'
cells. These two crossbars of 1,920-bit cells and the four-to-one row select
in each bank's RAM wrapper are most of the logic of ``mqv_ibm``, ahead of
the VOQ tables. Section 2 of
``doc/known_issues.rst`` lists the units whose synthesis or timing has not
finished.

5 Layout
========

``make pnr`` takes each block through the stock OpenROAD flow on ASAP7, from
the RTL to the routed design, with the settings of ``syn/config.mk`` and the
constraints of ``syn/constraints.sdc``, the same clock and port delays as
synthesis. The blocks are the units of ``mqv_core``, laid out one by one as
the table below gives. ``mqv_reseq``, ``mqv_credit``, ``mqv_ecs``,
``mqv_dispatch``, ``mqv_host_ingress``, ``mqv_ibm`` and ``mqv_ebm`` are laid
out whole with the buffers of ``MqvLayoutCfg`` (2,048 ingress cells, 1,024
egress cells and a window of 64 cells), which keeps every VOQ, port, link and
512-bit beat and shrinks only the RAM depths and the counts sized from them.
The fabric links are laid out by link unit (``mqv_link_tx``, ``mqv_link_rx``,
``mqv_pair_seq`` and ``mqv_link_pm``), because eight of each make
``mqv_link`` over a million cells. Every other unit is laid out whole at full
size.

.. list-table:: Blocks of ``make pnr``
   :header-rows: 1

   * - Size
     - Blocks
   * - whole, full size
     - ``mqv_slot_timer``, ``mqv_reset_sync``, ``mqv_restart``,
       ``mqv_load_mon``, ``mqv_arbiter``, ``mqv_regs``
   * - by link unit, full size
     - ``mqv_link_rx``, ``mqv_link_pm``, ``mqv_pair_seq``, ``mqv_link_tx``
   * - whole, ``MqvLayoutCfg``
     - ``mqv_reseq``, ``mqv_credit``, ``mqv_ecs``, ``mqv_dispatch``,
       ``mqv_host_ingress``, ``mqv_ibm``, ``mqv_ebm``

The core is sized from the cell area at 40% utilisation, and at 20% for the
units with the most ports per cell, whose pins set the perimeter. Pins are
placed on M4 and M6 and on M5 and M7 at every track. The constraints cut the
paths into asynchronous reset pins for synthesis, where the reset net has no
buffer tree. A hook before clock tree synthesis lifts the cut, so recovery
and removal are timed and repaired from then on.

The minimum port delays are taken at the clock port, while the flops sit at
the end of a clock tree of about 300 ps at the slow corner. Every registered
input is therefore short by the insertion delay and takes a chain of hold
buffers. On ``mqv_link_rx`` that is 6,845 buffers, 16% of its area, more
than the resizer's default share of new buffers, so the repair after the
clock tree runs in its own hook with that share raised.

A block passes when the checks of ``syn/pnr_check.tcl`` pass on the routed
design with its extracted parasitics and propagated clocks: no open signal
net, no violation in the router's DRC report, a minimum and a maximum delay
on every port, and no negative setup or hold slack, recovery and removal
included, at the slow (WC) and the fast (BC) corner. Its routed netlist must
also leave reset from X in Icarus with every control output known
(``syn/gate_reset.py``). A data output counts as known while its valid is
low. The report of a block is written to ``BUILD/pnr/<block>.rpt`` when it
passes and to ``BUILD/pnr/<block>.check`` when it fails, and ``make pnr``
fails on any block without a passing report. ``doc/known_issues.rst``
section 2 gives the blocks that were not laid out to the end.

.. list-table:: Routed blocks at 384 MHz (``make pnr``)
   :header-rows: 1

   * - Block
     - Cells
     - Die (um)
     - Setup WC (ps)
     - Hold BC (ps)
     - Result
   * - ``mqv_slot_timer``
     - 169
     - 8.6 x 8.6
     - +824.8
     - +22.8
     - pass
   * - ``mqv_reset_sync``
     - 14
     - 12.0 x 12.0
     - +1,632.6
     - +23.2
     - pass
   * - ``mqv_restart``
     - 2,532
     - 28.7 x 28.7
     - +746.7
     - +10.3
     - pass
   * - ``mqv_link_pm``
     - 349
     - 11.6 x 11.6
     - +625.6
     - +17.8
     - pass
   * - ``mqv_link_rx``
     - 33,415
     - 89.7 x 89.7
     - +129.1
     - +12.8
     - pass

Cells count every placed standard cell but fillers and taps, hold buffers
included. Every routed block has no open net and no router DRC violation,
and its netlist leaves reset with every control output known. Every row
comes from one ``make pnr`` run on commit ``69df6ca``. The later commits
change none of the RTL, settings or constraint commands of these blocks.

