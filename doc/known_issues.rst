==========================
Moquegua-VOQ known issues
==========================

1 Features not built or not wired
=================================

The functions below are specified in ``doc/interface.rst`` but are not
complete in this release. The table gives the effect of each.

.. list-table:: Features not complete
   :header-rows: 1
   :widths: 35 65

   * - Feature
     - Effect in this release
   * - credit accounting and the egress credit scheduler (interface section
       14)
     - Wired into ``mqv_core`` and checked in every chassis test (credit
       conservation per pair and flow, no pick without a credit). Credits
       bind in fault-free traffic at the reset values, so first-stage delays
       exceed those of the core without credits by up to a round trip
       (``make measure`` figures in ``doc/test_plan.rst`` section 10). No
       register counts the reservations that a restart releases, so the
       check at rest of every restart test compares ``CRD_FREE`` with the
       balances held and cannot tell unfreed cells from unreleased
       reservations. Across a restart of a pair the testbench checks every
       DATA cell at the TX ports against the grants heard since the void, and
       the credit chain of the pair from the cut after both quiet periods
       (``doc/test_plan.rst`` section 7). Between the void and the cut the
       chain of the pair is not checked, and the credits that the void
       releases are not compared with a count of the core's.
   * - RESTART and the per-peer restart on link up (interface section 15.4)
     - Built in ``mqv_restart`` and wired to the links, the arbiter, the
       dispatcher, credit accounting, the egress credit scheduler, the
       resequencer and reassembly. Four mutant rows are drawn from
       ``mqv_restart``. The restart logic inside the other units has no
       mutant row.
   * - link sleep (interface sections 15.1 to 15.3)
     - Built in ``mqv_link_pm``, ``mqv_link_tx`` and ``mqv_link_rx`` and
       wired into ``mqv_core``, with the arbiter's hold of orders while one
       of its TX links sleeps. The discharge reference model does not hold
       orders for sleeping links, so ``chassis_pwr_sleep_arb`` checks the
       same-shift assertion, misroutes and delivery but not the discharge
       slots or departure slots against the model. ``chassis_pwr_sleep_rx``
       lowers ``lnk_rx_up_i`` behind a sleeping link between two of its
       cells and holds another sleeping link silent past the limit of
       interface section 15.3. No chassis test has a cell end a sleep while
       ``lnk_rx_up_i`` is low, which section 15.3 takes as a link-down. In
       one run of the test whose rx_up window a control wake overlapped,
       the receiver took such a SLEEP cell and counted no ``LNK_DOWN``.
   * - clock gates of the TX and RX links (interface section 15.7)
     - Not placed. ``CLK_HOLD`` keeps a TX link out of sleep but holds no
       clock gate, and bits 7:0 of ``CLK_HOLD_UNIT`` have no effect. The
       gates of the ingress banks, both sides of the host channels and the
       arbiter engine are built. ``unit_clkgate`` compares gated and held
       copies of the host ingress, the arbiter and two egress masters cycle
       by cycle, and no unit bench compares gated and held links.
   * - coverage, formal and layout (``make coverage``, ``make formal``,
       ``make pnr``)
     - not run in this release

2 Missed targets
================

The targets below are missed, each with the best figure measured and the
make target that measured it.

.. list-table:: Missed targets
   :header-rows: 1
   :widths: 35 25 40

   * - Target
     - Best figure
     - Reason
   * - every unit synthesized and timed at 384 MHz with no negative setup
       slack (``make synth``)
     - On commit ``6e8f07e`` and the later commits of the same RTL that
       each figure names, ``mqv_ibm`` has -3,024 ps on 68,546 ends, on
       the chain from a dequeue request through the dequeue decode, the
       write allocator and the link RAM write address to its forwarding
       compare (69 cell levels). The restructured ``mqv_ibm`` of commit
       ``d88712e`` has no ``make synth`` figure, because its run did not
       finish in the time available. ``mqv_regs`` keeps +161 ps on
       ``5ef0713``, and ``mqv_host_ingress`` +251 ps and ``mqv_arbiter``
       +587 ps on ``90a2d0f``, where none of them is reached from the reset
       port any longer. No path fails in the other units timed
       on that commit: ``mqv_dispatch`` keeps +31 ps, ``mqv_credit``
       +390 ps, ``mqv_pair_seq`` +586 ps, ``mqv_link_tx`` +611 ps and
       ``mqv_load_mon`` +616 ps. From older commits, ``mqv_link_rx`` has
       +1,531 ps (``1f76fb3``), ``mqv_reseq`` +704 ps (``fe276aa``) and
       ``mqv_ecs`` +312 ps (``555ef0e``). ``mqv_ebm`` now synthesizes to
       the end (commit ``a90ab74``, with the bank data selects in modules of
       their own): 958,815 cells, 99,093 flops and 192 macros, with
       -1,135 ps on 363 ends. Its worst path runs from the allocator's
       token address register through the token refill logic (65 cell
       levels inside ``mqv_ebm_alloc``) into the pop of a free list and its
       fresh-cell register. That path was not restructured. The whole
       ``mqv_core`` was started at the session's start and stopped after
       61 minutes in its technology mapping at 9.8 GB, when the machine ran
       out of memory with four unit syntheses and the simulation builds
       beside it, so the core has no figure.
     - The dispatcher's worst path runs from a staging availability bit through
       the staging pick's class priority and DRR search into the VOQ counts
       of the join bins, over 53 cell levels, so layout will likely take its
       31 ps (``doc/architecture.rst`` section 4). The ingress
       buffer manager decides its write banks in the cycle of the dequeues,
       so that no bank is written while it is read. Neither half can move
       by a cycle. Eight static reads of one bank handshaken in phase 3 fill
       the last cycle before the TX link takes its cell, and writes planned
       from the reads of the cycle before made about a quarter of the writes
       wait a cycle, which moved 20 cells of ``chassis_dis_td90`` to another
       slot. The chain was shortened instead (``doc/architecture.rst``
       section 4). It still runs from a dequeue request through the decode
       and the allocator into the link RAM write data, and from the ports
       through both into ``cell_ready_o``, which has only 40% of the period.
   * - at 10% uniform load, at most 25% of bank-cycles enabled
     - 27.27% (``make measure``, run ``uniform 0.1``, commit ``7573faf``),
       with 62.11% of link-slots asleep, against a target of at least 50%,
       which is met
     - cause not found. The same run before the message wake of interface
       section 15.2 (commit ``f214c5b``) gave 25.04%, and the figure before
       credits were wired was 20.35%.
   * - above 30% load, no dedicated control cells
     - At 0.3 over the whole run with link sleep on (``make measure``,
       commit ``7573faf``): uniform 526, bursty 26,292, trans-diagonal 785.
       Bursty 0.6 with link sleep on sends 5,890 (commit ``b01305e``),
       and uniform and bursty 0.3 send 564 and 27,443 on that commit. The
       other runs at 0.6 and 0.9 were not run with link sleep on.
     - The count covers the whole run, with the first load period after the
       commit (measured load 0) and the drain, in which links may sleep.
       At bursty 0.3 the measured load falls below ``SLEEP_LEVEL`` in the
       lulls, and links slept in 4.77% of link-slots. Trans-diagonal runs
       now keep link sleep off, because the discharge model does not hold
       orders for sleeping links and the 0.3 run with sleep on departed 236
       cells in another slot than the model's. With link sleep off the 0.3
       run passes every check (commit ``ec899e1``).
   * - small egress buffer: every ready port receives a cell in every
       100-slot window under uniform, bursty and trans-diagonal traffic at
       0.3 to 1.0 with random host backpressure
     - Met for uniform traffic. With 1,000 warm-up and 5,000 measured
       slots (``make measure MEASURE_SIM=chassis_small``, testbench of
       ``e90e3bd``) bursty traffic leaves a backlogged port without a cell
       in 1, 7, 7 and 16 windows at 0.3, 0.6, 0.9 and 1.0, and
       trans-diagonal traffic in 1, 2, 59 and 99 windows (of about 3,200).
       The full-length runs of 15,000 warm-up and 35,000 measured slots
       (``make measure MEASURE_SIM=chassis_small MEASURE_RUNS="bursty:0.9
       transdiag:0.9"``, commit ``b8a6ac4``) give 81 starved windows of
       21,919 backlogged port windows for bursty 0.9, and for
       trans-diagonal 0.9 1,122 failed checks in 22,398 backlogged port
       windows, of which the first 200, all starved windows, were shown
       before the display limit, so at most 1,122 starved windows. In
       these, core 4 left ports 2, 3, 5 and 7 without a cell for several
       windows in a row. They delivered 86.552% and 66.044% of the offered
       bytes, the rest refused at admission, and every admitted packet was
       delivered in order. Bursty 0.9 also sent 92,532 dedicated control
       cells, against the target of none above load 0.3. No egress cell
       overflowed and nothing was dropped past admission in the short runs.
     - Traced in one window (case below). Every grant of the OM is a loan,
       and a port lends only to its owner flow, whose cells can wait at
       the source behind higher classes. Case for the designer: stimulus,
       ``chassis_small`` with ``+test=measure +pattern=transdiag +load=0.9
       +warm=1000 +measured=3000`` and seed 1, OM 0 port 1 (``tready``
       98%) in slots 2,618 to 2,718. Expected by the specification
       (sections 6.2 and 14.6): while no ordinary grant of a port fits,
       the port grants only lent grants to its owner flow, the owner is
       kept while it is open and a candidate, and the source's static link
       picks class 3 only when no VOQ of a higher class is eligible. Seen:
       all 309 grants of OM 0 in the window are lent, on every port. Port
       1 lends 9 grants to its owner, source 0 class 3, which core 0 hears
       and does not use although 39 cells wait in that VOQ. The other 26
       flows of the port with cells waiting hold up to 48 requested cells
       without a grant (R - G from 1 to 48), and port 1 receives no cell
       and sends no byte to the host in the window. The rules are kept, so
       the starvation follows from them. A loan owner whose cells do not
       come, while ordinary grants wait behind the lent part L_p (section
       3, egress credit scheduler), holds the port. The changes of the
       lending rule that were tried in the lending model either deadlock
       reassembly or let a port hold space it does not own (interface
       section 15.9).
   * - ``.ci/run`` in under 15 minutes, and under an hour on two cores
     - 25 min 0 s on a clean clone of commit ``4ed40cc`` on an 8-core
       machine that also ran four measurement runs and one synthesis, with
       7,620 s of processor time, which gives at least 64 minutes on two
       cores (``.ci/run``)
     - Most of the time is gcc on generated C++ and the chassis tests,
       whose run time is mostly the core built at ``-O2``. The last
       ``.ci/run`` on a clean clone before these changes, of the credit and
       restart integration (``6642aaf``), took 40 min 53 s on eight cores,
       with about 7,560 s of processor time, which gives over an hour on
       two cores. Building the test
       sequences of the egress buffer and dispatcher units at ``-O0``, and
       verilating the egress buffer unit without DFG, take an estimated
       900 to 1,500 s of processor time off that (``make unit``, ``make
       mutants``, ``doc/test_plan.rst`` section 9.3.1). A two-core run is
       then estimated at 50 to 55 minutes (up to 62). A run under
       ``taskset -c 0,1`` on a clean clone of ``86730a9`` had finished
       every build and 23 of the 52 chassis tests after 27 minutes and was
       in the mutant rows at 31 minutes, when it was stopped with the
       session that ran it, so no two-core figure exists.
       The two chassis builds, the chassis tests and the mutant rows that
       recompile much of the link or the egress buffer unit remain the
       largest costs (section 5).

3 Weaknesses found by tests, probes and review
==============================================

The weaknesses below were found by the designers' probes and by reading the
design. None of them fails a test on main.

.. list-table:: Weaknesses
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Weakness
   * - ingress buffer manager, timing
     - The dequeue read and the write allocation have no cycle to spare
       between them. Eight static reads of one bank handshaken in phase 3
       put the last cell in its TX queue in the last cycle before the link
       takes it. With writes planned from the reads of the cycle before,
       about a quarter of the writes waited a cycle for a new read of their
       bank, and 20 cells of ``chassis_dis_td90`` left a slot away from the
       reference model (a late join is the likely cause, not traced). The
       read therefore issues in the cycle of
       its handshake and the allocator leaves out the banks read in that
       cycle, so the path from a dequeue request into the write address and
       ``cell_ready_o`` stays in one cycle. A pipeline stage between them
       needs the TX link to take its cell a cycle later or the dequeue
       request a cycle earlier.
   * - ingress buffer manager
     - The seven-slot first-stage latency holds when no bank is asked for
       more than 4k + 4 reads over any k consecutive slots. Striped
       allocation never broke this in the tests, but an adversarial placement
       could delay a cell by a slot.
   * - host ingress, ingress buffer manager
     - Two packet ends per cycle cap packets of three beats or fewer on all
       eight channels at once below one beat per cycle per channel.
   * - host ingress
     - The cell staging of each channel is 15 RAM columns of three 128-bit
       words, and each column takes two ``fakeregfile_128x64`` macros of
       which it uses 3 of 128 words. The 240 macros take 66,045 um2 of the
       unit's 105,880 um2 in the synthesis of ``90a2d0f`` (``make synth``),
       where the 46,080 flops they replace would take about 13,400 um2 as
       ``DFFHQNx1`` cells by their LEF size, before their write and read
       selects. A 32-word register file (``fakeregfile_32x46``, three per
       column) would take about 37,000 um2 by its LEF size. Layout has not
       been run on the unit.
   * - egress buffer
     - A bank carries at most four tokens and staged writes, so when the
       free cells sit in one bank only four lanes can hold a token. A lane
       without one takes the token of a lane that has not written for seven
       cycles, one move every two cycles. When every lane writes often and
       the free cells sit in one bank, an arriving cell can still find no
       token and give ``RSQ_NO_BUFFER``. ``unit_ebm`` covers one receiving
       lane with the host ports stalled and eight lanes at one cell a slot,
       not this case.
   * - dispatcher
     - About 15,000 flops in a generic synthesis, most of them in the per-VOQ
       join bins.
   * - arbiter
     - A realigning sync pulse leaves the decisions in the table under the
       old slot numbering.
   * - load monitor
     - It samples the dispatcher's VOQ counts in phase 1 of each slot, the
       first cycle that holds the joins of the slot start, and adds the
       staging picks still to come to its limits. A change to the
       dispatcher's join, pick or staging timing must move this sample.
   * - resequencer
     - An estimate outside the project flow gave the single-cycle release
       selection about -2.3 ns and the loss-skip finder about -3.1 ns of
       slack, and the path from an accept to the window update about
       -0.8 ns. Both the selection and the search now take two cycles, and
       in the project flow every path of the unit meets timing before layout
       (``doc/architecture.rst`` section 4). That run predates the
       skip search of every source in parallel (eight 256-entry searches
       where one was shared) and the shortening of a skip by the cells
       accepted in its finding cycle, which adds a compare and an
       eight-way select ahead of the arrival decision in the skip cycle.
       Neither has been synthesized.
   * - arbiter, specification
     - An arbiter core whose first sync pulse after a reset comes before the
       target of an order announced before the reset sends its RESTART or
       IDLE cells of that slot static into the shifted fabric (interface
       section 12.8). They are dropped as misrouted and no DATA cell is
       lost, but the same-shift check of the chassis testbench would fail
       for that core in that slot. No test reaches the case, because
       ``chassis_dis_reset_order`` keeps the arbiter core unsynchronised
       past its targets. Closing it needs the held core to stay silent in
       the slots that it cannot know, which is a change to the link layer.
   * - arbiter, testbench
     - The fabric-element model takes the decision fields of the arbiter
       core's cells at their first beat, where interface section 12.8 asks
       for whole cells with a good CRC. A reset that cuts the first copy of
       an order inside its cell would make the model's elements discharge a
       slot that no core knows of, so no test cuts a first copy.
       ``chassis_dis_reset_order`` asserts its resets in phase 0 of a slot,
       before any beat leaves, except the reset in slot t + 1, which cuts
       the cells of that slot and is taken only when no order was made in
       slot t - 1.
   * - reassembly timeout
     - The timeout now runs only after a skip of the packet's source
       (interface section 7.2), so a class-3 packet that waits behind higher
       classes is kept. The bursty run at 0.9 of ``make measure`` now
       passes with the reset value and drops no packet. The loaded discharge
       tests still set ``REASM_TIMEOUT`` to 4095, which the rule no longer
       needs. A lost tail
       whose source then sends nothing stays open, and with faults a packet
       can be dropped for a skip of another flow of its source.
   * - egress credit scheduler
     - Repeated requests keep grant entries pending, so a changed grant can
       wait a few slots behind repeats.
   * - credit accounting, dispatcher
     - Eligibility takes off a pick whose dequeue request still waits for
       its handshake, but no unit test stalls a dequeue for more than one
       cycle. The load monitor's min(waiting, balance) per VOQ is checked
       only in the chassis, against the reference model's rows.
   * - dispatcher, specification
     - The staging handshakes of a discharge start in phase 3 of slot T - 6,
       where interface section 12.5 gives phase 2. The overload row counts
       staging picks in their staging slot, so the rows are not affected,
       but the two texts disagree.
   * - arbiter, unit test
     - A copy of ``mqv_arb_engine`` with one branch of the restart hold
       disabled fails ``unit_arbiter`` at cycle 16,972, before any restart
       pulse, while an unchanged copy built the same way passes. A
       dependence on the random initial values is suspected and was not
       analysed.
   * - chassis testbench, restarts
     - The reference model does not restart pairs, so in the restart tests
       and in ``chassis_link_down`` the comparison of first-stage delays and
       overload rows with the model only reports. In ``chassis_link_down``
       it was a failing check before the pair restarts were built.
   * - chassis testbench, credits
     - The credit monitor ignores request and grant fields while the
       receiving core is quiet toward their sender, but does not model the
       sender's own quiet period, which interface section 14.10 also names.
   * - restart, credit accounting
     - At the 40-slot latency and a quiet period at its floor of
       2 ``ARB_MAX_LAT`` + 4 slots, the last grant field that the peer loaded
       before it heard RESTART reaches the core in phase 2 of the last slot
       of its link-up period (``chassis_rst_quiet``), and the peer loaded
       its next field one cycle after its restart pulse. The rule holds, but
       two more cycles on the path of RESTART to the peer, or on the path of
       the field back, would let an old grant be applied after the period.
   * - restart, specification
     - A pair is restarted when its RX link goes down and held quiet until
       the link is up, because a peer that resets during the outage is not
       heard. The Murphi restart model covers data in one direction only
       (interface section 15.9) and does not include this rule.
   * - Murphi models
     - The lent packet (S4) is checked by a model of one port of its own
       (interface section 15.9), which leaves out the request window. The
       control wake (S1) is covered by the restart model, within the limits
       listed in the same section.
   * - ingress buffer manager, bank sleep
     - The lateness bound of interface section 15.6 rests on the write wait
       of a burst into a small set. The demand rule does not bound the cells
       that one bank holds, so a rise of the demand by more than twice the
       set size within ``BANK_WAKE`` cycles, with the cells of many groups
       in one bank, can ask more than 4k + 4 reads of that bank in k slots
       and delay a cell further. It was not seen in ``unit_ibm`` or the
       chassis tests. Strict priority can also hold a delayed class-3 cell
       behind class-0 cells that joined after it, which the bound does not
       cover at high load with bank sleep on. A bank that leaves the active
       set stays awake while it holds cells, and with credits binding a
       cell can wait a credit round trip (about 80 slots in the testbench
       fabric), so the bank-cycle figure of ``chassis_pwr_banks`` is 24.63%
       against the target of at most 25%, with little margin.
   * - power counters
     - ``BANK_WAIT_CYCLES`` counts the event that ``unit_ibm`` checks
       against the testbench's own count, but no test reads the register
       at 0xD40 in a core.
   * - resequencer, restart
     - A flush takes up to 648 cycles (162 slots) for a window in which 128
       present entries alternate with missing ones, which is longer than the
       shortest quiet period of 81 slots (interface section 7.4). Cells of the
       peer are dropped until the flush ends, so a cell sent against a grant
       made after the quiet period could be dropped and its reservation would
       not be released. Only heavy loss leaves that many runs of missing
       entries in a window, and no test reaches the case.
   * - resequencer
     - Nothing holds a source back while its cells run ahead of its window.
       Cells 256 to 511 beyond the head are dropped as out of window or
       late, and are declared lost only when the head later skips their
       entries. If no entry of the window is
       present, the head cannot move, and the source's cells of the next lap
       of pair_seq are then taken into the window in place of those dropped.
       The dropped cells are never declared lost and their reservations
       leak. One timeout holds the head back for ``LOSS_TIMEOUT`` slots, so
       the case needs a source that sends more than 256 cells to one core in
       that time (5.3 cells a slot at the reset value of 48). Found by
       reasoning while tracing ``chassis_rst_dis_drop``, in which one timeout
       per run of lost cells held the head back until this happened.
   * - resequencer
     - The entry ages of interface section 7.1 keep one RAM row of 104 bits
       per slot for 256 slots (``mqv_reseq_age``), written and read once a
       slot. At a ``LOSS_TIMEOUT`` of 1 the row being closed is used in the
       same cycle, a path through the newest-accept compare of eight lanes
       into the skip pick. The unit has not been synthesized since.
   * - reassembly, restart
     - The open packets of a restarted peer are dropped over 32 cycles per
       source after its quiet period. A cell of that peer released in those
       cycles drops its old packet with it and is counted once, where a cell
       after the drop would start a new run and be counted again. The peer
       sends only against a grant made after its quiet period, so no test
       reaches the case.
   * - egress credit scheduler
     - A loan that ends with no flow left to lend to keeps its cells in the
       lent part L_p until they are freed, because every decrease of U_p
       comes off L_p first (interface section 14.6). While O_p is at or
       above the share and the pool is used up, the port's ordinary grants
       then wait for up to 40 cells to drain, about 93 slots on a host port
       at 40% ``tready``. A trace of ``crd_small_bursty`` on two such ports
       found the state only in single slots. Taking decreases off O_p first
       while the port has no owner would end the wait, but the ordinary
       cells granted meanwhile can then open packets in the space that
       L_p still counts, and a later loan would find too little room to
       complete one of them. The lending model of interface section 15.9
       shows this deadlock, so the rule is kept. Taking decreases off O_p
       first only while L_p stays within the port's stored cells passes
       that model, but the stored cells would have to exclude cells that the
       resequencer holds back, which can open packets, and it is not built.
   * - credit accounting, provisioning
     - With the provisioning of the trans-diagonal target (W = 48,
       A(c) = 14, ``EGR_RATE`` 65535), the reference model with credit rules
       is 0.72% and 0.68% slower than the model without them at 0.6 and
       0.9 (``make measure``, ``transdiag_free``), so the credits still
       bind on a few cells. Which cells are held back was not found. The
       target of 10% is met.
   * - RAM wrapper
     - The behavioural single-port model keeps one written bit per word so
       that a word lost in power-down reads as X. Without ``MQV_FAKERAM`` a
       synthesis of it keeps these bits as flops.
   * - chassis testbench, core start-up
     - The test list runs every chassis test with ``+verilator+seed+1``.
       With ``+verilator+rand+reset+2`` and seeds 2, 3 and 4,
       ``chassis_dis_reset_order`` stops at time 0 on segmenter assertions
       (seed 2: core 5 channel 5, packet longer than the cell limit; seed 3:
       core 7 channel 4, end offered ahead of its cells; seed 4: core 7
       channel 5, packet longer than the cell limit). ``ci_uniform_30``
       stops at the same assertion with seed 2, so the test sequence plays
       no part, and with ``+verilator+rand+reset+0`` or ``+1`` and seed 2
       the run passes time 0. At time 0 the testbench drives every host
       channel idle (``tvalid`` low) from its initial blocks, holds
       ``rst_ni`` high until 1 ps so that every core sees a falling edge,
       and raises no clock edge before 1,302 ps. No transfer is offered
       before reset, so this is not a testbench fault. The assertion acts
       on the core's random state in an evaluation at time 0, before the
       reset has reached it. Case for the designer: stimulus, any chassis
       test with ``+verilator+rand+reset+2 +verilator+seed+2``; expected,
       no assertion of a unit in reset fires before ``rst_ni`` has been low
       for a clock edge; seen, ``mqv_segmenter.sv`` line 674 fails at time
       0 (chassis build of commit ``b8a6ac4``). The run of one ``+seed``
       also changes with the build: ``+seed=1`` of
       ``chassis_dis_reset_order`` hung on the chassis build before the
       progress counts and passes on the build with them.
   * - link sleep
     - A link learns of a static pick from the dispatcher's dequeue
       request. A request that the buffer manager holds across a slot start
       counts as a second pick, so the link stays awake one slot longer
       than it needs to.
   * - link sleep
     - A link that the arbiter core keeps awake for a full shift or a
       discharge in its window sends IDLE cells that carry the decision,
       but interface section 15.2 counts dedicated control cells only after
       a control wake, a row change or a restart, so these are not counted
       in ``LNK_CTRL_TX``.
   * - link sleep, protocol model
     - The Murphi model of interface section 15.9 wakes a link for a control
       cause and lets it send IDLE cells until it sleeps again. The SLEEP
       cell that carries the waiting messages after a wake for messages
       alone (interface section 15.2) is not in the model.
   * - link sleep
     - A grant or a request waits for a cell that goes anyway for up to
       ``CTRL_WAIT`` slots, and then wakes the link for ``WAKE_SLOTS`` slots
       and one SLEEP cell. At uniform 0.1 every pair carries a cell about
       every 18 slots in each direction, so these wakes are frequent
       (``chassis_pwr_sleep`` counts 11,089 dedicated control cells in 64
       links over its 3,000 slots of traffic and the drain).

4 Failing tests
===============

The tests of ``dv/tests/tests.txt`` that are known to fail are given in the
table below. A test that fails is listed here and in ``dv/tests/known_failing.txt``, where
its failure is reported as XFAIL and does not fail CI. A listed test that
passes is reported as XPASS and must then be taken off the list.
``chassis_rst_link_long`` of the long list now provisions credits toward the
down link, and its outage loses 269 cells of the pair against the more than
256 that its scenario needs (``make test_long``).

.. list-table:: Failing tests
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Case and cause
   * - ``chassis_pwr_sleep_rx``
     - Link 2 into core 7 is held silent past the RX sleep limit, goes down
       and comes up, and core 7 runs the link-up restart while its TX link
       6 toward core 5 sleeps. The TX monitor expects the first cell
       ``WAKE_SLOTS`` (2) slots after ``lnk_tx_sleep_o`` falls, as
       interface section 15.1 states, and sees the first RESTART cell in the
       slot in which it falls. Section 15.1 also gives RESTART precedence
       over SLEEP and WAKE, and section 15.4 starts the RESTART cells at
       s + 2 while the restart wake of section 15.2 enters WAKE only at the
       edge that follows the restart, so the two rules disagree for a
       sleeping link. The specification must settle which holds before the
       design or the monitor is changed. Every other check of the test
       passes.
   * - ``chassis_rst_reset_down``
     - Core 3 is reset while a link toward it is down for 300 slots. The
       credit counts at rest compared from the cut (``doc/test_plan.rst``
       section 7), which this test passed before the cut was built, fail
       for all 32 flows of pair 5 to 3. OM 3 has issued 3 grants more per
       flow than core 5 applied, while the balance of every VOQ (4) equals
       the grants that core 5 heard at its ports since its last void less
       its cells sent, and the delivery checks pass. The likely cause is
       the testbench, not confirmed by a rerun: it takes the cut once both
       ends have passed the end of a quiet period, but does not hold core
       5's quiet period toward 3 through the link outage (interface section
       15.4) and does not reopen the pair when OM 3 hears RESTART from core
       5 after the link comes up, so grants that OM 3 made and then voided
       are counted as issued in the pair's new counts.
   * - ``crd_stall_small``
     - The small build run of ``crd_stall`` (new). While port 2 of core 5
       is stalled, the other ports of core 5 deliver 97.7% to 100.4% of the
       bytes sent to them, 82 cells reach the stalled port against a cap of
       128, no counter of core 5 shows an overflow or a drop, and the
       stalled port delivers every byte after the stall. The check that
       every ready port with cells waiting receives a cell in every 100-slot
       window fails in 6 of 6,238 windows, all on other cores (core 1 ports
       1, 3, 4 and 6, core 6 ports 1 and 7), under uniform 0.3 traffic
       with every other host port always ready. The measurement runs of
       uniform traffic on the small build starved no port (section 2).
       Cause not found. The case of section 2, where every grant of an OM is
       a loan held by an owner whose cells do not come, was not looked for
       in these windows.

5 Waived mutants
================

``make mutants`` runs in CI on every row of the mutant table
(``dv/mutants/table.tsv``). Two rows survive their unit test and are waived
as equivalent in ``dv/mutants/waivers.tsv``, which is the most that the run
allows. They are listed below.

.. list-table:: Waived mutants
   :header-rows: 1
   :widths: 10 35 55

   * - Row
     - Fault
     - Reason
   * - M05
     - ``rtl/mqv_ibm.sv``, the bank loop of the cell RAM ports runs to
       ``b <= NumBanks``
     - The extra iteration reads and writes only entries past the last
       bank, which SystemVerilog ignores. The eqy run on ``mqv_ibm`` forms
       about 16,000 partitions and took about an hour, too long for CI.
   * - M43
     - ``rtl/mqv_dispatch_group.sv``, the staging renewal saturates at
       ``DeficitMax + CellCost`` instead of ``DeficitMax - CellCost``
     - Believed equivalent, not proved. A port is renewed only with a
       deficit of 0 or less, because only the pointer port holds a positive
       deficit and the last pick of a VOQ clears it. Deficit plus quantum
       less 240 is then at most 16,143, so the bound is never passed. eqy
       cannot show this without an invariant over every deficit register.

The last full run of ``make mutants`` used 4,618 s of processor time with a
cold compiler cache on the loaded build machine, about ten minutes at eight
jobs and the largest single cost of a CI run. The costs below remain.
``doc/test_plan.rst`` section 9.3 gives the processor time of every CI step.

.. list-table:: Mutant run costs
   :header-rows: 1
   :widths: 30 70

   * - Rows
     - Cost
   * - link (M14, M15, M17, M18, M44, M45)
     - About 40 of the 100 generated C++ files are recompiled, because each
       of the 64 TX instances of the link testbench carries the changed
       line (44 of 110 files for M14, 62 for M18), and M17 changes a class
       header. A row takes 120 to 290 s of processor time, 1,200 s in all.
       Verilated with ``-fno-inline`` and ``-fno-dfg``, M14 changes 5 of
       131 files and M18 32, but ``unit_link`` then fails from cycle 0
       (core 1 link 0 active in reset), so the options are not used. Which
       of the two changes the outcome was not found.
   * - egress buffer (M25, M26)
     - Each row changes a class header, so the whole unit is recompiled.
       With the test sequence at ``-O0`` the rows take 350 and 324 s of
       processor time, where each took about 620 s before. The unit is
       verilated with ``-fno-dfg``, which keeps M24 to 5 changed files
       (33 s of processor time).
   * - dispatcher and arbiter
     - Verilator itself takes 20 to 35 s of processor time per row.
   * - M11
     - The eqy proof takes about 230 s of processor time, on up to four jobs.
