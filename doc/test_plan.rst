=========================
Moquegua-VOQ test plan
=========================

1 Approach
==========

The chassis testbench in ``dv/tb`` holds eight cores, eight fabric-element
models, an AXI4-Stream source and sink per host channel, an APB master per
core and the slot-sync generator. A slot-level reference model
(``dv/model/mqv_model_pkg.sv``) predicts the slot in which every cell leaves
a core, and a packet scoreboard checks every delivery. The model and the
chassis tests were written from ``doc/interface.rst`` without reading the
RTL. Unit testbenches cover the units whose corner cases the chassis reaches
too rarely: the segmenter, the ingress buffer manager, the link layer, the
resequencer, the egress buffer and the register block.

Every test runs with assertions on, from random initial state of the RTL
(``+verilator+rand+reset+2``), on fixed seeds, under a cycle watchdog, and
prints ``N passed, N failed`` last. ``make test`` runs the list in
``dv/tests/tests.txt``. A test listed in ``dv/tests/known_failing.txt`` still
runs. It is listed with the failure that ``doc/known_issues.rst`` gives for
it, and any other failure of the test fails CI (``doc/known_issues.rst``
section 4).

2 Checks in every chassis test
==============================

The checks below run in every chassis test.

.. list-table:: Standing checks
   :header-rows: 1

   * - Check
     - Rule
   * - delivery
     - every packet counted in ``ING_PKT_IN`` is delivered exactly once with
       its bytes, ``tid``, ``tuser`` and ``tdest``, or accounted for by a
       counter (interface section 8)
   * - order
     - zero out-of-order or duplicated deliveries per (ingress channel, VOQ)
   * - first-stage delay
     - each cell's departure slot against the model (interface section 6),
       with the read budget's decisions taken from the core (below)
   * - counters
     - ingress drop counters equal the drops the sources injected
   * - same shift
     - in every slot all eight fabric-element models route alike, and every
       cell of core i on link r has dst (i + r) mod 8 in a static slot and
       (i + s) mod 8 in a discharge slot with shift s (interface 5.4, 12.5)
   * - discharge fields
     - once any core sends a row or a decision field, the row of every
       core, the route of every core and the arbiter's decision fields in
       every slot against the model (interface 12.1 to 12.4)
   * - misrouted cells
     - ``LNK_MISROUTE`` is zero on every link
   * - credits
     - no cell picked or sent without a credit, in every core and through
       restarts, no grant or pick toward a peer in a quiet period, the credit
       chain of every pair and flow at every slot, the balance of every VOQ
       once a slot, and the settled counts at the end (section 7)
   * - egress space
     - ``RSQ_NO_BUFFER`` is zero for every source
   * - sequence reports
     - every IDLE and SLEEP cell carries a report (eop 1) of the VOQ that its
       link's report pointer names, the pointer advancing with every such
       cell toward the link's static destination, except toward a core in its restart or quiet period, where
       the five report fields are 0; outside those periods, plus two slots,
       the report's pair_seq P lies above every cell of the pair sent in an
       earlier slot, and its count equals the DATA cells of the VOQ stamped
       below P since the pair's last restart (interface 5.1, 14.6), checked
       once those cells have left or 32 slots have passed
   * - watchdog
     - no test runs past its cycle budget. When it stops a test, the
       testbench lists, for every core, which of its progress counts (host
       ingress beats, dispatcher picks, cells sent and received per link,
       resequencer releases and host output beats) have not changed for 500
       slots, and the cycle of their last change

The read budget of interface section 6.4 defers static picks and ends
stagings by the banks that hold the cells, which the ports do not show. The
model therefore takes these decisions from the dispatcher of every core,
brought out by the chassis wrapper in the table below, and predicts all
else from the ports. A deferred group makes no static pick in its slot and
keeps its pointers and deficits. A staging that the budget ends makes only
the picks whose dequeue requests (discharge flag set, target T) the core
handshook, in the order of interface section 12.5. The row of slot T - 5
counts every pick that the staging would have made with no refusal as made
when the refusal came in staging cycle 3 or later, and the row of slot
T - 4 does so when it came in cycle 7.

The probes are listed in the following table.

.. list-table:: Read budget probes
   :header-rows: 1
   :widths: 40 60

   * - Signal in ``u_dispatch``
     - Use
   * - ``select_q``
     - phase 2 of a pick slot, in which static picks are made
   * - ``deferred[g]``
     - group g deferred in that cycle
   * - ``g_group[g].u_group.stage_refused``
     - staging pick of group g refused in this cycle
   * - ``g_group[g].u_group.stage_target_q``
     - target slot T of the staging, mod 128
   * - ``g_group[g].u_group.cycles_q``
     - staging cycles left, so the refusal is in staging cycle 8 - ``cycles_q``

The core also raises ``stage_refused`` in a staging whose group has run out
of eligible cells, where it leaves no pick out. The model counts such a
refusal apart and changes nothing for it. A test that compares departures
exactly fails on a deferral of a group that the model would not let pick,
on an ended staging whose group or picks the model cannot match, on a
select outside phase 2, and on a refusal whose staging cycle disagrees
with the slot phase (cycle 0 is phase 2 of slot T - 6). It also fails when
the picks before a refusal outnumber its staging cycle, or fall short of it
while the group still had a cell to pick. The summary line of the model
comparison gives the deferred group-slots and the ended stagings that the
model followed.

3 Cover points
==============

The cover points below must each be hit by at least one test of the list.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Test
   * - every segmentation offset (0, 48, 32, 16) and packet lengths 1, 63,
       64, 65, 239, 240, 241, 9599, 9600, 9601 bytes
     - ``unit_segmenter``
   * - tkeep violation, oversize and admission drops on each channel
     - ``unit_ingress``, ``chassis_drops``
   * - an older packet end held behind its cell writes while a younger end
       of the same VOQ from another channel is ready (interface 6.2)
     - ``unit_ingress``, ``chassis_dis_td90``, ``chassis_dis_skew``
   * - a VOQ past 128, 256 and 1000 cells, then drained
     - ``unit_ibm``
   * - eight dequeues of one VOQ from one bank within two slots
     - ``unit_ibm``
   * - eight dequeues in one slot, one per group
     - ``unit_ibm``
   * - DRR with unequal quanta and strict priority between classes
     - ``unit_dispatch``, ``model_selftest``
   * - CRC against zlib vectors
     - ``unit_link``
   * - RX link down by ``lnk_rx_up_i`` and by ``DOWN_CRC`` errors, up after
       ``UP_GOOD``
     - ``unit_link``, ``chassis_link_down``
   * - RESTART cells on one link and on every link, RESTART heard and
       reported, static and staged cells toward a restarted peer dropped in
       their slots, cells offered toward a quiet peer, pair_seq from 0
     - ``unit_link``
   * - a row cleared by a peer restart, and orders held while a TX link of
       the arbiter core runs RESTART cells
     - ``unit_arbiter``
   * - ``arbiter_en_i`` falling in each phase of the slot of an order and of
       the slot after it, and rising again, with leads of 16, 40 and 64
     - ``unit_arbiter``, ``chassis_dis_strap_fall``
   * - resequencer reorder over 32 slots of skew, window edge, pair_seq wrap
     - ``unit_reseq``
   * - loss timeout one slot under and one over, a late cell after its skip
     - ``unit_reseq``
   * - runs of missing entries behind entries that have aged, skipped
       within eight cycles of each other, and a cell of a later run late
     - ``unit_reseq``
   * - skip of 64 cells of one flow
     - ``unit_ebm``
   * - at the egress credit scheduler with A(c) = 0, 64 single cells at the
       tail of a flow lost with ``EGR_PORT_CAP`` 64, then another source's
       packet for the port; exactly 64 cells of a flow lost before more of
       it, then 3 more lost; random losses of 30% with six restarts, so that
       sources settle; after each drain every port charged only for the
       cells of packets left open
     - ``unit_ecs``
   * - reassembly gap, loss notice, non-sop start, reassembly timeout
     - ``unit_ebm``
   * - egress backpressure on every port
     - ``unit_ebm``, every chassis test
   * - one-cell packets for one port at 1.55 per slot for 2,000 slots, and
       140 of them waiting complete for a stalled port, sent one every
       second cycle once it is ready
     - ``unit_ebm``
   * - single-cell packets on eight lanes at unequal rates, written in one
       cycle of every slot, into a buffer that seven stalled ports keep
       full to the margin of 16 free cells, no cell refused
     - ``unit_ebm``
   * - commit at a named slot and at the next slot
     - ``unit_regs``
   * - reset in mid-traffic and an access in the first cycle after reset
     - every unit test, ``chassis_reset``, ``chassis_reset_core``
   * - uniform and bursty traffic over skewed links
     - ``chassis_uniform``, ``chassis_bursty``, ``chassis_bursty60``
   * - a lone cell leaves seven slots after its packet's last beat
     - ``chassis_latency``
   * - CRC corruption on the fabric, every loss counted
     - ``chassis_crc``
   * - a grant counted at the next snapshot from phase 3, and one slot later
       from phase 0
     - ``model_selftest``
   * - credits binding in static and discharge traffic, the model exact
     - every traffic and discharge test
   * - a VOQ past 128, 256 and 1000 cells with credits, then drained
     - ``crd_deep_voq``
   * - the ingress buffer full with grants in flight
     - ``crd_fill``
   * - a 512-cell egress buffer at loads 0.3 and 1.0
     - ``crd_small_uniform``, ``crd_small_bursty``, ``crd_small_transdiag``
   * - a host port holding ``tready`` low for 10,000 slots
     - ``crd_stall``
   * - all 256 flows of one OM with open packets
     - ``crd_one_om``
   * - a stalled port at its cap whose loans pass between owners, lent
       grants heard before an owner's eop and used after it, then the host
       resumes and every packet completes
     - ``unit_ecs``
   * - 300-byte packets at line rate on every port
     - ``crd_short_pkts``
   * - grants lost on the return path, repeated request after ``CTRL_WAIT``
     - ``crd_lost_grant``
   * - discharge copies of credit fields arriving 36 slots after the static
       path
     - ``crd_dis_skew``
   * - loans passed from owner to owner at the cap of stalled ports
     - ``crd_lend_stall``, ``crd_lend_stall_small``
   * - stalled ports holding most of the egress buffer in one-cell packets
     - ``crd_nobuf_stall``
   * - a lost tail of one flow, and exactly 64 lost cells of one flow
     - ``crd_lost_tail``, ``crd_lost_64``
   * - a lost tail of one flow under the reset standing allowance
     - ``crd_lost_tail_allow``, ``crd_lost_tail_allow_small``
   * - a loan owner at the cap whose lent cells are lost at the tail of its
       flow, then its source settles and another flow's open packet needs a
       loan to complete
     - ``unit_ecs``, ``crd_lost_owner``, ``crd_lost_owner_small``
   * - a CRC burst over cells of several flows for one stalled port
     - ``crd_lost_crc``, ``crd_lost_crc_small``
   * - exactly 64 lost cells of one flow under the reset standing
       allowance, released by the sequence report after the skip
     - ``crd_lost_64_allow``
   * - a lost tail while its source keeps other flows of the pair busy,
       released by the sequence reports once the pair sends IDLE cells
     - ``crd_lost_busy_pair``
   * - cells lost at the end of a source's DATA stream toward one core,
       with no later cell of the pair, with and without a standing
       allowance
     - ``crd_lost_end``, ``crd_lost_end_small``, ``crd_lost_end_allow``,
       ``crd_lost_end_allow_small``
   * - every cell of a source's first DATA stream lost after the chassis
       reset and after a hot reset of the source, with no later cell of the
       pair
     - ``crd_lost_end_first``, ``crd_lost_end_first_small``,
       ``crd_lost_end_restart``, ``crd_lost_end_restart_small``
   * - the lost tails of two open 40-cell packets at the end of their
       sources' DATA streams, one of them completed on loans
     - ``crd_lost_end_open``, ``crd_lost_end_open_small``
   * - a restart of the pair while the resequencer window holds lost and
       present cells and a lost tail is charged (review finding D1)
     - ``rpt_restart_flush``, ``rpt_restart_flush_small``
   * - a lost tail beside a credit-bound VOQ of the same pair (review
       finding D5)
     - ``rpt_busy_voq``, ``rpt_busy_voq_small``
   * - a loan owner whose flow lost 64 cells before its open packet
       (review finding D6)
     - ``rpt_owner_64``
   * - a report and the settle of its source together (review finding D2)
     - ``rpt_settle_same``
   * - a staged cell dropped in its discharge slot below the pair_seq of a
       sequence report
     - ``chassis_dis_stage_drop``, ``chassis_rst_dis_drop``
   * - 64-byte packets for one port above 100 GbE line rate
     - ``egr_short_rate``
   * - complete packets of several classes waiting at one host master
       under random ``tready``
     - ``egr_prio_mix``
   * - ``tready`` falling and rising on last beats and on single-beat
       packets
     - ``egr_tready_edge``
   * - 64-byte packets at 100 GbE line rate on all eight ports of one OM
     - ``egr_short_all``
   * - bank sleep while the cells of most OMs wait for credits
     - ``chassis_pwr_banks_nogrant``
   * - bank sleep with half of the OMs silent, with random bank settings,
       and bursts of every channel into the set at its floor
     - ``chassis_pwr_banks_mixed``, ``chassis_pwr_banks_random2`` to
       ``chassis_pwr_banks_random4``, ``chassis_pwr_banks_idle_burst``
   * - six full-rate packets into bank 0 alone, with the grants made ahead or
       held until the set has shrunk back
     - ``chassis_pwr_banks_six_burst``, ``chassis_pwr_banks_six_held``,
       their ``_small`` runs, ``chassis_pwr_banks_wake_sweep``
   * - cells held for credits in bank 0 alone, then read by discharges
       staged close together, or by static picks once bank sleep is switched
       off
     - ``chassis_pwr_banks_six_stage``, ``chassis_pwr_banks_six_off`` and
       their ``_small`` runs
   * - class 0 cells gathered in one bank by the write rotation with bank
       sleep off, read by static picks of six groups at once, or by runs of
       discharge stagings and the static picks between them
     - ``chassis_pwr_banks_gather_static``,
       ``chassis_pwr_banks_gather_stage`` and their ``_small`` runs

4 Cases for units not built yet
===============================

The cases below wait for their units. Each becomes a chassis test when the
unit lands.

.. list-table:: Planned cases
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Expected
   * - arbiter links asleep when a full diagonal forms (bursty, low load)
     - every core and fabric element applies the same shift in the same
       slot; zero misrouted cells (``chassis_dis_bursty`` runs the case with
       every link awake)
   * - hot reset of one core under traffic at maximum latency, ten times
     - no stale cell delivered; free plus reserved egress space returns to
       the full buffer at every other core
   * - one-way traffic at low load with the return link asleep, and a
       corrupted grant followed by sleep
     - the blocked VOQ drains; no hang
   * - 64-byte packets at line rate on one port
     - delivered rate reaches the line rate where the links can carry it
   * - a late cell after its timeout skip
     - every cell delivered once or counted lost
   * - an RX outage that loses more than 256 cells of one pair
     - the per-peer restart runs on link up; every lost cell is counted and
       its reservation released

5 Discharge slots
=================

The model class ``mqv_dis_model`` (``dv/model/mqv_dis_model_pkg.sv``) runs
the whole chassis slot by slot: joins and picks of section 6, the overload
row, the arbiter engine with its row matrix, the decision copies and their
flight over the testbench's fabric latencies, every core's decision table,
staging and the TX queues. It predicts the slot and link of every cell, the
row and route of every core in every slot, the arbiter's decision fields and
the counters ``DIS_SLOTS``, ``DIS_LATE``, ``ARB_ORDERS``, ``LNK_IDLE_FILL``
and ``LNK_STAGE_DROP``. ``TX_ENABLE`` may change by commit during a run.
Static picks and staging use the mask in force in their slot, and a link's
cell of slot d uses the mask in force in phase 0 of slot d - 1, or on the
arbiter core any of the masks of the three slots before that as well.
``LOAD_THRESH`` is followed per core on its APB port. The testbench keeps
each core's shadow and hands the model the value that every commit applies,
in the slot that the commit names or the next one (interface sections 9.1
and 9.3), so the cores of a test may hold different thresholds and change
them during a run. With no arbiter the model gives the same departures
as the dispatch model, which ``model_selftest`` checks on bursty traffic,
beside hand-worked discharge cases (in time, late, a copy after its target,
disabled links, links disabled over a discharge slot, round robin with
spacing and three in a row, quiet periods, an order held back because its
first copy would leave in a discharge slot, an order held for a sleeping
arbiter link).

The model does not run the sleep and wake rules of interface section 15.2.
From the first SLEEP cell seen on any link, it takes the sleep state of
every TX link from the cells seen at the ports: a link that sent nothing in
a slot is in SLEEP or WAKE, and a link that sent DATA or IDLE is AWAKE and
sent no SLEEP cell. Those states change discharge timing in three ways,
which the model follows. The engine orders in slot t only when all eight
TX links of the arbiter core sent DATA or IDLE in slot t + 1. A row reaches
the arbiter only in a cell that was sent. A late discharge counts IDLE fill
only on links that sent a cell. The rule that a sleeping link always wakes
in time is checked instead: a cell or an in-time discharge slot that the
model has due on a link that sent nothing is counted, and the count must be
zero wherever the departures must match. When a link sleeps or wakes is
checked by ``unit_link_pm`` only, so a chassis link that sleeps against
section 15.2 moves orders in the core and the model alike.

The fabric-element model takes the four entries of each cell that the
arbiter core sends into it, by the table rules of interface section 12.4,
and routes the cells sent in a slot by the shift it holds for that slot. A
test can drop the cells that one core sends on chosen links in chosen TX
slots. A test that changes the fabric latencies does so in a chassis reset,
and the new values take effect on a clock edge with the fabric in reset,
after it has dropped every cell in flight, because a delay line that moves
under a cell cuts it short.

For a row that differs, the model prints the waiting count W, the held
discharges H, the net count N and the row of one core and OM in every slot
of a range, given ``+trace_core``, ``+trace_om``, ``+trace_from`` and
``+trace_to``.

Until a core sends a non-zero row or decision field, the scoreboard runs the
model without an arbiter, as interface section 12 prescribes for a core
without the load monitor and arbiter. The discharge tests require both.

.. list-table:: Discharge tests
   :header-rows: 1
   :widths: 24 40 36

   * - Test
     - Stimulus
     - Expected
   * - ``chassis_dis_td30``, ``chassis_dis_td60``, ``chassis_dis_td90``
     - trans-diagonal at 0.3, 0.6 and 0.9, 64 to 1500-byte packets, 500
       slots of warm-up and 1500 measured
     - every cell in the model's slot and link; every packet offered in
       the window delivered; mean first-stage delay within 10% of the model;
       the counters of 12.7 equal the model's
   * - ``chassis_dis_one_voq``
     - three 40-cell packets of one VOQ per core on one channel, timed so
       that the rows meet at the arbiter, for each of the eight shifts, with
       credits provisioned as in ``crd_td_free`` (section 7)
     - every shift discharged; discharge slots with eight consecutive cells
       of one VOQ leave whole (finding R7, as far as the host side can
       arrange it)
   * - ``chassis_dis_drain``
     - one 16-cell packet per core, rows aligned, for each shift, with
       credits provisioned as in ``crd_td_free`` (section 7)
     - the VOQs drain before their discharge slots, which go out as IDLE
       fill; ``LNK_IDLE_FILL`` equals the model's; no cell lost
   * - ``chassis_dis_link_drop``
     - trans-diagonal at 0.6; the cells of one core on links 2 and 5 are
       dropped in three discharge slots
     - the lost cells are counted in ``RSQ_LOST`` by their receivers, their
       packets in ``EBM_DROP_GAP``; the scoreboard identity holds
   * - ``chassis_dis_stage_drop``
     - trans-diagonal at 0.6 with 1200-byte packets and credits
       provisioned as in ``crd_td_free`` (section 7); one core at a time
       stops sending on links 2 and 5 from two slots before a discharge slot
       to four slots after it, by ``TX_ENABLE`` commits, three times
     - the cells staged for those links are dropped and counted in
       ``LNK_STAGE_DROP`` as the model predicts, the pair_seq holes at TX
       match the count, the receivers count the cells in ``RSQ_LOST`` and
       the scoreboard identity holds
   * - ``chassis_dis_reset_arb``
     - trans-diagonal at 0.6; the arbiter core is reset just after a sync
       pulse and released while the others run
     - no fabric discharge slot between the last target announced before
       the reset and the end of the quiet period; discharge resumes after
       it; no misrouted cell; integrity of every delivery
   * - ``chassis_dis_reset_order``
     - trans-diagonal at 0.6; ``ARB_ORDERS`` of the arbiter core is read
       every three cycles, which gives the slot t of each order exactly,
       and the arbiter core is reset in slot t + 1 (after the first beat of
       its cells), then in phase 0 of slot t + 2, t + 3, t + 4 and t + 5,
       one reset per order, each released while the others run. Orders are
       taken from slots 8 to 48 of a 128-slot sync period and not in the
       slot after another order. An order that the reads show only after
       the slot of its reset is passed over
     - the fabric elements discharge the target exactly when one copy or
       more had left (resets in t + 3 to t + 5); the same-shift check finds
       no slot in which the elements disagree or a cell is sent against
       their route; every packet between the other cores is delivered or
       counted; integrity of every delivery (interface section 12.8)
   * - ``chassis_dis_arb_link_off``
     - trans-diagonal at 0.6; link 3 of the arbiter core is disabled by a
       ``TX_ENABLE`` commit for 150 slots, the commit slot clear of
       discharge slots from six before to ten after it
     - no fabric discharge slot among the targets of the slots in which the
       link was disabled; discharge before and after; the same-shift check
       and the model exact, including the link's three extra slots
       (interface section 12.8)
   * - ``chassis_dis_lead``
     - three-slot fabric, ``ARB_MAX_LAT`` 3; lead changed from 64 to 16
       under trans-diagonal traffic at 0.6
     - discharge slots with both leads; same shift throughout; the model
       exact, including the quiet period of the change (finding R8)
   * - ``chassis_dis_lead_refused``
     - commits with L = 52 and D = 40 (with a ``TX_ENABLE`` change), L = 15,
       L = 65; accepted L = 52 with D = 39, L = 16 with D = 0, L = 53 with
       D = 40
     - refused commits set ``COMMIT`` bit 30 and status bit 7 and apply
       nothing; the arbiter's target field follows the accepted leads
   * - ``chassis_dis_late_copy``
     - L = 16 with ``ARB_MAX_LAT`` 3 on a fabric where the arbiter's path to
       core 5 takes nine slots and its other links to core 0 take 33
     - core 5 fills its discharge slots with IDLE cells and counts them in
       ``DIS_LATE`` and status bit 8; copies that arrive after their target
       are dropped, so no core discharges 128 slots later (finding R8)
   * - ``chassis_dis_bursty``
     - bursty traffic at 0.5 with diagonal bursts toward shift 3
     - full diagonals form with every arbiter link awake; same shift and no
       misrouted cell (the part of finding R1 that applies without sleep)
   * - ``chassis_dis_skew``
     - trans-diagonal at 0.9; link 0 takes 8 slots, every other link 40
     - staged cells trail later static cells by up to the skew plus
       staging; zero ``RSQ_LOST`` and ``RSQ_LATE`` (finding R9)
   * - ``chassis_dis_strap_fall``
     - uniform traffic at 0.5, ``LOAD_THRESH`` 0, ``ARB_MAX_LAT`` 3 on a
       three-slot fabric, leads of 16, 40 and 64. ``arbiter_en_i`` of the
       arbiter core rises, and falls in each phase of the slot q = r + L + 4
       of the engine's first order after the quiet period and of slot q + 1,
       then rises again one to 90 slots later, twice per lead
     - the cells of slot q + 2 carry the first copy of the order of slot q
       with the flag, except when the strap fell in phase 0 of slot q, and
       the fabric routes the target as that copy says; the same-shift check
       finds no slot in which the elements disagree or a cell is sent
       against their route; zero ``LNK_MISROUTE``, ``RSQ_LOST`` and lost
       packets (interface section 12.3)

The measurement runs use the documents' 15,000 warm-up and 35,000 measured
slots and are not part of ``make test``. ``make measure`` runs them as
``transdiag:0.3``, ``transdiag:0.6`` and ``transdiag:0.9`` beside the uniform
and bursty runs, and each prints the delivered fraction of the offered bytes,
the mean first-stage delay beside the model's and the out-of-order and
duplicate counts. Beside the checks of the short versions they require at
least 99% of the offered bytes to be delivered, a mean first-stage delay
within 10% of the model's, and at least 99% of the cells offered in the
measured slots to leave in them. The delay target is held against the model
without the read budget, because the target bounds the delay that the core
adds. The model runs a second time for it, after the cell-by-cell comparison
with the model that takes the core's deferrals, and the run prints both
means with the deferred group-slots and ended stagings of the measured
slots. Every trans-diagonal
run sets ``REASM_TIMEOUT`` to 4095 slots, because strict priority keeps class
3 cells waiting for up to about 4,300 slots at loads 0.6 and 0.9 in the model,
past the 1024-slot reset value.

6 Power and recovery
====================

The power tests run the bank sleep of interface section 15.6, the clock gates
of section 15.7 and the power registers of section 15.8 at unit and chassis
level, as the table below lists. Every chassis test keeps the standing checks
of section 2. While bank sleep is on, a cell may leave up to the lateness
bound of interface section 15.6 after the slot that the model predicts, and
the tests check every cell against that bound instead of the exact slot.

.. list-table:: Power tests
   :header-rows: 1
   :widths: 22 42 36

   * - Test
     - Stimulus
     - Expected
   * - ``unit_ibm``
     - bank sleep on: idle, a held bank, one 8-cell packet read back at one
       request per cycle, cells of four groups held with no group eligible
       and then with all four eligible, 40 cells of four groups without
       credit and then credited, light random traffic, heavy random
       traffic,
       ``BANK_MIN`` 3 with a 3-cycle ``BANK_WAKE``, bank sleep off, 256
       slots of writes for the measured load, a burst of all eight
       channels into the one-bank idle set, six packets of one channel
       into a two-bank set, every channel at the host rate for groups that
       never pick with a 7-cycle ``BANK_WAKE``, and six rounds of 60
       packets of 2 to 8 cells on every channel into the idle set with a
       41-cycle ``BANK_WAKE``, read at phase 3; the cells of the groups that
       may pick stand for the credited cells
     - the active set equals a cycle-by-cycle rewrite of the rule of 15.6;
       writes only to awake banks of the set; a bank wakes in exactly
       ``BANK_WAKE`` cycles and sleeps only empty; every cell by its
       deadline; the eight cells of one bank out within eight cycles; held
       cells of groups that are not eligible keep the set at 1, and four
       eligible groups take it to 2; the 40 cells keep the set at 1
       without credit and take it to 4 once credited; the six packets of
       one channel all land in bank 0; the set reaches 8 under heavy traffic
       and falls back to 1; the measured
       load equals the writes of the period; cells held while banks wake
       are written in order within the bound, and the wait event matches the
       testbench's own count; no bank takes more than eight writes while at
       most a quarter of the set is awake; with groups that never pick the
       set reaches 8 and admission refuses packets, no channel offers one
       cell for more than ``BANK_WAKE`` + 16 cycles, and every last cell is
       written within that
   * - ``unit_link_pm``
     - the sleep and wake state machine of one link alone: idle sleep, a
       pick on a sleeping link at each ``WAKE_SLOTS`` from 0 to 3, sleep not
       allowed and held, a control wake, a lone DATA cell on an awake link
       at each ``SLEEP_IDLE`` from 0 to 9, random picks and discharges at
       rates from 5 to 200 per 1000 slots, and the RX sleep and silence
       limit; a restart with a quiet period of 192 slots on a sleeping link;
       a RESTART run that finds the link in SLEEP at each ``WAKE_SLOTS``
       from 0 to 3, and 1 and 3 slots after the wake of the outage; an
       ``mqv_link_rx`` with its own sleep control taking a SLEEP, an IDLE
       and a DATA cell that end a sleep with ``lnk_rx_up_i`` low, the flag
       kept low or raised in the next cycle
     - the SLEEP cell after exactly ``SLEEP_IDLE`` idle slots; after a
       lone DATA cell in slot d, IDLE cells in slots d + 1 to
       d + ``SLEEP_IDLE`` and the SLEEP cell in slot d + ``SLEEP_IDLE`` + 1
       (a ``SLEEP_IDLE`` of 0 acting as 1);
       ``lnk_tx_sleep_o`` falls exactly ``WAKE_SLOTS`` slots before a
       departure; no departure or discharge slot meets a quiet link; a
       keep-alive SLEEP cell every 67 slots; ``SLEEP_IDLE`` + 1 dedicated
       control cells per control wake; one link-down at the 80th silent
       slot; no SLEEP cell in the quiet period and a control cell in each of
       its AWAKE slots; the first RESTART slot exactly ``WAKE_SLOTS`` slots
       after ``lnk_tx_sleep_o`` falls, or at the start of the run once the
       link is AWAKE, and no control cell counted in it; the cell that ends
       the sleep taken and one link-down within four cycles of its last
       beat, none with the flag high; the flag ignored from the third cycle
       after a SLEEP cell
   * - ``unit_restart``
     - the restart unit with the power counters: core reset with RESTART
       heard before the first sync pulse, the quiet length for seven
       settings of ``QUIET`` and ``ARB_MAX_LAT``, 30 RESTART cells of one
       peer, events in every phase, lower ``QUIET`` commits inside a period,
       link-up on the arbiter core, 3,000 random events, a second reset
     - quiet level, restart pulse, RESTART link selects and both counter
       events cycle by cycle against a slot-level model of interface 15.4;
       quiet periods of 96, 84, 81, 130, 200, 255 and 82 slots;
       ``RSQ_RESTART`` and ``LNK_RESTART_RX`` read back equal to the
       model's counts
   * - ``unit_clkgate``
     - gated and held copies of the host ingress, the arbiter, two egress
       masters and one TX link looped into one RX link, each link copy with
       its own sleep control; the link runs sparse cells at ``WAKE_SLOTS``
       2, 0 and 1, keep-alives, message and restart wakes, a sender down
       past the RX sleep limit, the PHY flag low while awake and asleep, bad
       and gapped cells, RESTART cells, a realign and a loss of sync
     - every output of the two copies equal in every cycle; the held gates
       never close; every gated link gate closes in SLEEP, DOWN or RX sleep,
       and no RX gate is closed on a beat; one sleep limit expiry and four
       link downs and rises
   * - ``chassis_pwr_sleep``
     - link sleep on, uniform traffic at 0.1 for 3,000 slots, then rest;
       ``CLK_HOLD`` and ``CLK_HOLD_UNIT`` bits of a sleeping TX and RX link
       of core 2 set for 200 slots and cleared
     - the link sleep counters equal the testbench's tallies; no restart;
       every TX and RX link gate of every core closed while its link slept;
       the held gates stay open for the 200 slots, with the RX link asleep,
       and close again after the bits are cleared
   * - ``chassis_pwr_banks``
     - bank sleep on, uniform traffic at 0.1 for 3,000 slots
     - one awake bank in every idle core before and after; at most 25% of
       bank-cycles enabled; measured load between 40 and 221 cells; every
       cell within the lateness bound of the model's slot, with the model
       taking the grants and appends of the run
   * - ``chassis_pwr_banks_nogrant``
     - bank sleep on, ``BANK_WAKE`` 7, every ``SHARED_THRESH`` 7872, A(c) =
       0 from the first slot start; the other seven cores grant nothing
       (``EGR_PORT_CAP`` 0, host ports stalled) while all eight channels of
       core 2 offer packets of 1,200 to 9,600 bytes for those cores at the
       full beat rate for 1,200 slots; then the caps return to 1024 and every
       port is ready
     - no channel of core 2 holds ``tready`` low under an offered beat for
       more than ``BANK_WAKE`` + 16 = 23 cycles (interface section 15.6);
       every packet delivered or refused at admission and counted in
       ``ING_DROP_ADMIT``
   * - ``chassis_pwr_banks_burst``
     - bank sleep on with ``BANK_MIN`` 1, ``BANK_FILL`` 22, ``BANK_HOLD`` 13
       and ``BANK_WAKE`` 41; 18 rounds in which every channel of every core
       starts 60 packets of 256 to 1,756 bytes together, for every OM in
       turn, each followed by a drain and a return to the idle set
     - the static departure assertion of every TX link stays silent; one
       awake bank in every idle core before and after
   * - ``chassis_pwr_banks_mixed``
     - bank sleep on at the reset ``BANK_SLEEP``, every ``SHARED_THRESH``
       7872, A(c) = 0 from the first slot start; OMs 1, 3, 5 and 7 grant
       nothing (``EGR_PORT_CAP`` 0, host ports stalled) and OMs 0, 2, 4
       and 6 grant; all eight channels of core 2 offer packets of 256 to
       9,600 bytes for every OM at the full beat rate for 2,400 slots; then
       the caps return to 1024 and every port is ready
     - no channel of core 2 holds ``tready`` low under an offered beat for
       more than ``BANK_WAKE`` + 16 cycles, and no low ``tready`` shows a
       last cell unwritten past that bound (interface section 15.6); every
       refusal with the buffer or the VOQ at its threshold by the replay
       below, and no packet admitted above the shared threshold; every
       admitted packet delivered
   * - ``chassis_pwr_banks_random2`` to ``chassis_pwr_banks_random4``
     - bank sleep on with ``BANK_WAKE``, ``BANK_FILL`` and ``BANK_HOLD``
       drawn over their fields and ``BANK_MIN`` from 0 to 8 (9 to 15 act as
       8), from seeds 2 to 4; bursty
       traffic on every core at a load of 0.3 to 0.9 drawn from the same
       seed, packets of 256 to 1,500 bytes sent at the full beat rate, for
       1,500 slots
     - the ``tready`` and last-cell checks of ``chassis_pwr_banks_mixed`` on
       all 64 channels; the static departure assertion of every TX link
       stays silent; admission as below; every admitted packet delivered;
       late cells against the lateness bound printed, not checked
   * - ``chassis_pwr_banks_idle_burst``
     - three rounds at (``BANK_WAKE``, ``BANK_FILL``, ``BANK_MIN``,
       ``BANK_HOLD``) of (16, 12, 1, 16), (63, 12, 2, 16) and
       (41, 22, 0, 13); each idles 600 slots and until every set is at its
       floor, then every channel of every core starts 24 packets of 256 to
       1,756 bytes at once at the full beat rate
     - every set at its floor before each burst; the ``tready`` and
       last-cell checks on all 64 channels in every round; no packet
       refused at admission; every packet delivered
   * - ``chassis_pwr_banks_six_burst``
     - bank sleep on with ``BANK_WAKE`` 57, ``BANK_FILL`` 12, ``BANK_MIN``
       1 and ``BANK_HOLD`` 16, then at least 100 idle slots until every set
       is bank 0 alone; class 0 has a standing allowance of 16 (W 47), so
       every OM has granted each packet in full; channels 0 to 5 of core 2
       start one 3,840-byte packet each in one cycle at the full beat rate,
       to port k of OM 3 + k (mod 8); the ``_small`` run keeps the reset
       credits of the 512-cell build (A(c) = 0) on a fabric whose hops take
       one slot each, so the grants follow the requests a short round trip
       later
     - the static departure assertion of every TX link stays silent
       (interface section 6.3); the ``tready`` and last-cell checks on the
       six channels; the departure checks below; every packet delivered
       once and in order, none refused at admission
   * - ``chassis_pwr_banks_six_held``
     - the registers of ``chassis_pwr_banks_six_burst`` with ``BANK_WAKE``
       48 and the reset credits, on a fabric whose hops take one slot each;
       A(c) = 0 from the first slot start and ``EGR_PORT_CAP`` 0 on the six
       OMs; the same burst; once every packet has arrived and
       ``PWR_STATUS`` shows an active set of one bank, all six caps return
       to N / 4 in one slot
     - no DATA cell leaves core 2 before the caps return; the set reaches
       one bank; then the checks of ``chassis_pwr_banks_six_burst``
   * - ``chassis_pwr_banks_wake_sweep``
     - the burst of ``chassis_pwr_banks_six_burst`` in five rounds with
       ``BANK_WAKE`` 40, 45, 52, 57 and 63, each after its own idle time
     - the checks of ``chassis_pwr_banks_six_burst`` in every round, the
       first cells against the L of ``BANK_WAKE`` 63
   * - ``chassis_pwr_banks_six_stage``
     - three rounds with ``BANK_WAKE`` 16, 40 and 63, ``BANK_FILL`` 12,
       ``BANK_MIN`` 1 and ``BANK_HOLD`` 16 on a fabric whose hops take one
       slot each, with ``ARB_LEAD`` 24, ``ARB_MAX_LAT`` 3, ``LOAD_THRESH`` 0
       in every core but core 2 and ``LOAD_ON`` 16383 in core 2; in each
       round the six OMs grant nothing (``EGR_PORT_CAP`` 0, A(c) = 0) while
       channel 0 of core 2 sends a 9,600-byte packet to port k of OM 3 + k
       (mod 8) in the class of the round, 10 to 40 slots apart; 120 slots
       later the caps return to N / 4 in one commit, and 8 to 27 slots after
       it the reset ``LOAD_THRESH`` of core 2, so that its row turns on once
       most of the grants have come and the arbiter core orders in-time
       discharge slots toward the six OMs, in runs of up to three, while the
       cells are held in bank 0
     - bank 0 alone awake 120 slots after the packets; at least one run of
       three discharge slots toward the six OMs in every round and
       ``DIS_LATE`` 0; every staged cell sent in its discharge slot and
       every static pick in slot p + 4, by the dequeue handshakes below; no
       pair_seq hole at the TX ports of core 2 and ``LNK_STAGE_DROP`` 0; no
       failed assertion of the RTL; every packet delivered once and in
       order, none refused at admission; every departure slot, row and
       route against the model with the core's deferrals and ended
       stagings (section 2)
   * - ``chassis_pwr_banks_six_off``
     - the rounds of ``chassis_pwr_banks_six_stage`` with the reset lead
       and ``LOAD_THRESH`` in every core, so that no discharge slot is
       ordered, and ``PWR_CTRL`` 0 committed in every core just before the
       grants
     - bank 0 alone awake 120 slots after the packets and no DATA cell sent
       before the grants; every static pick in slot p + 4 by the dequeue
       handshakes below; the departures against the model as in
       ``chassis_pwr_banks_six_held``, with the L of each round's
       ``BANK_WAKE``; every departure slot and row against the model with
       the core's deferrals (section 2); no failed assertion of the RTL;
       every packet delivered once and in order
   * - ``chassis_pwr_banks_gather_static``
     - ``PWR_CTRL`` 0 from reset, a fabric whose hops take one slot each,
       A(c) = 0 from the first slot start; OMs 3 to 7 and 1 hold
       ``EGR_PORT_CAP`` 0 and class 0 weight 15; channel 0 of core 2 sends,
       three times over and for each of those OMs in turn, a 240-byte
       class 0 packet and a 1,680-byte class 3 packet to port k of the k-th
       OM, so that the write rotation places every class 0 cell in one bank;
       40 slots after the last packet core 2 disables its static links to
       the six OMs and their caps become 3 in one commit; 80 slots later one
       commit enables the links, and 60 slots after it the caps return to
       N / 4
     - no DATA cell sent before the links are enabled; the first three DATA
       cells of each of the six static links are its class 0 cells, one to
       three slots apart, and the first of them leave in one slot; every
       static pick in slot p + 4 by the dequeue handshakes below; no failed
       assertion of the RTL; every packet delivered once and in order, none
       refused at admission
   * - ``chassis_pwr_banks_gather_stage``
     - the packets of ``chassis_pwr_banks_gather_static`` twelve times over,
       with ``ARB_LEAD`` 24, ``ARB_MAX_LAT`` 3, ``LOAD_THRESH`` 0 in every
       core but core 2 and ``LOAD_ON`` 16383 in core 2; the caps become 12
       with the static links disabled, and 80 slots later the reset
       ``LOAD_THRESH`` of core 2 turns its row on toward the six OMs, so that
       the arbiter core orders in-time discharge slots toward them in runs
       of three; one commit enables the static links in the staging slot of
       the first discharge slot
     - at least two runs of three discharge slots toward the six OMs in the
       40 slots from the first, at least one class 0 cell staged and
       ``DIS_LATE`` 0; every staged cell sent in its discharge slot and
       every static pick in slot p + 4 by the dequeue handshakes below; no
       pair_seq hole at the TX ports of core 2 and ``LNK_STAGE_DROP`` 0; no
       failed assertion of the RTL; every packet delivered once and in
       order, none refused at admission
   * - ``chassis_pwr_regs``
     - reset values and fields of every power register, the bank-cycle
       counter, a bank hold, bank sleep on and off around traffic
     - values of interface 15.8; the link sleep counters read 0; after the
       chassis reset each TX link has sent 96 RESTART cells (slots S + 1 to
       S + Q of 15.4), and core 4 counts 96 in ``LNK_RESTART_RX`` of every
       source and 0 in ``RSQ_RESTART`` and ``RSQ_QUIET_DROP``
   * - ``chassis_pwr_reset``
     - bank sleep on in every core, uniform traffic at 0.15, core 5 reset in
       mid-traffic with a ``PWR_CTRL`` write held through the reset
     - the write completes in the first cycle after release; the reset core
       has every bank awake until its next commit; the losses of interface
       15.5 (restart tests below)
   * - ``chassis_pwr_sleep_rx``
     - link sleep on, uniform traffic at 0.1, then rest with every link
       asleep; ``lnk_rx_up_i`` of link 3 of core 4 held low between two
       cells of a sleeping link, for up to 40 slots and 8 less than the
       shortest of three sleeps before it; later every cell of link 2 into core 7
       dropped for 156 slots from just after a keep-alive, with traffic
       sent into the silence
     - pair 1 and 4 counts no ``LNK_DOWN`` and no ``RSQ_RESTART``, and
       every packet of the pair offered afterwards is delivered with
       ``RSQ_LOST`` 0; link 2 of core 7 reads ``LNK_DOWN`` 0 four slots
       before the sleep limit of 80 slots and 1 six slots after it; link 6
       of core 7 spends no slot in SLEEP from then until one slot after its
       last RESTART cell toward core 5; both ends of pair 5 and 7 restart
       once, core 7 sends 83 to 97 RESTART cells toward core 5, and the
       losses of interface 15.5
   * - ``chassis_pwr_sleep_rxdown``
     - link sleep on, credits that never bind, uniform traffic at 0.1, then
       rest; on three pairs a ``lnk_rx_up_i`` window opens three slots after
       a SLEEP cell arrives, and the next cell on the link ends the RX sleep
       inside it: the next SLEEP cell (link 3 of core 4), an IDLE cell of a
       link woken by ``CLK_HOLD`` (link 5 of core 7) and a DATA cell of one
       packet offered as the sleep starts, so that it departs ahead of the
       next OM-side control wake toward core 5 (link 1 of core 6)
     - the first cell after the SLEEP cell has the intended type and
       reaches the receiver inside the window; the fabric
       model and ``LNK_DOWN`` each count one link-down; the receiver sends
       83 to 97 RESTART cells back after the link comes up; both ends of
       each pair restart once; probe packets to and from the three cores are
       delivered, and the losses of interface 15.5
   * - ``chassis_pwr_sleep_arb``
     - link sleep on, bursty traffic at 0.05 with credits provisioned, and
       eight full diagonals set up while at least four arbiter links sleep
     - same shift in every core and fabric element, no misrouted cell;
       orders, discharge slots, rows, decision fields, ``DIS_SLOTS``,
       ``DIS_LATE``, ``ARB_ORDERS``, ``LNK_IDLE_FILL`` and every departure
       slot equal to the model's (section 5); the model holds at least one
       full shift for a sleeping arbiter link
   * - ``make measure``, uniform at 0.1
     - bank and link sleep on, 15,000 warm-up and 35,000 measured slots
     - links asleep in at least 50% of link-slots and at most 25% of
       bank-cycles enabled; every measurement run prints both figures, and
       only this one turns bank sleep on

The bank tests ``chassis_pwr_banks_mixed``, ``chassis_pwr_banks_random2``
to ``chassis_pwr_banks_random4`` and ``chassis_pwr_banks_idle_burst`` judge
the host channels from the ports alone. A channel lowers ``tready`` only
while it holds three cells and two beats that the buffer has not taken
(interface section 4.1), and it keeps its order. When the beats accepted
since the last beat of a packet fill fewer than three cells besides the two
newest, a low ``tready`` therefore shows that the packet's last cell is
still unwritten. Such a cycle counts as a failure once it is more than
``BANK_WAKE`` + 18 cycles after that beat, two cycles more than the bound of
section 15.6, because ``tready`` may rise a cycle after the write. The same
tests check the longest run of ``tready`` low under an offered beat against
``BANK_WAKE`` + 16 cycles.

The six-packet tests judge departures from the ports with the read budget
of interface section 15.6. Each packet enters the reference model at the
arrival slot that its first departure shows, seven slots before it, because a
delayed join moves the whole packet. From then on the group picks in every
slot in which it has an eligible VOQ and is not deferred, and it is deferred
in at most two slots in a row. Every cell must therefore leave no earlier
than the model gives, and at most two slots later than the cell before it
does against the model. The first cell of each packet, whose group was idle,
must leave within L + 2 slots of the slot that the model gives from its true
arrival. A cell that misses slot p + 4 right after a deferral looks the same
as a second deferral at the ports, so the static departure assertion of the
TX links remains the check of section 6.3.

``chassis_pwr_banks_six_stage``, ``chassis_pwr_banks_six_off`` and the two
gather tests judge every departure of core 2 against its dequeue handshake,
which the
testbench takes from the dispatcher's requests to the ingress buffer. A
group picks the oldest cell of its VOQ, so the n-th handshake of a VOQ takes
its n-th cell. A staging handshake belongs to the discharge slot toward its
OM that the fabric applies four to six slots later, or three where the
buffer held the request, and its cell must leave in that slot. A static
request is presented in phase 3 of its pick slot p, so a handshake counts
for the slot of the last phase 3 at or before it, and its cell must leave in
slot p + 4. These tests raise Verilator's error limit at their start, so that
a failed assertion of the RTL does not end the run before these checks, and
they fail when Verilator has counted any. The staging tests count pair_seq
holes at the TX ports instead of failing on each cell after a hole, and
fail once on their total, so the monitor does not check flow_seq at TX in
them. The grants carry no standing allowance, because
an allowance of 15 in a class (``+stage_allow=15``) leaves every idle flow
of that class holding 15 reservations, which exhausts the pool of the
512-cell build after the first round. With ``+bank_control`` the same
input runs with bank sleep off from before the packets
(``chassis_pwr_banks_six_stage``) or on through the grants
(``chassis_pwr_banks_six_off``).

``chassis_pwr_banks_gather_static`` and ``chassis_pwr_banks_gather_stage``
hold section 6.3 of the interface to its guarantee with bank sleep off. One
channel writes and no cell is read while the packets arrive, so the rotation
of interface section 15.6 places every eighth cell of the channel in one
bank, and each pair of a one-cell class 0 packet and a seven-cell class 3
packet puts its class 0 cell there. A cap of one cell per class 0 packet,
with class 0 weighted at 15, makes each OM grant exactly its class 0 cells
first, so they are the only credited cells of their group until they have
gone. Each OM sends the grant when its message pointer reaches the flow,
which differs from pair to pair, so the static links stay disabled until
every grant has come and the six groups then pick together. OMs 0 and 2 are
left out, so that link 6 of core 2 keeps carrying its row to the arbiter
core. The slots in which the read budget defers a group or ends a
staging depend on the banks that hold the cells, so these tests do not
compare departures with the model. They judge them by the dequeue
handshakes above, by the order and spacing of the class 0 cells at the TX
ports in the static case, and by delivery.

``chassis_pwr_banks_six_off`` holds the departures, against the model
without the budget, to the bound L of interface section 15.6 plus the slots
in which the core deferred the group, by the checks of
``chassis_pwr_banks_six_held``. It also compares every departure slot and
row exactly with the model that takes the core's deferrals, as
``chassis_pwr_banks_six_stage`` does with its ended stagings. The rows can
be exact in both tests, although the joins of the bursts are delayed,
because the six OMs grant nothing until the cells are stored, so the
delayed cells are not yet counted in W.

Admission is checked by a replay of every accepted beat after the drain,
when each packet is known to be admitted or refused. At the first beat of a
packet the cells of the admitted packets accepted so far, less the data
cells that the core sent up to three slots before, bound the shared count of
section 4.2 from above, and the admitted cells of the VOQ bound its count.
A refusal with both bounds below their thresholds fails. From below, each
channel may hold five cells, the counts may be nine cells old, and a cell is
read at most six slots before it departs, and a packet admitted with that
lower bound at its shared threshold fails as well.

The restart tests run the per-peer procedure of interface section 15.4 and
check the losses of section 15.5 at the end. A packet that is not delivered
must be held inside a reset core, sent toward a core before its first sync
pulse, dropped whole at TX, hit by the fabric model or dropped at TX in
part, or else be covered by the ``RSQ_LOST``, ``RSQ_QUIET_DROP`` and
``LNK_CRC_ERR`` counts of its pair at the receiver and the
``EBM_DROP_GAP`` and ``EBM_DROP_TIMEOUT`` counts of the receiver. A
restart drops the open packets of the peer, so a packet whose tail still
waited in its VOQ is lost although none of its cells is. Every test also
checks the points listed below.

* No delivery is duplicated, corrupt or out of order, and ``RSQ_LATE``,
  ``RSQ_DUP``, ``RSQ_OUT_OF_WINDOW`` and ``RSQ_NO_BUFFER`` read 0.
* ``RSQ_RESTART`` at every core that was not reset, the internal pair
  included, counts one restart per quiet period after the start of the
  run, and interrupt status bit 10 follows it. The RESTART cells of the
  chassis reset at the start are all heard inside a running quiet period,
  so they count in no ``RSQ_RESTART``.
* ``LNK_RESTART_RX`` of every source equals the RESTART cells that the
  fabric model delivers with a good CRC on the source's static path while
  the link is up.
* ``LNK_STAGE_DROP``, summed over the chassis, equals the cells that the
  testbench finds missing at TX, and in each core it equals the cells
  picked (``deq_fire``) and never sent.
* At rest, once the traffic has stopped, every queue has drained and no
  grant has been issued for a while, ``CRD_FREE`` of every core equals the
  egress buffer less the balances that the input modules hold toward it,
  and each of those balances lies within the standing allowances A(c) of
  the run. Every egress cell is then free and every reservation in flight
  is a held balance, so no cell or reservation leaks (finding R6). One task
  (``rst_check_rest``) makes the check, and every restart test and
  ``chassis_link_down`` run it. A test that runs it without the credit
  state fails.
* Packets offered to and from each restarted core after its quiet periods
  are delivered.

The registers of interface section 14.9 show the egress space only as
``CRD_FREE``, the free cells less the reservations in flight. The check at
rest therefore cannot tell a stored cell that is never freed from a
reservation in flight that is never released, and it would pass a leak of
one kind offset by an equal excess of the other. It does not see the
reservations in flight of each source (F_x) or the charges of each port
(U_p and its lent part L_p) either. The credit checks of section 7 follow the
cells in flight of every pair that has not restarted, from the grants and
arrivals at the ports, but nothing apart from ``CRD_FREE`` covers a
restarted pair.

The tests are listed in the table below. The two marked long are in
``dv/tests/long.txt``.

.. list-table:: Restart tests
   :header-rows: 1
   :widths: 24 44 32

   * - Test
     - Stimulus
     - Expected
   * - ``chassis_reset_core``, ``chassis_reset_arb``,
       ``chassis_dis_reset_arb``, ``chassis_pwr_reset``
     - a reset of core 3, of the arbiter core alone, of the arbiter core
       under trans-diagonal traffic, and of core 5 with bank sleep on
     - the reset core sends RESTART on every link for 96 slots; each peer
       restarts it once; the losses of 15.5
   * - ``chassis_rst_core``
     - a hot reset of core 5 under uniform traffic at 0.5, every link at the
       40-slot latency, the peers' ``QUIET`` at 10
     - as above, and a ``QUIET`` write held over the release completes in
       the first cycle after reset
   * - ``chassis_rst_arb``
     - a hot reset of the arbiter core under trans-diagonal traffic at 0.5
     - as above, with misrouted IDLE cells allowed (interface 12.8)
   * - ``chassis_rst_reset_down``
     - a hot reset of core 3 while the fabric holds its static link to core
       5 down for 300 slots
     - core 5 restarts core 3 once, on link up (case S2)
   * - ``chassis_rst_quiet``
     - every link at the 40-slot latency, ``QUIET`` at 10, RX link 3 of core
       5 down for 30 slots under uniform traffic at 0.4
     - core 5 sends 84 RESTART cells on its static link to core 2, less its
       discharge slots, and drops stale cells of core 2 in its quiet period
       (finding R5)
   * - ``chassis_rst_reserve`` (long)
     - ten hot resets of core 4 under uniform traffic at 0.4
     - ten restarts of core 4 at each peer and no reservation leak (finding
       R6)
   * - ``chassis_rst_link_short``
     - RX link 2 of core 6 down for 23 slots under uniform traffic at 0.3
     - both ends of the pair restart once (case S2)
   * - ``chassis_rst_link_long`` (long)
     - the same link down for 598 slots with 896 cells queued for the pair
     - more than 256 cells of the pair lost, then as above (case S2)
   * - ``chassis_rst_crc_rate``
     - CRC errors at 2,000 per million cells for 1,000 slots
     - no restart; ``RSQ_LOST`` of each pair equals its corrupted DATA cells
   * - ``chassis_rst_crc_burst``
     - three bursts of six bad cells on different links
     - each link goes down once, and both ends of each pair restart once
   * - ``chassis_rst_dis_drop``
     - RX link 5 of one core down for 13 slots around the arrival of a
       discharge slot's cells, trans-diagonal traffic at 0.6 (a shift-0
       slot, so the cells on the link are the core's own)
     - the static pair of the link restarts; the cells of the discharge
       slots lost on the link are counted lost, and the runs that they leave
       in one window are skipped within one timeout
   * - ``chassis_rst_fabric``
     - a 20-slot reset of every fabric element under uniform traffic at 0.3
     - no restart; cells inside the elements are counted lost; each core
       completes a ``STATUS`` read issued as the reset ends

Each counterexample of the RESTART and sleep model (interface section 15.9)
is a chassis case, given in the table below. The cases that need link sleep
run in the power tests.

.. list-table:: Cases from the protocol model
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Expected
   * - one-way traffic at low load into a core with no traffic of its own,
       with both links of the pair asleep when a grant is made
     - the control wakes of both sides fire and the blocked VOQ drains
       (case S1)
   * - uniform traffic at 0.1 with link sleep on and no faults
     - zero ``LNK_DOWN`` and zero ``RSQ_RESTART`` on every core
   * - a core reset while the fabric holds its static link to one peer down
       for longer than the quiet period
     - ``chassis_rst_reset_down`` (case S2)
   * - the same with the peer's RX link asleep when the outage starts
     - the peer takes the link down after 80 slots of silence and restarts
       on link up (``chassis_pwr_sleep_rx`` runs the outage without the
       core reset)
   * - hot reset of one core at the 40-slot latency, ``QUIET`` below its
       floor of 84 slots
     - ``chassis_rst_core`` and ``chassis_rst_quiet`` (finding R5)

7 Credits
=========

The testbench follows the credits of interface section 14 from the ports
and from the signals of ``mqv_core`` that section 14.8 names, brought out by
the chassis wrapper. It takes the grant field of every header that link RX
forwards on a static path, and the internal pair's field in phase 0, and
applies the rule of section 14.3 itself, so it holds G of every VOQ apart
from the core. It counts the grants of every flow on ``ecs_grant``, the
picks on ``deq_fire``, the DATA cells sent, and the cells that reach each
receiver or are lost on the way.

The grants that an IM applies and the IBM's enqueue events (``enq_valid``,
``enq``) are input streams of the reference model, as packet arrivals are.
The model makes a VOQ eligible at the dispatcher's snapshot in phase 1 of
slot p while the grants presented up to phase 3 of slot p - 1 exceed its
picks, and limits a staging to the balance of its snapshot. It adds
min(joined cells not picked, G - S) per VOQ to W, with G and S counted up to
phase 3 of slot p - 1, as the balance presented in phase 1 (interface
sections 12.1 and 14.8). A static pick counts in S from its own slot. Staging
pick k counts in S from its handshake in phase 2 of the staging slot plus k
cycles (interface section 12.5), so the last picks of a staging still count in
the balance of the next two slots, while the joined cells drop all of them at
the staging slot. The model's trace (``+trace_core``, ``+trace_om``) shows W,
also with E - S in place of the joined cells, and for every busy VOQ of the
OM the joined cells and the balance of the model beside ``crd_balance`` in
phase 1 and the enqueue, dequeue and grant events of the core in each slot.
Every departure slot and every row are then compared exactly, whether credits
bind or not. The model runs without credit rules until a credit field or
grant is seen.

The credit checks below run in every chassis test. A restart voids the
credit state of a pair as interface sections 14.10 and 15.4 give, and the
testbench follows it in two ways. The check at the TX ports keeps, for every
VOQ, the grants that its core has heard since the pair's last void and not
yet used. A pair is voided at the IM when its core hears RESTART from the
OM, when the RX link from the OM goes down or comes up, and when the core
itself is reset. The credit left at a void covers only the DATA cells that
leave in the three slots after it, the cells that a link had already taken,
because the fabric model sees a link go down up to two slots before the
core does.
The other credit checks compare counts of both ends, which void at different
times. A pair is left out of them from its restart until the cut, the slot
in which both ends have reached the last slot of their quiet periods, and
every count of the pair then restarts from its value at the cut. Picked
cells that had not left by the cut count as dropped at TX, however late the
scoreboard finds them. A pair whose quiet period never ends in the testbench
stays left out to the end of the test, and the end-of-test report counts its
VOQs.

A core takes no request or grant field of a peer toward which it is quiet
(interface sections 14.10 and 15.4), and the testbench follows the same
periods: the core's own first quiet period from its first sync pulse, Q slots
from each RESTART cell heard, and Q + 1 slots from each link-up, Q + 3 on the
arbiter core. It does not model the peer's quiet period, which 14.10 also
names, because the spec does not say how a core knows it.

.. list-table:: Credit checks
   :header-rows: 1
   :widths: 25 75

   * - Check
     - Rule
   * - no cell without a credit
     - every DATA cell on a TX link of every core uses one grant of its VOQ
       heard from the OM since the pair's last void and not yet used, or in
       the three slots after a void the credit left at it, through every
       restart; the picks of a VOQ never exceed the grants applied, checked
       at every pick
   * - quiet periods
     - no grant to a flow of a peer and no pick for the OM of a peer while
       the core is quiet toward it, leaving out the first and last two slots
       of the period, where the testbench may place its ends a slot away from
       the core's
   * - credit chain
     - for every pair and flow at every slot, counted from the pair's last
       cut, the grants issued by the OM are at least those applied by the
       IM, which are at least the picks, which are at least the cells sent
       plus the cells dropped at TX, which are at least the cells arrived
       plus the cells lost, so the credits in flight are never negative, no
       grant is created on the way, and the grants issued equal the cells
       arrived and lost plus those in flight
   * - balance
     - once a slot, ``crd_balance`` of every VOQ without an event in the two
       cycles before equals the grants applied less the picks
   * - requests
     - every request field of a static path or the internal pair is ahead of
       the OM's R by 0 to 63, and R never exceeds the cells appended to the
       VOQ or the grants applied plus W, however deep the VOQ (finding R3);
       no stale request field in a run without faults
   * - settled counts
     - once no grant has been issued or applied for 128 slots after the
       drain, every flow has its grants issued equal to those applied, its
       picks equal to the cells sent and dropped, its cells sent equal to
       those arrived plus those lost, and its balance equal to the grants
       issued less the cells arrived and lost, which is the allowance A(c)
       of its class, and equal to the grants heard at the ports less the
       cells sent where no cell was dropped at TX; all counted from the
       pair's last cut; no stale grant field in a run without faults
   * - delay and rows
     - every departure slot and row against the model with credit rules
       (sections 2 and 5)

The credit tests are listed in the table below. The ``crd_small_*``,
``crd_one_om`` and ``crd_lend_stall_small`` tests run on the small chassis build (``make
chassis_small``), in which every core has a 512-cell egress buffer and the
credit reset values of that size. ``crd_stall`` runs about 12,500 slots, far
past the three minutes that a test of ``make test`` may take, so its full
build run is listed in ``dv/tests/long.txt`` and run by ``make test_long``
outside CI. Its small build run, ``crd_stall_small``, is in the test list.
A test that gives A(c) = 0 "from the first slot start" commits it before the
first sync pulse, so that no flow is granted the reset allowance at rest.
Those grants would stay charged to their ports after a later decrease, 128
cells at each port, which is above the caps that these tests set.

.. list-table:: Credit tests
   :header-rows: 1
   :widths: 22 42 36

   * - Test
     - Stimulus
     - Expected
   * - ``crd_small_uniform``, ``crd_small_bursty``, ``crd_small_transdiag``
     - 600 slots at load 0.3, then 600 at 1.0, host ``tready`` random at 40
       to 100%, 512-cell egress buffer
     - every packet delivered or refused at admission; zero
       ``RSQ_NO_BUFFER``; every port with cells waiting at an input module
       when a 100-slot window of the load 1.0 phase starts receives cells in
       that window, after the first window; the model exact
   * - ``crd_one_om``
     - one 20-cell packet of each class from every channel of every core to
       its own port of OM 3, so all 256 flows of that OM hold a packet
       (case S4), 512-cell egress buffer
     - every packet completes; zero reassembly timeouts and
       ``RSQ_NO_BUFFER``; ``ECS_GRANTS`` equals the grants seen
   * - ``crd_stall``, ``crd_stall_small``
     - uniform 0.3; port 2 of core 5 holds ``tready`` low for 10,000 slots
       (case S5), on the full and on the 512-cell egress buffer
     - every other port of the chassis with cells waiting at an input module
       when a 100-slot window of the stall starts receives cells in that
       window; the other seven ports of core 5 deliver at least 95% of the
       bytes sent to them during the stall; no more cells reach the stalled
       port than ``EGR_PORT_CAP``; zero ``RSQ_NO_BUFFER``, ``EBM_DROP_GAP``
       and ``EBM_DROP_TIMEOUT`` at core 5 after the stall and after the
       drain; the stalled port then delivers every byte sent to it
   * - ``crd_short_pkts``
     - 300-byte packets at line rate on every channel, channel ch of core c
       to port ch of OM (c + ch) mod 8 (case S6)
     - every port delivers at least 98% of line rate over 1000 slots after
       400 of warm-up
   * - ``crd_deep_voq``
     - 32 packets of 9600 bytes from all channels of core 2 into one VOQ,
       on a 3-slot fabric with the port's rate raised (finding R3)
     - the VOQ passes 1000 cells, drains, and its counts settle to the
       allowance
   * - ``crd_dis_skew``
     - link 3 at 4 slots and every other link at 40; each core sends a
       40-cell packet to every port of OM x + 3 three times (finding R4)
     - discharge slots of shift 3; copies on the slow links ignored; no cell
       without a credit; the model exact
   * - ``crd_fill``
     - core 4 fills 400 cells of ingress buffer toward OM 6 while OM 6
       grants at a sixteenth of line rate, then the rate returns
     - packets refused at admission with grants in flight; every admitted
       packet delivered; no credit lost or duplicated
   * - ``crd_lost_grant``
     - A(c) = 0; core 1 sends to OM 6 while every cell from core 6 to core 1
       is dropped for 300 slots (case S1, with every link awake)
     - ``CRD_WAKE`` of OM 6 at core 1 above 0; the blocked VOQs drain
   * - ``crd_td_free``
     - trans-diagonal 0.3 with W = 48, A(c) = 14 and ``EGR_RATE`` 65535, so
       credits do not bind
     - delivered at least 99% of offered; mean first-stage delay within 10%
       of the model without credit rules
   * - ``crd_lend_stall``, ``crd_lend_stall_small``
     - A(c) = 0 from the first slot start and ``EGR_PORT_CAP`` 200 (100 on
       the 512-cell buffer); ports 0 to 2 of OM 0 hold ``tready`` low for
       1,000 slots while each other core offers, with probability 0.06 in
       each slot, a packet of 1 to 9,600 bytes and random class for one of
       them; then every port is ready and nothing more is offered
     - every byte sent to the three ports delivered after the release and
       every packet delivered; zero ``RSQ_NO_BUFFER``, ``EBM_DROP_GAP`` and
       ``EBM_DROP_TIMEOUT`` at OM 0; ``ECS_NO_SPACE`` of the three ports
       unchanged over 200 slots at rest, where no flow has room
   * - ``crd_nobuf_stall``
     - A(c) = 0 from the first slot start, ``EGR_PORT_CAP`` 1024; seven
       ports of OM 3 hold ``tready`` low while each other core offers a
       packet of 1 to 240 bytes for a random port and class of OM 3 in every
       slot for 1,300 slots; then every port is ready
     - ``RSQ_NO_BUFFER`` of OM 3, summed over the sources, 0 at the end of
       the stall; every packet delivered
   * - ``crd_lost_tail``
     - A(c) = 0 from the first slot start, ``EGR_PORT_CAP`` 64; the
       fabric-element model drops every one of 64 one-cell packets of flow
       (2, port 1, class 2) to OM 5 whole; core 2 then sends a cell for port
       4 of OM 5, and core 6 a 1,000-byte packet for port 1
     - ``RSQ_LOST`` of source 2 at OM 5 is 64; port 1 grants again and
       delivers the packet of core 6
   * - ``crd_lost_64``
     - as ``crd_lost_tail`` with ``EGR_PORT_CAP`` 96, but the flow itself
       sends a packet after its 64 lost cells, so its next cell shows no
       flow_seq gap; port 1 then holds ``tready`` low while core 6 offers
       192 one-cell packets for it, and is ready again after 600 slots
     - the flow's packet delivered and ``RSQ_LOST`` 64; 96 to 99 cells
       reach the stalled port, its cap and the three that its master may
       read ahead, because nothing else is stored or in flight for it; every
       packet of core 6 delivered
   * - ``crd_lost_tail_allow``, ``crd_lost_tail_allow_small``
     - as ``crd_lost_tail`` with ``CRD_ALLOW`` at its reset value and
       ``EGR_PORT_CAP`` 64 above the 8 sum(A(c)) cells that the allowances of
       the port's 32 flows hold (192, or 64 on the 512-cell buffer); then
       port 1 holds ``tready`` low while core 6 offers twice the cap in
       one-cell packets of every class, and is ready again after 600 slots
     - ``RSQ_LOST`` 64 and the packet of core 6 delivered; the cap less the
       7 sum(A(c)) cells that the allowances of the other cores hold in
       flight reaches the stalled port, because the skipped cells no longer
       count against the port, and up to four cells more (80 to 84, or 64 to
       68), which are the three cells that its master reads ahead of the
       stalled beat and the cell of that beat (a beat of a one-cell packet
       never carries two cells)
   * - ``crd_lost_owner``, ``crd_lost_owner_small``
     - reset allowance, port 1 of OM 5 stalled with ``EGR_RATE`` 520; 40-cell
       packets of flows (2, 1, 2) and (6, 1, 1) until a cell of each has
       arrived, then ``EGR_PORT_CAP`` 8 sum(A(c)) + 1 at OM 5, so port 1
       grants only loans and flow (2, 1, 2), the lower index, owns them;
       every later cell of that flow is dropped whole, and core 2 then sends
       a cell for port 4
     - the owner lent at least one grant and the other flow none while its
       cells are lost; ``RSQ_LOST`` of source 2 equals the cells dropped;
       the packet of core 6 has every cell at OM 5 within 1,500 slots,
       while port 1 is still stalled, on loans after source 2 settles
   * - ``crd_lost_crc``, ``crd_lost_crc_small``
     - reset configuration; port 6 of OM 3 holds ``tready`` low for 600
       slots while each other core offers, with probability 0.03 in each
       slot, a packet of 1 to 2,400 bytes and random class for it; in slot
       80 of the stall the next three DATA cells on each of RX links 1 to 7
       of OM 3 fail their CRC; offers go on for 300 slots after the release,
       and after the drain the other cores offer 16 more packets for the port
     - every corruption made and no link down; every packet delivered once
       or counted lost (section 2); ``ECS_GRANTS`` of the port rises and all
       16 later packets are delivered
   * - ``crd_lost_64_allow``
     - as ``crd_lost_64`` with ``CRD_ALLOW`` at its reset value and
       ``EGR_PORT_CAP`` 64 above the allowances of the port's 32 flows
       (192); 200 slots after the flow's packet is delivered, port 1 holds
       ``tready`` low while core 6 offers twice the cap in one-cell packets
       of every class, and is ready again after 600 slots
     - the flow's packet delivered and ``RSQ_LOST`` 64; at least one report
       of VOQ (5, 1, 2) heard by OM 5 after the skip; ``ECS_GRANTS`` of
       port 1 rises by the cap less 8 sum(A(c)), and up to four more for the
       cells that the master has read (64 to 68), and the cap less
       7 sum(A(c)) cells reach the stalled port, and up to four more (80 to
       84), because the report took the 64 cells off the port
   * - ``crd_lost_busy_pair``
     - reset allowance and ``EGR_PORT_CAP`` as ``crd_lost_64_allow``; core 2
       queues five 4,800-byte packets of class 3 on each channel for ports 0
       and 2 to 7 of OM 5, then 64 one-cell packets of flow (2, 1, 2), which
       the fabric-element model drops whole; after the drain the pair is
       idle for 200 slots, then port 1 is filled as in ``crd_lost_64_allow``
     - core 2 sends DATA to OM 5 in at least 95% of the 150 slots after the
       drop, and ``RSQ_LOST`` of source 2 is 64 at their end; at least one
       report of VOQ (5, 1, 2) heard on the idle pair; the same
       ``ECS_GRANTS`` and arrival figures as ``crd_lost_64_allow``
   * - ``crd_lost_end``, ``crd_lost_end_small``
     - A(c) = 0 from the first slot start, ``EGR_PORT_CAP`` 64 and
       ``LOSS_TIMEOUT`` 20 at OM 5; core 2 delivers one packet to port 4 of
       OM 5, then sends 64 one-cell packets of flow (2, 1, 2), which the
       fabric-element model drops whole and which are its last DATA cells
       toward OM 5; core 6 then offers a one-cell packet for port 1
     - ``CRD_FREE`` of OM 5 at its idle value (N) before the loss;
       ``RSQ_LOST`` of source 2 is 64 within ``LOSS_TIMEOUT`` + 10 slots of
       the last lost cell (interface sections 7.1 and 14.6: the skip comes
       ``LOSS_TIMEOUT`` slot starts after the first report whose P lies
       beyond the lost cells, and the bound adds the next slot's IDLE cell,
       the RX pipeline, the skip in phase 2 and its count); ``CRD_FREE`` at
       its idle value 4 slots later; port 1 makes an ordinary grant and
       delivers the packet of core 6 within 1,500 slots; ``ECS_NO_SPACE`` of
       port 1 unchanged over 200 slots at rest, and ``CRD_FREE`` at its idle
       value again; every packet delivered once or counted lost and the
       credit counts conserved at the end; no grant of port 1 lent after the
       loss, because its ordinary grants fit once the lost cells are released
   * - ``crd_lost_end_allow``, ``crd_lost_end_allow_small``
     - as ``crd_lost_end`` with a standing allowance, the reset one on the
       4,096-cell build and A = 2 for class 2 alone on the 512-cell build,
       where a larger sum would leave the pool unsound (interface section
       14.11); ``EGR_PORT_CAP`` is the 8 sum(A(c)) cells of the port's 32
       flows plus the lost cells, which are 64, or 48 on the 512-cell build
       because its pool holds no more ordinary cells for one port beside the
       allowances; core 6 offers a packet of A(2) + 1 cells
     - as ``crd_lost_end``, with N less the 64 sum(A(c)) cells that the
       allowances of the 256 idle flows toward OM 5 hold as the idle value
       of ``CRD_FREE``; the check that no grant is lent is the one that
       shows the charge of port 1, because a loan of its held-back packet
       can carry the packet of core 6 while the lost cells stay charged
   * - ``crd_lost_end_first``, ``crd_lost_end_first_small``
     - as ``crd_lost_end``, but core 2 sends OM 5 no DATA cell after the
       chassis reset before the 64 lost cells, so that they are the whole
       of its first stream; after the checks core 2 sends a cell for port 4
     - as ``crd_lost_end``: ``RSQ_LOST`` of source 2 is 64 within
       ``LOSS_TIMEOUT`` + 10 slots of the last lost cell, ``CRD_FREE`` at N
       4 slots later, and the packet of core 6 delivered on an ordinary
       grant within 1,500 slots; after the cell of core 2 every packet
       delivered once or counted lost and the credit counts conserved
   * - ``crd_lost_end_restart``, ``crd_lost_end_restart_small``
     - as ``crd_lost_end_first``, but core 2 first delivers one packet to
       port 4 of OM 5, and is then reset alone with ``CRD_ALLOW`` 0 applied
       at its first slot; the 64 lost cells follow the quiet periods
     - as ``crd_lost_end_first``, with the checks of interface section 15.5
       for a lone reset at the end
   * - ``crd_lost_end_open``, ``crd_lost_end_open_small``
     - A(c) = 0 from the first slot start, ``EGR_PORT_CAP`` 64,
       ``LOSS_TIMEOUT`` 20 and ``REASM_TIMEOUT`` 200 at OM 5; cores 2 and 6
       each send one 9,600-byte packet for port 1 (flows (2, 1, 2) and
       (6, 1, 1)), and the fabric-element model drops the eop cell of the
       first and the last three cells of the second, as the last DATA cells
       of each core toward OM 5; core 3 then offers a packet of 1 to 5 cells
       for port 1; after the checks cores 2 and 6 send a cell for port 4
     - ``RSQ_LOST`` of each source equals its lost cells within
       ``LOSS_TIMEOUT`` + 10 slots of its last lost cell; ``EBM_DROP_TIMEOUT``
       of port 1 up by 2, no earlier than ``REASM_TIMEOUT`` - 64 slots after
       the earlier of the two packets' last stored cells and no later than
       ``REASM_TIMEOUT`` + 64 + 10 slots after the second skip (interface
       section 7.2); ``CRD_FREE`` at N within 64 slots; the packet of core 3
       delivered within 1,500 slots; at rest as ``crd_lost_end``
   * - ``rpt_restart_flush``, ``rpt_restart_flush_small``
     - links at 8 slots and ``LOSS_TIMEOUT`` 255; pair 2 to 5 near the
       pair_seq wrap, then 110 lost cells of flow (2, 1, 2) alternating with
       110 present cells in the window; RX link 3 of core 5 down for 8
       slots, then packets of flow (2, 1, 2) after core 2 hears RESTART and
       port 1 filled as in ``crd_lost_64_allow``
     - every packet offered after the restart delivered; the cells reaching
       the stalled port within the cap less the other cores' allowances and
       four more
   * - ``rpt_busy_voq``, ``rpt_busy_voq_small``
     - ``CRD_WINDOW`` 2; VOQ (2, 5, 2, 0) keeps a backlog while port 1 of OM
       5 is stalled and pre-filled, then 24 cells of flow (2, 1, 3) are lost
     - port 1 reaches its level within 200 slots of the skip
   * - ``rpt_owner_64``
     - 64 one-cell packets of flow (2, 1, 2) lost, then the set-up of
       ``crd_lost_owner``
     - the owner's 40-cell packet completes at the stalled port
   * - ``rpt_settle_same`` (512-cell build)
     - eight trials, each losing an 8-cell packet of flow (2, 1, 0) and then
       a 16-cell packet of flow (2, 2, 3), timed from the reports seen at
       core 2's TX port so that the held report names VOQ (5, 1, 0) when
       source 2 settles; then port 1 filled at a cap of 64
     - at least one trial holds the report at the settle; the cells reaching
       the stalled port within the cap and four more
   * - ``egr_short_rate``
     - the seven other cores offer 64-byte packets for port 5 of OM 4,
       1.60 a slot in all, random source, channel and class, for 2,000
       slots; the port is always ready
     - the port delivers at least 1.55 packets a slot over slots 800 to
       2,000 of the offer, which is the 148.8 Mpps of 100 GbE (84 bytes a
       packet with preamble and gap) at a 10.417 ns slot
   * - ``egr_prio_mix``
     - the seven other cores offer 0.2 packets a slot for port 2 of OM 4
       for 3,000 slots, random class, source and channel, 60% of 1 to 64
       bytes, 25% of 65 to 1,500 and 15% of 1,501 to 9,600; the port's
       ``tready`` is drawn each cycle at a rate redrawn every 100 slots from
       30% to 100%
     - every packet delivered whole, in flow order, and no packet started
       while a packet of a lower class number was complete at the earliest
       cycle of the choice (master reference below)
   * - ``egr_tready_edge``
     - as ``egr_prio_mix`` at 1.2 packets a slot for 1,500 slots, 50% of 1
       to 64 bytes, 40% of 65 to 192 and 10% of 193 to 2,000; ``tready``
       is set between edges from the beat on the bus, in modes of 64 cycles:
       random, toggling every cycle, and raised under a refused last beat
       and dropped under the beat after a last beat or before one
     - ``tvalid`` held and every field stable until the handshake,
       ``tkeep`` all ones before the last beat and exactly the packet's
       remaining bytes on it, ``tlast`` on the packet's last beat, and at
       least 50 cycles each in which ``tready`` falls or rises under a last
       beat and under a single-beat packet
   * - ``egr_short_all``
     - the seven other cores offer 64-byte packets for each of the eight
       ports of OM 4, 1.55 a slot per port, random source, channel and
       class, for 2,000 slots; every port always ready
     - every port delivers at least 1.55 packets a slot over slots 800 to
       2,000, less eight packets for latency jitter at the window ends;
       every packet delivered after the offer

The master reference of ``egr_prio_mix`` and ``egr_tready_edge`` watches the
RX links of OM 4 and takes a packet of the port as complete no earlier than
the cycle in which every cell of its source up to its eop cell, in pair_seq
order, has arrived, and surely 48 cycles later. A packet that starts must be
the oldest complete packet of its flow. The master chooses it in the cycle
after the read of the previous packet's last cell (interface section 7.3),
which it makes at most three cells ahead of the beats it sends, so the
choice comes no earlier than the handshake of the last beat of the cell five
before that last cell, or the packet's own completion if that is later. A
packet of a lower class number that was surely complete by then and leaves
later is counted as an inversion.

The trans-diagonal target is measured with the same provisioning by
``make measure MEASURE_RUNS="transdiag_free:0.3 transdiag_free:0.6
transdiag_free:0.9"``, which runs the measurement of section 5 and adds the
comparison with the model without credit rules. Every measurement run of
the full build also reads ``LNK_CTRL_TX`` of the 64 links at the end of the
warm-up and at the end of the measured slots, prints the difference of each
link and their sum, and requires the sum to be zero above load 0.3 (section
10.5). Link sleep is on in the uniform, bursty and trans-diagonal runs and
off in the ``transdiag_free`` runs, and ``+link_sleep`` overrides both.

8 Model sweep
=============

``make sweep`` runs the model over the documents' experiment: C(8,8,8),
uniform, bursty (bursts of ten packets) and trans-diagonal traffic of
240-byte packets with a random class, loads 0.05 to 1 in steps of 0.05, 15,000
warm-up and 35,000 measured slots. It prints three tables: the core's
normalisation with discharge, and the documents' normalisation (one cell per
slot per port, no speedup) with static dispatch only and with discharge.
Discharge runs use the reset values of the discharge registers over a fabric
with 40 slots on every link. It then prints the documents' figures beside the
model's, with a verdict for each, and the model's trans-diagonal target
points. The run recorded here took 556 s of processor time (30 minutes on a
loaded machine) and is the model alone, outside CI.

The delays of that run are given in the table below, in the documents'
normalisation except for the last column. A saturated point (under 99% of its
offered load delivered) shows its throughput instead, because its delay
depends on the run length.

.. list-table:: Model sweep, mean first-stage delay in slots (make sweep)
   :header-rows: 1
   :widths: 8 11 11 11 11 12 12 12 12

   * - Load
     - Uniform SD
     - Uniform discharge
     - Bursty SD
     - Bursty discharge
     - Trans-diagonal SD
     - Trans-diagonal discharge
     - Discharge share
     - Core, trans-diagonal
   * - 0.05
     - 7.0
     - 7.0
     - 7.5
     - 7.5
     - 7.1
     - 7.1
     - 0.000
     - 7.0
   * - 0.10
     - 7.0
     - 7.0
     - 8.0
     - 8.0
     - 7.2
     - 7.2
     - 0.000
     - 7.1
   * - 0.15
     - 7.1
     - 7.1
     - 8.4
     - 8.4
     - 7.5
     - 7.5
     - 0.000
     - 7.1
   * - 0.20
     - 7.1
     - 7.1
     - 9.1
     - 9.1
     - 8.9
     - 8.9
     - 0.000
     - 7.2
   * - 0.25
     - 7.1
     - 7.1
     - 9.7
     - 9.7
     - sat., 0.236
     - 22.5
     - 0.025
     - 7.4
   * - 0.30
     - 7.2
     - 7.2
     - 10.5
     - 10.5
     - sat., 0.258
     - 84.8
     - 0.066
     - 7.6
   * - 0.35
     - 7.2
     - 7.2
     - 11.4
     - 11.4
     - sat., 0.281
     - 69.7
     - 0.111
     - 8.3
   * - 0.40
     - 7.3
     - 7.3
     - 12.4
     - 12.4
     - sat., 0.303
     - 67.8
     - 0.156
     - 11.9
   * - 0.45
     - 7.4
     - 7.4
     - 13.7
     - 13.7
     - sat., 0.325
     - 65.0
     - 0.199
     - 19.4
   * - 0.50
     - 7.4
     - 7.4
     - 15.3
     - 15.3
     - sat., 0.348
     - 56.0
     - 0.244
     - 52.3
   * - 0.55
     - 7.5
     - 7.5
     - 16.9
     - 16.9
     - sat., 0.370
     - 91.7
     - 0.289
     - 86.0
   * - 0.60
     - 7.7
     - 7.7
     - 19.2
     - 19.2
     - sat., 0.392
     - 95.0
     - 0.333
     - 79.9
   * - 0.65
     - 7.8
     - 7.8
     - 22.3
     - 22.3
     - sat., 0.414
     - sat., 0.623
     - 0.333
     - 67.9
   * - 0.70
     - 8.0
     - 8.0
     - 26.2
     - 26.3
     - sat., 0.436
     - sat., 0.645
     - 0.333
     - 70.2
   * - 0.75
     - 8.3
     - 8.3
     - 31.8
     - 32.1
     - sat., 0.459
     - sat., 0.667
     - 0.333
     - 67.2
   * - 0.80
     - 8.7
     - 8.7
     - 40.1
     - 42.6
     - sat., 0.480
     - sat., 0.689
     - 0.333
     - 69.3
   * - 0.85
     - 9.5
     - 9.5
     - 54.1
     - 90.9
     - sat., 0.503
     - sat., 0.711
     - 0.333
     - 60.3
   * - 0.90
     - 10.9
     - 10.9
     - 80.6
     - 338.5
     - sat., 0.525
     - sat., 0.733
     - 0.333
     - 55.3
   * - 0.95
     - 15.3
     - sat., 0.916
     - 158.0
     - sat., 0.920
     - sat., 0.547
     - sat., 0.756
     - 0.333
     - 66.2
   * - 1.00
     - 135.3
     - sat., 0.922
     - 517.1
     - sat., 0.918
     - sat., 0.570
     - sat., 0.778
     - 0.333
     - 83.7

The table below sets the figures of Kleban and Weclewski, *Planowanie
przeplywu pakietow w polach Closa typu MSM z wykorzystaniem stalych schematow
polaczen*, section 4, beside the model's, in the documents' normalisation.

.. list-table:: Model beside the documents (make sweep)
   :header-rows: 1
   :widths: 34 22 28 16

   * - Figure
     - Documents
     - Model
     - Verdict
   * - uniform throughput, SD and SD-BLM (fig. 4)
     - 100%
     - SD 99.8% at 1.0; discharge 96.4% at 0.95 and 92.2% at 1.0
     - disagrees
   * - uniform, SD-BLM works as SD below 0.9 (text)
     - rare discharge
     - no discharge slot and the SD delay at 17 of 17 loads
     - agrees
   * - bursty delay above uniform (fig. 7)
     - every load
     - 40 of 40 points
     - agrees
   * - trans-diagonal SD delay at 0.25 (fig. 10)
     - above 1000 slots
     - saturated, 1127 slots
     - agrees
   * - trans-diagonal SD throughput (fig. 10)
     - below 100%
     - saturated from 0.25
     - agrees
   * - trans-diagonal SD-BLM above 0.3 (fig. 10)
     - near 50 slots
     - 56 to 95 slots up to 0.6, saturated from 0.65
     - disagrees
   * - trans-diagonal SD-BLM throughput (fig. 10, a bounded delay up to
       load 1)
     - 100%
     - 77.8% at 1.0
     - disagrees

The sweep counts 103 agreements and 11 disagreements, each a load point of
the three rows marked above. They follow from the specified design and not
from the model.

* Trans-diagonal traffic above 0.6 in the documents' normalisation needs
  shift 0 in more than a third of the slots, and ``ARB_SPACING`` (at least 2)
  allows one shift at most one slot in three, so the model saturates with a
  discharge share of 0.333 at every load from 0.65 (eight points, and the
  throughput point at 1.0).
* Uniform traffic at 0.95 and 1.0 in the documents' normalisation keeps every
  shift full. The engine then orders one slot in two (share 0.500), the most
  that the first-copy rule of interface section 12.2 allows with every shift
  full, where it ordered three slots in four before that rule. Rows seen
  across a 40-slot fabric and orders 64 slots ahead leave part of each
  discharge slot as IDLE fill, so the throughput falls short of the offered
  load (two points). In the core's normalisation the links' speedup keeps
  the rows off and no discharge slot is ordered at any uniform load.

Bursty traffic with discharge also saturates at 0.95 and 1.0 in the
documents' normalisation (0.920 and 0.918 delivered), for the same reason as
uniform traffic. The documents give no bursty throughput, so these points are
not counted.

The first-copy rule leaves one full shift its slot in three, because with
L = 64 (and L = 16) the slot t + 2 of an order for t + L falls between that
shift's discharge slots. The chassis targets are met in the model:
trans-diagonal traffic of 64 to 1500-byte packets in the core's
normalisation delivers 100.0%, 99.7% and 100.0% of the offered load at 0.3,
0.6 and 0.9, with mean first-stage delays of 13.4, 63.2 and 126.4 slots and
discharge shares of 0.004, 0.135 and 0.299 (``make sweep``). Without the
first-copy rule the model gave 13.4, 63.3 and 124.0 slots at the same
points.

9 Mutants
=========

A mutant is a one-line fault placed in a copy of the RTL. Each row of
``dv/mutants/table.tsv`` holds the file, the line, the old and new text and
the unit test that must fail on it. ``make mutants`` applies every row to its
own copy of the tree, rebuilds the unit testbench and runs that test.

9.1 Drawing rows
----------------

``dv/scripts/mutants.py draw`` takes the lines of logic in the given files,
outside comments, declarations and assertion blocks, and sorts them by the
first operator of the list below that they hold. Half of the rows are drawn
from control lines and half from data lines, with ``shuf`` fed by a byte
stream fixed by the seed, so a draw can be repeated. A draw with ``--since``
takes only lines changed after the given commit. Every draw is recorded in
``dv/mutants/draws.tsv``, and the rows are committed before their first run.

The operators and their replacements are listed below. The first one found
on the line is replaced once.

.. list-table:: Mutation operators
   :header-rows: 1
   :widths: 30 30 40

   * - Operator
     - Replaced by
     - Kind
   * - ``==``, ``!=``
     - ``!=``, ``==``
     - control
   * - ``&&``, ``||``
     - ``||``, ``&&``
     - control
   * - ``>=``, ``>``, ``<``
     - ``>``, ``>=``, ``<=``
     - control
   * - ``1'b1``, ``1'b0``
     - ``1'b0``, ``1'b1``
     - control
   * - ``+``, ``-``
     - ``-``, ``+``
     - data
   * - ``&``, ``|``, ``^``
     - ``|``, ``&``, ``&``
     - data

A row leaves the table only when its line is gone or it no longer builds,
and the reason is kept in the table's notes. A later draw only adds rows and
never reuses an id. Rows follow their old text when lines move.

9.2 Outcomes
------------

Every row must end in one of the first three outcomes below, or the run
fails. The unit tests stop themselves at their own cycle watchdog, and a
mutant that trips it is killed. A row whose test runs past ten times the
unmutated test time plus two minutes is stopped and counted as a time-out,
which fails the run.

.. list-table:: Row outcomes
   :header-rows: 1
   :widths: 20 15 65

   * - Outcome
     - Run
     - Meaning
   * - killed
     - passes
     - the unit test reports a failed check, an assertion or its watchdog
   * - equivalent
     - passes
     - eqy proves the mutated module equivalent on every run
       (``dv/mutants/equivalent.tsv``)
   * - waived
     - passes
     - the test passes and the row is waived with a reason
       (``dv/mutants/waivers.tsv``, two rows at most)
   * - SURVIVED
     - fails
     - the test passes on the mutant
   * - time-out, crash
     - fails
     - the test neither passed nor failed
   * - no build, line gone
     - fails
     - the row cannot run until it leaves the table
   * - not proved, error
     - fails
     - eqy did not pass, or a tool or unit build was missing

The eqy proof compares the module that holds the line, with every other
module of the unit as the same black box in both designs. Signals named in
``equivalent.tsv`` are not matched between the designs. Their registers
start from their reset values, and the partitions that hold them are proved
from there by PDR. Note that M31 needs this, because it changes only a reset
value that no output can see before the first slot start reloads it.

9.3 Run time
------------

Unit testbenches are built with one object file per generated C++ file. A
row copies its unit build, with the precompiled headers linked rather than
copied, verilates the mutated tree on one thread and gives every generated
file that came out unchanged its old time stamp. Make then recompiles only
the files that the mutant changed, often one to ten, and relinks. A row
builds those files at ``-O0`` with the slow files' precompiled header
(``ALL_SLOW`` in ``dv/scripts/big_files.mk``), because its test stops at the
first failed check and runs little of their code. All rows share one make
jobserver of ``JOBS`` slots. Under ``make ci`` that is the job pool of the
calling make, and the slot that make gave the script counts as one more.
Waiting rows take free slots in a fixed order, with the units of the most
generated code first, so that the egress buffer rows, which recompile their
whole unit, do not end the run. The eqy proofs start first and take up to
four free slots each, but never more than half of them together. The C++
compiler runs through
ccache when it is installed. On a fresh clone it serves only the runtime
library of Verilator, which every build compiles with the same flags, so
each unit build after the first takes three objects from the cache.

A changed class header makes a row recompile every file of its unit. The
egress buffer unit is therefore verilated with ``-fno-dfg``, because the DFG
pass adds and drops class members for a one-line change there. The table
below gives the generated files that each egress buffer row changes, from
Verilator runs of the unit on commit ``aef6bc7``.

.. list-table:: Generated files changed by the egress buffer rows
   :header-rows: 1
   :widths: 16 42 42

   * - Row
     - With DFG (157 files)
     - With ``-fno-dfg`` (159 files)
   * - M23
     - 2
     - 1
   * - M24
     - 16, class header changed
     - 5
   * - M25
     - 11, class header changed
     - 12, class header changed
   * - M26
     - 22, two class headers changed
     - 22, two class headers changed
   * - M27
     - 2
     - 2

M25 turns an increment into a constant, so Verilator removes its variable,
and M26 changes the headers of the testbench class and of the master's
class. No option was found that keeps their class headers. The unit is
verilated with ``--output-split 60000``, three times the default file size,
because every generated file loads an 80 MB precompiled header, so the
unit build and these two rows compile 65 files rather than 151.

The test sequence of a unit testbench is built like the chassis sequence,
at the level of the slow files (``-O0``) and with their precompiled header
(``dv/scripts/big_files.mk``), in the units listed in ``SEQ_UNITS`` of the
Makefile. It is selected as every generated file that holds code of an
initial block's coroutine. The table below gives the share of the
sequence in each unit's generated code and the unit test's processor time,
built as on commit ``aef6bc7``, which decided the list.

.. list-table:: Test sequence share of the unit builds
   :header-rows: 1
   :widths: 20 30 25 25

   * - Unit
     - Sequence of all C++
     - Sequence files
     - Test
   * - ebm
     - 79 of 89 MB
     - 113 of 145
     - 2.7 s
   * - dispatch
     - 48 of 58 MB
     - 37 of 63
     - 6.2 s
   * - regs
     - 7.0 of 10.6 MB
     - 11 of 23
     - 0.2 s
   * - ecs
     - 9.4 of 14.6 MB
     - 4 of 20
     - 19 s
   * - reseq
     - 5.3 of 17.5 MB
     - 11 of 38
     - 6.9 s
   * - credit
     - 4.0 of 4.8 MB
     - 1 of 9
     - 2.5 s
   * - other units
     - under 3 MB each
     - 1 to 5
     - 0.2 to 7.6 s

``.ci/run`` runs ``make ci``. The chassis build starts first, in a make of
its own with lint and elaboration beside it, and the other builds wait for
it. Make queues a job that finds no free slot behind every job that became
ready before it, so without that wait the chassis tests, the longest chain,
would start only after the last unit build. A failed chassis build leaves
no binary, so the chassis tests fail and every other step still runs. The
small chassis build, the unit builds, the
chassis and unit tests and the mutant rows then share one job pool, so a
core is idle only when no step has work ready. The mutant script does not
wait for the unit tests. Where ``make test`` has not yet logged a pass of a
unit's test, the script runs the unmutated test itself (4 s of processor
time for the arbiter unit), so a failed unit test stops only that unit's
rows.

9.3.1 Processor time of each step
.................................

The table below gives the processor time (user and system) of each CI step
in a two-core ``.ci/run`` of commit ``49d9aec`` on a clean clone, pinned to
two cores with ``taskset -c 0,1``, while the other six cores carried other
builds and a synthesis. The run took 4,323 s (72 min 3 s) and 7,121 s of
processor time, so even without idle cores it could not have finished in
less than 59 min 21 s.

.. list-table:: Processor time of the CI steps, two-core run of 49d9aec
   :header-rows: 1
   :widths: 40 20 40

   * - Step
     - Processor time
     - Make target
   * - chassis tests (48, kind ``chassis``)
     - 2,176 s
     - ``make test_chassis``
   * - mutant rows (41, two of them eqy proofs)
     - 2,145 s
     - ``make mutants``
   * - chassis build
     - 617 s
     - ``make chassis``
   * - small chassis build
     - 387 s
     - ``make chassis_small``
   * - unit builds, 14 units and the model self-test
     - 1,496 s (ebm 364, dispatch 200, link 176, clkgate 140, arbiter 107,
       ecs 97, regs 78, reseq 75, ibm 58, ingress 42, credit 34, model 32,
       segmenter 15, restart 13, link_pm 4)
     - ``make unit``
   * - elaboration
     - 143 s
     - ``make elab``
   * - small chassis tests (4)
     - 122 s
     - ``make test_small``
   * - unit tests and model self-test
     - 65 s
     - ``make test_unit``
   * - lint
     - 28 s
     - ``make lint``

The two cores were idle for 1,525 s of the 8,646 s available. The time
stamps of the step and test logs show two faults of the schedule. The
chassis build ended after 14 min 40 s, but the chassis tests, the longest
chain, started 11 min 54 s later, because make had queued every unit build
ahead of them. The mutant rows took free slots in no fixed order, so the
egress buffer rows M23 to M26 and the proof of M31 waited 18 to 30 min for a
slot and ran last, and for the final 6 min 23 s only mutant rows were left.
The wait of the unit builds for the chassis build and the fixed order of
the rows (section 9.3) change both. How much idle time they save, and where
the rest of it went, was not measured.

The changes to the build levels were measured step by step with
``taskset -c 2-7`` on the same machine, at a load average of 25 to 40, with
an empty private compiler cache and ``JOBS=2``. Before and after were taken
the same way, except where a figure names the two-core run, so those pairs
compare, but they are higher than the figures of the two-core run above.
The table below gives them.

.. list-table:: Measured effect of each change
   :header-rows: 1
   :widths: 34 22 22 22

   * - Change and step
     - Before
     - After
     - Result
   * - core of the chassis build at ``-O1``, gcc on the core
     - 281 s
     - 211 s
     - ``chassis_latency``, ``chassis_dis_td30``, ``chassis_rst_quiet``
       and ``chassis_pwr_banks`` give the counts of the two-core run
   * - ``chassis_latency`` and ``chassis_dis_td30`` on the core at ``-O1``
     - 34.5 and 36.2 s
     - 34.7 and 35.3 s
     - same counts as the two-core run
   * - core of the small chassis build at ``-O1``, gcc on the core
     - 276 s
     - 206 s
     - see the next row
   * - the 4 small chassis tests on the core at ``-O1``
     - 144.8 s
     - 145.8 s
     - same counts as the two-core run
   * - mutant rows at ``-O0``, M14 and M18
     - 112 and 136 s
     - 100 and 119 s
     - both killed by the same check
   * - egress buffer unit in files of 60,000 statements, unit build
     - 487 s
     - 382 s
     - ``unit_ebm`` gives the same counts, in 16.6 and 17.7 s
   * - the same, mutant rows M23, M24 and M27
     - 88, 50 and 90 s
     - 85, 70 and 53 s
     - all killed by the same checks
   * - the same, mutant rows M25 and M26
     - 347 and 366 s in the two-core run
     - 585 s for both together
     - both killed by the same checks as in the two-core run
   * - rows in rank order, M15, M28, M29 and M46
     - 44, 13, 11 and 15 s in the two-core run
     - 45, 16, 25 and 24 s
     - all killed, as in the two-core run

Candidates that were measured and not kept are listed below.

.. list-table:: Candidates not kept
   :header-rows: 1
   :widths: 34 66

   * - Candidate
     - Finding
   * - whole unit build at ``-O0``
     - The link unit build fell from 220 to 170 s, but ``unit_link`` rose
       from 10 to 71 s, and every unmutated run and surviving row pays that.
   * - chassis core without ``-fPIC``
     - gcc took 270 s against 281 s, but ``chassis_uniform`` ran 33.2 s
       against 31.2 s.
   * - testbench functions not inlined (``-fno-inline-funcs``)
     - Verilator rejects the egress buffer testbench (``IMPURE``), because
       its tasks write module variables.
   * - one Verilator output for both chassis builds, or a plusarg
     - Not possible without a change to the design. ``EbufCells`` is a
       parameter of the core that sizes the egress buffer RAMs, so the two
       cores are different code.
   * - ccache in depend mode
     - Within the noise of the measurement on eight link unit files.
   * - chassis build in files of 60,000 statements
     - gcc took 214 s on the core at ``-O1``, against 211 s.

The hot files of the core were located with ``perf`` on ``chassis_latency``.
The core takes 81% of the run time and the testbench 13%, and the time is
spread over all but about 10% of the core's generated code, so no class of
core files can be built at a lower level than the rest.

From the two-core run and the pairs above, the changes take about 70 s off
each chassis build, about 100 s off the egress buffer unit build and about
10% off the mutant rows that recompile many files, and add about 1% to the
chassis tests. That gives about 6,750 s of processor time, or at least
56 min on two cores. A two-core ``.ci/run`` on
a clean clone with these changes has not been run here, so a run under an
hour is estimated and not shown. The remaining costs are the chassis tests,
mostly the core, the two chassis builds, the unit builds and the rows of the
link and egress buffer units (``doc/known_issues.rst`` section 5).

9.4 Results
-----------

The table below gives the outcome of every row, with the check that caught
it. In the last full run (``.ci/run`` on a clean clone) 36 rows were killed,
2 were proved equivalent and 2 were waived, and the line of M01 was reported
gone. Rows whose lines are gone left the table: M16, M20 and M30 earlier, M19
and M21 when the resequencer's release selection was pipelined, and M01 when
the packet-end arbiter gained its arrival-order hold.

.. list-table:: Mutant results
   :header-rows: 1
   :widths: 8 11 33 10 12 26

   * - Row
     - Unit
     - Line
     - Kind
     - Outcome
     - Caught by
   * - M01
     - ingress
     - ``mqv_host_ingress.sv:140``
     - control
     - line gone
     - killed before the end arbiter gained the arrival-order hold; the row left the table
   * - M02
     - ingress
     - ``mqv_ing_admit.sv:70``
     - control
     - killed
     - ``unit_ingress``, failed check
   * - M03
     - ingress
     - ``mqv_segmenter.sv:187``
     - data
     - killed
     - ``unit_segmenter``, failed check
   * - M04
     - ingress
     - ``mqv_segmenter.sv:259``
     - data
     - killed
     - ``unit_segmenter``, 1 failed check
   * - M05
     - ibm
     - ``mqv_ibm.sv:277``
     - control
     - waived
     - waived, see known issues
   * - M06
     - ibm
     - ``mqv_ibm_deq.sv:228``
     - control
     - killed
     - ``unit_ibm``, assertion ``a_tx_one_bank``
   * - M07
     - ibm
     - ``mqv_ibm_free.sv:51``
     - control
     - killed
     - ``unit_ibm``, 7 failed checks
   * - M08
     - ibm
     - ``mqv_ibm.sv:385``
     - data
     - killed
     - ``unit_ibm``, failed check
   * - M09
     - ibm
     - ``mqv_ibm_deq.sv:184``
     - data
     - killed
     - ``unit_ibm``, assertion ``a_issue_held``
   * - M10
     - dispatch
     - ``mqv_dispatch.sv:95``
     - control
     - killed
     - ``unit_dispatch``, assertion ``a_one_pick_per_slot``
   * - M11
     - dispatch
     - ``mqv_dispatch_group.sv:299``
     - control
     - equivalent
     - eqy proof
   * - M12
     - dispatch
     - ``mqv_dispatch_group.sv:171``
     - data
     - killed
     - ``unit_dispatch``, failed check
   * - M13
     - dispatch
     - ``mqv_dispatch_group.sv:248``
     - data
     - killed
     - ``unit_dispatch``, assertion ``a_outstanding_bound``
   * - M14
     - link
     - ``mqv_crc32_gen.sv:92``
     - control
     - killed
     - ``unit_link``, failed check
   * - M15
     - link
     - ``mqv_link_rx.sv:257``
     - control
     - killed
     - ``unit_link``, 72 failed checks
   * - M17
     - link
     - ``mqv_crc32_step.sv:26``
     - data
     - killed
     - ``unit_link``, 160,221 failed checks
   * - M18
     - link
     - ``mqv_link_tx.sv:189``
     - data
     - killed
     - ``unit_link``, assertion ``a_static_dst``
   * - M19
     - reseq
     - ``mqv_reseq.sv:206``
     - control
     - line gone
     - killed before the release selection was pipelined; the row left the table
   * - M21
     - reseq
     - ``mqv_reseq.sv:205``
     - data
     - line gone
     - killed before the release selection was pipelined; the row left the table
   * - M22
     - reseq
     - ``mqv_reseq_store.sv:100``
     - data
     - killed
     - ``unit_reseq``, assertion ``a_hold_free``
   * - M23
     - ebm
     - ``mqv_ebm_free.sv:90``
     - control
     - killed
     - ``unit_ebm``, assertion ``a_token_free``
   * - M24
     - ebm
     - ``mqv_ebm_master.sv:219``
     - control
     - killed
     - ``unit_ebm``, 21,368 failed checks
   * - M25
     - ebm
     - ``mqv_ebm_pktq.sv:141``
     - control
     - killed
     - ``unit_ebm``, assertion ``a_held_packets_counted``
   * - M26
     - ebm
     - ``mqv_ebm_banks.sv:106``
     - data
     - killed
     - ``unit_ebm``, assertion ``a_free_in_use``
   * - M27
     - ebm
     - ``mqv_ebm_free.sv:119``
     - data
     - killed
     - ``unit_ebm``, assertion ``a_conservation``
   * - M28
     - regs
     - ``mqv_regs.sv:256``
     - control
     - killed
     - ``unit_regs``, 5 failed checks
   * - M29
     - regs
     - ``mqv_regs.sv:263``
     - control
     - killed
     - ``unit_regs``, 69 failed checks
   * - M31
     - arbiter
     - ``mqv_arb_engine.sv:165``
     - control
     - equivalent
     - eqy proof
   * - M32
     - arbiter
     - ``mqv_arbiter.sv:61``
     - control
     - killed
     - ``unit_arbiter``, 96,238 failed checks
   * - M33
     - arbiter
     - ``mqv_arb_follower.sv:80``
     - data
     - killed
     - ``unit_arbiter``, 92,511 failed checks
   * - M34
     - arbiter
     - ``mqv_arb_follower.sv:233``
     - data
     - killed
     - ``unit_arbiter``, failed check
   * - M35
     - credit
     - ``mqv_credit.sv:89``
     - control
     - killed
     - ``unit_credit``, failed check
   * - M36
     - credit
     - ``mqv_credit.sv:154``
     - control
     - killed
     - ``unit_credit``, 29,579 failed checks
   * - M37
     - credit
     - ``mqv_credit.sv:222``
     - data
     - killed
     - ``unit_credit``, 30,033 failed checks
   * - M38
     - ecs
     - ``mqv_ecs.sv:95``
     - control
     - killed
     - ``unit_ecs``, 95 failed checks
   * - M39
     - ecs
     - ``mqv_ecs_port.sv:250``
     - control
     - killed
     - ``unit_ecs``, 80 failed checks
   * - M40
     - ecs
     - ``mqv_ecs.sv:269``
     - data
     - killed
     - ``unit_ecs``, failed check
   * - M41
     - ecs
     - ``mqv_ecs_port.sv:353``
     - data
     - killed
     - ``unit_ecs``, assertion ``a_pace_floor``
   * - M42
     - dispatch
     - ``mqv_dispatch_group.sv:416``
     - control
     - killed
     - ``unit_dispatch``, assertion ``a_dec_nonempty``
   * - M43
     - dispatch
     - ``mqv_dispatch_group.sv:400``
     - data
     - waived
     - waived, see known issues
   * - M44
     - link
     - ``mqv_link_tx.sv:500``
     - control
     - killed
     - ``unit_link``, failed check
   * - M45
     - link
     - ``mqv_link_tx.sv:351``
     - data
     - killed
     - ``unit_link``, 450 failed checks
   * - M46
     - regs
     - ``mqv_arb_ctr.sv:35``
     - control
     - killed
     - ``unit_regs``, 7 failed checks
   * - M51
     - link_pm
     - ``mqv_link_pm.sv:170``
     - control
     - killed
     - ``unit_link_pm``, 6 failed checks
   * - M52
     - link_pm
     - ``mqv_link_pm.sv:243``
     - data
     - killed
     - ``unit_link_pm``, 22 failed checks
   * - M53
     - ibm
     - ``mqv_ibm_pwr.sv:240``
     - control
     - killed
     - ``unit_ibm``, 14,945 failed checks
   * - M54
     - ibm
     - ``mqv_ibm_pwr.sv:328``
     - data
     - killed
     - ``unit_ibm``, failed check of the measured load; it survived the
       bench that took its period start from the unit's own counter, which
       now counts the slots itself

10 Measured results
===================

The figures in this section were measured with seed 1 and
``+verilator+rand+reset+2`` on the RTL of commit 47d80c2. The measurement
runs and the long tests used the testbench of that commit, except the rerun
of ``chassis_rst_link_long`` and the small-build runs, which used the
testbench of commit e90e3bd (its provisioned long outage and the small-build
measure mode). The RTL is the same in both. The runs of sections 10.5 and 10.6
name their own commits.

10.1 Trans-diagonal target
--------------------------

The target runs use ``transdiag_free``, which writes ``CRD_WINDOW`` W = 48,
``CRD_ALLOW`` A(c) = 14 for every class and ``EGR_RATE`` 65535 for every
port before traffic. W + A(c) = 62 is the largest sum that interface section
14.2 allows, and the standing allowances are sound by section 14.11, since
8 max(0, 8 x 56 - 64) + 16 = 3088 is below the pool of 3264 cells. A VOQ can
then carry 62 cells per round trip, which is 0.69 cells per slot at the
90-slot round trip of the testbench's 40-slot fabric. The busiest VOQ at
load 0.9 is offered about 0.08 cells per slot, or 7 cells per round trip,
and A(c) = 14 lets two 7-cell packets leave before any grant returns. A
pacing rate of 65535 refills B_p to its limit in every slot, so two grants a
slot are always paced. The delay target is judged against the model without
credit rules. The model with credit rules, which the core matched cell for
cell in every run, shows how much delay the credits still add.

The results of ``make measure MEASURE_RUNS="transdiag_free:0.3
transdiag_free:0.6 transdiag_free:0.9"`` are given in the table below.

.. list-table:: Trans-diagonal with credits provisioned
   :header-rows: 1

   * - Load
     - Delivered
     - Mean first-stage delay (slots)
     - Model with credit rules
     - Model without credit rules
     - Against the target
   * - 0.3
     - 100.000%
     - 13.7831
     - 13.7831
     - 13.7819
     - +0.01%, met
   * - 0.6
     - 100.000%
     - 116.7809
     - 116.7809
     - 115.9514
     - +0.72%, met
   * - 0.9
     - 100.000%
     - 140.8683
     - 140.8683
     - 139.9119
     - +0.68%, met

The credits still hold back some cells at 0.6 and 0.9, so the provisioning
above comes close to the intent of "never bind" but does not reach it. The
cells that they hold back were not identified. The measure test now prints
how many cells leave in another slot than the model without credit rules.

10.2 Reset configuration
------------------------

The runs below use the credit reset values of interface section 14.11, so
credits bind as shipped. The delay is compared with the model with credit
rules, and every run also requires zero ``RSQ_NO_BUFFER``, ``RSQ_LOST``,
``LNK_STAGE_DROP``, ``EBM_DROP_GAP`` and ``EBM_DROP_TIMEOUT`` and
``ING_DROP_ADMIT`` equal to the packets that never left. The results of
``make measure`` are given in the table below. Uniform at 0.3, bursty at 0.3
and 0.6 and trans-diagonal at 0.3 were not run. Every run matched the model
with credit rules cell for cell, with no packet refused, out of order or
duplicated.

.. list-table:: Measurement runs with the reset configuration
   :header-rows: 1

   * - Run
     - Delivered
     - Mean first-stage delay (slots)
     - Model with credit rules
     - Checks
   * - ``uniform:0.6``
     - 100.000%
     - 21.4634
     - 21.4634
     - passed
   * - ``uniform:0.9``
     - 100.000%
     - 30.4289
     - 30.4289
     - passed
   * - ``bursty:0.9``
     - 100.000%
     - 505.4541
     - 505.4541
     - passed
   * - ``transdiag:0.6``
     - 100.000%
     - 123.5041
     - 123.5041
     - passed
   * - ``transdiag:0.9``
     - 100.000%
     - 151.8665
     - 151.8665
     - passed

10.3 Long tests
---------------

The tests of ``dv/tests/long.txt`` were run once each by ``make test_long``
(``run_tests.sh`` on the list). Their results are given in the table below.

.. list-table:: Long tests
   :header-rows: 1

   * - Test
     - Key figure
     - Result
   * - ``crd_stall``
     - during the 10,000-slot stall the other seven ports of core 5 deliver
       99.2% to 101.4% of the bytes sent to them, the stalled port 0
     - passed
   * - ``chassis_rst_reserve``
     - ten hot resets of core 4, every other core restarts pair_seq toward
       it ten times, 0 cells lost on the fabric
     - passed
   * - ``chassis_rst_link_long``
     - 269 cells of pair 4 to 6 lost in the 600-slot outage, against more
       than 256 required, with the long case provisioned as in section 10.1
     - passed

10.4 Small egress buffer
------------------------

The small build (``make chassis_small``) gives every core a 512-cell egress
buffer and the credit reset values of that size. Its measure mode holds each
host port's ``tready`` at a random 40% to 100%, sets ``REASM_TIMEOUT`` to
4095 slots, and runs 1,000 warm-up and 5,000 measured slots (``make measure
MEASURE_SIM=chassis_small MEASURE_ARGS="+warm=1000 +measured=5000"``), far
fewer than the full build's runs, to fit the twelve points into one working
period. Over the measured slots it applies the check of
``crd_small_bursty`` at every load. A port is backlogged in a 100-slot window
when a cell appended toward it before the previous window began has still not
reached its egress buffer, and every backlogged port must receive a cell in
the window. At load 1.0 nearly every port is backlogged in every window, so
the check is then the one of ``crd_small_bursty``. For each starved port
window the run prints the port's ``tready`` and bytes sent to the host, every
flow of the port with cells waiting (requests heard, grants issued and
heard, cells sent) and the grants, loans and arrivals of every port of the
OM in the window. Every run also applies
the standing checks, zero ``RSQ_NO_BUFFER`` and the drop counters of section
10.2 among them. Packets that the ingress buffer refuses are counted in
``ING_DROP_ADMIT`` and lower the delivered share.

The results are given in the table below. The starved windows are port
windows in which a backlogged port received no cell.

.. list-table:: Small egress buffer with host backpressure
   :header-rows: 1

   * - Run
     - Delivered
     - Packets refused at admission
     - Port windows checked
     - Starved windows
     - Other checks
   * - ``uniform:0.3``
     - 100.000%
     - 0
     - 632
     - 0
     - passed
   * - ``uniform:0.6``
     - 100.000%
     - 0
     - 3174
     - 0
     - passed
   * - ``uniform:0.9``
     - 100.000%
     - 0
     - 3200
     - 0
     - passed
   * - ``uniform:1.0``
     - 99.286%
     - 366
     - 3200
     - 0
     - passed
   * - ``bursty:0.3``
     - 100.000%
     - 0
     - 973
     - 1
     - passed
   * - ``bursty:0.6``
     - 100.000%
     - 0
     - 2388
     - 7
     - passed
   * - ``bursty:0.9``
     - 100.000%
     - 0
     - 3128
     - 7
     - passed
   * - ``bursty:1.0``
     - 98.058%
     - 1066
     - 3177
     - 16
     - passed
   * - ``transdiag:0.3``
     - 100.000%
     - 0
     - 249
     - 1
     - passed
   * - ``transdiag:0.6``
     - 100.000%
     - 0
     - 3195
     - 2
     - passed
   * - ``transdiag:0.9``
     - 92.112%
     - 3807
     - 3200
     - 59
     - passed
   * - ``transdiag:1.0``
     - 81.867%
     - 9746
     - 3200
     - 99
     - passed

Every run delivered every admitted packet, in order and without
duplicates, and matched the model with credit rules cell for cell. No
egress cell overflowed and nothing was dropped past admission. Bursty and
trans-diagonal traffic starve ports, which is the failure of
``crd_small_bursty`` listed in section 4 of the known issues. It occurs at
every load measured with bursty and trans-diagonal traffic, and never with
uniform traffic.

10.5 Dedicated control cells
----------------------------

The runs of ``make measure MEASURE_SET=ctrl MEASURE_JOBS=4`` check that no
dedicated control cell is sent above load 0.3. They have link sleep on
(``PWR_CTRL.link_sleep`` 1) with the reset ``SLEEP_LEVEL`` of 222 cells and
bank sleep off. Each run reads ``LNK_CTRL_TX`` of the 64 links at the end of
the 15,000 warm-up slots and at the end of the 35,000 measured slots, and
prints the difference of every link and their sum. Any cell in the window
fails the run. The runs used the RTL and testbench of commit c3e9db7, with
seed 1 and ``+verilator+rand+reset+2``, four at a time on a loaded machine,
where each took 83 to 93 minutes. Their results are given in the table
below. The links-asleep figure is the share of link-slots in SLEEP over the
same window, rounded to two places.

.. list-table:: Dedicated control cells over the measured slots
   :header-rows: 1

   * - Run
     - Control cells
     - Links with a cell
     - Links asleep
     - Result
   * - ``bursty:0.6``
     - 22
     - 6 (links 1, 2, 3, 4, 6 and 7 of core 3)
     - 0.00%
     - failed, on this target only
   * - ``bursty:0.9``
     - 0
     - 0
     - 0.00%
     - passed
   * - ``transdiag:0.6``
     - 0
     - 0
     - 0.00%
     - passed
   * - ``transdiag:0.9``
     - 0
     - 0
     - 0.00%
     - passed
   * - ``uniform:0.35``, ``uniform:0.6``, ``uniform:0.9``, ``bursty:0.35``,
       ``transdiag:0.35``
     - not finished
     -
     -
     -

Every finished run delivered every packet in order and without duplicates,
and matched the model cell for cell, discharge slots included. The mean
first-stage delays were 144.6177 and 506.8309 slots for bursty traffic and
122.2149 and 152.2188 slots for trans-diagonal traffic at 0.6 and 0.9,
equal to the model's. In each trans-diagonal run the model held a full
shift in 3 engine slots for an arbiter link that was not AWAKE. The five
runs that did not finish were still running when these figures were
recorded.

10.6 Power targets
------------------

The power targets of interface section 15 were measured by ``make measure
MEASURE_RUNS=uniform:0.1``, which turns bank and link sleep on for 15,000
warm-up and 35,000 measured slots, and by ``chassis_pwr_banks``, which runs
3,000 slots with bank sleep alone. The results are given in the table below.
The late cells are those that departed after the slot of the model with
credit rules, against the bound of 10 slots of interface section 15.6.

.. list-table:: Power target runs
   :header-rows: 1

   * - Run
     - Commit
     - Bank-cycles enabled (target at most 25%)
     - Link-slots asleep (target at least 50%)
     - Late cells
   * - ``make measure``, ``uniform:0.1``
     - 49d9aec
     - 27.28%
     - 62.15%
     - 34, at most 6 slots
   * - ``make measure``, ``uniform:0.1``
     - 7b6655d
     - 22.54%
     - 62.13%
     - 226, at most 6 slots
   * - ``chassis_pwr_banks``
     - 7b6655d
     - 21.97%
     - not measured (link sleep off)
     - 155, at most 7 slots

A trace of every bank and cycle of the eight cores over the measured slots
of the 49d9aec run split the enabled bank-cycles as given in the table
below, as shares of all bank-cycles.

.. list-table:: Enabled bank-cycles at uniform 0.1 before the fill limit
   :header-rows: 1

   * - Bank state
     - Share
   * - in the active set, awake
     - 25.23%
   * - waking
     - 0.15%
   * - outside the set, holding cells
     - 1.94%
   * - outside the set, empty, before it sleeps
     - 0.02%

The set held two banks in 77.8% of the measured slots and three in 12.2%.
Of 1,283 growths of the set, 991 came from the fill rule alone, because the
set held 8 to 28 cells that waited for credits. A cell stayed 21.0 slots in
the buffer on average, 14.6 of them with its VOQ waiting for a credit, 2.3
before its packet joined and 2.0 with its VOQ credited and its link asleep.
The 1,431 cells read from a bank after it had left the set stayed 74.1
slots, 66.8 of them waiting for a credit. The fill therefore now counts no
more cells than are credited, and a set of one or two banks gathers its
writes in bank 0 (interface section 15.6).
