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
runs, and its failure is reported and listed in ``doc/known_issues.rst``.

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
     - each cell's departure slot against the model (interface section 6)
   * - counters
     - ingress drop counters equal the drops the sources injected
   * - watchdog
     - no test runs past its cycle budget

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
   * - resequencer reorder over 32 slots of skew, window edge, pair_seq wrap
     - ``unit_reseq``
   * - loss timeout one slot under and one over, a late cell after its skip
     - ``unit_reseq``
   * - skip of 64 cells of one flow
     - ``unit_ebm``
   * - reassembly gap, loss notice, non-sop start, reassembly timeout
     - ``unit_ebm``
   * - egress backpressure on every port
     - ``unit_ebm``, every chassis test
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
       slot; zero misrouted cells
   * - discharge slots with maximum skew on the non-static links
     - credits conserved at every OM; no cell leaves without a credit
   * - hot reset of one core under traffic at maximum latency, ten times
     - no stale cell delivered; free plus reserved egress space returns to
       the full buffer at every other core
   * - lead 16 with a short fabric, lead 64 with the 40-slot fabric, a
       refused commit, a lead change from 64 to 16 under discharge
     - same-shift assertion holds; the refused commit is flagged
   * - one-way traffic at low load with the return link asleep, and a
       corrupted grant followed by sleep
     - the blocked VOQ drains; no hang
   * - all 256 flows into one OM with 20-cell packets and equal weights
     - packets complete; zero reassembly timeouts; the fabric drops nothing
   * - one egress port holds tready low while the others are loaded
     - the other seven ports keep their throughput
   * - 300-byte and 64-byte packets at line rate on one port
     - delivered rate reaches the line rate where the links can carry it
   * - the buffer fills with credits outstanding
     - no admitted packet is lost
   * - a late cell after its timeout skip, a link drop in a discharge slot,
       the arbiter core reset while the others run
     - every cell delivered once or counted lost
   * - an RX outage that loses more than 256 cells of one pair
     - the per-peer restart runs on link up; every lost cell is counted and
       its reservation released
