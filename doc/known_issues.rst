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
     - ``mqv_credit``, ``mqv_ecs`` and ``mqv_ecs_port`` are built and pass
       their unit tests, but are not instantiated in ``mqv_core``. Header
       request and grant fields are sent as zero, cells leave without
       credits, and an egress buffer that runs out of space loses cells,
       counted in ``RSQ_NO_BUFFER`` (findings R3, R4, R6, S1, S4, S5, S6 at
       chassis level). The credit registers of section 14.9 take writes
       and commits, and their counters read 0. The resequencer and the
       egress buffer bring out the events that the scheduler counts, and
       the core leaves them unread. A wiring of both units and of RESTART
       into the core, with the model's credit rules and the credit and
       restart chassis tests, was built and run but is not in this release.
       It is the second parent of the merge "Keep the integration with its
       restart fixes in the history, not taken into the tree" (branch
       ``int3``). On that tree every test of this release passes except
       ``chassis_dis_reset_order``, which stops at the testbench's cycle
       watchdog (166,000 cycles) since the last three merges (the first
       cell of every link in slot S + 1, the credit monitor's rebase at
       link-down restarts, and the restart accounting of that test), with
       the cause not found. Of its new tests, ``chassis_rst_quiet``,
       ``chassis_rst_dis_drop`` and ``crd_small_bursty`` fail and the other
       16 credit and restart chassis tests pass (``dv/scripts/run_tests.sh``
       and a clean-clone ``.ci/run``).
   * - RESTART and the per-peer restart on link up (interface section 15.4)
     - A core reset alone, or an RX outage of more than 256 cells of one
       pair, leaves the peers' resequencers out of step until pair_seq wraps,
       and the cells lost in between are not counted (finding S2). The rules
       are specified and model-checked, and they rely on credits, so RESTART
       waits for credit accounting in the core. It is built and wired on the
       branch named above. ``QUIET`` has no effect,
       ``RSQ_QUIET_DROP``, ``RSQ_RESTART`` and ``LNK_RESTART_RX`` read 0 and
       interrupt status bit 10 is never set.
   * - link sleep (interface sections 15.1 to 15.3)
     - Every TX link is always awake and ``lnk_tx_sleep_o`` stays 0.
       ``PWR_CTRL.link_sleep``, ``SLEEP_IDLE``, ``WAKE_SLOTS`` and
       ``SLEEP_LEVEL`` have no effect, and ``LNK_SLEEP_SLOTS``,
       ``LNK_SLEEP_TX``, ``LNK_CTRL_TX`` and ``LNK_SLEEP_RX`` read 0. The
       measured load is built and reads in ``PWR_STATUS``. The sleep and
       wake state machine of one link, with the keep-alive and the RX sleep
       limit, is built in ``mqv_link_pm`` and passes ``unit_link_pm``, but is
       not instantiated: it needs hooks in the TX link for a quiet slot and
       the SLEEP cell type, and an input of the arbiter engine that holds
       orders while an arbiter link sleeps (finding R1). Its slot is the slot
       of its own phase 0, while the TX link takes a cell at phase 0 of the
       slot before, so the wiring must feed it one slot early and limit
       ``WAKE_SLOTS`` to 2. Finding R1 with
       sleeping links and the control wakes at the links (case S1) are not
       exercised in the chassis.
   * - clock gates of the TX and RX links and of the egress side of the
       host channels (interface section 15.7)
     - Not placed. ``CLK_HOLD`` and bits 7:0 of ``CLK_HOLD_UNIT`` have no
       effect, and bits 23:16 hold only the ingress side of each host
       channel. The gates of the ingress banks, the ingress side of the host
       channels and the arbiter engine are built, and ``unit_clkgate``
       compares gated and held copies of the host ingress and the arbiter
       cycle by cycle.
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
     - No path fails in the units timed. ``mqv_link_rx`` has +1,531 ps,
       ``mqv_reseq`` +704 ps, ``mqv_link_tx`` +690 ps, ``mqv_load_mon``
       +616 ps, ``mqv_pair_seq`` +580 ps, ``mqv_dispatch`` +307 ps and
       ``mqv_credit`` +201 ps. ``mqv_arbiter`` has -3,441 ps on two ends
       inside the engine's clock gate, which the flow built from the
       behavioural latch of ``mqv_clock_gate`` instead of the platform's
       clock-gate cell (``MQV_ASAP7_ICG`` is not defined in the flow), with
       +557 ps on its worst logic path. The synthesis of ``mqv_ibm`` and
       ``mqv_host_ingress`` did not finish in the runs recorded here (each
       was still in ABC after about an hour), and
       ``mqv_ecs``, ``mqv_regs`` and ``mqv_ebm`` were not run. The
       resequencer figure predates its per-source skip search.
     - The runs shared a machine at a load of 25 to 30 on eight cores, so
       each Yosys run got a fifth to a third of a core (the load monitor
       took 23 minutes for 4 minutes of processor time, the resequencer 68
       minutes for 15, credit accounting 63 minutes for 19). The synthesis of the egress buffer is dominated by
       its write allocator (``mqv_ebm_alloc``). Its lane-to-bank write
       select is built as eight chained 15,360-bit multiplexers, about a
       third of the unit's word-level logic, and needs a one-hot select per
       bank. The allocator alone maps to 212,250 cells in 18 minutes of
       processor time, and its path from ``wr_valid_i`` to ``pop_o`` keeps
       only 26 ps. The release selection and the skip search of the
       resequencer, and the admission sums of host ingress, were pipelined
       or restructured before any figure was taken (``doc/architecture.rst``
       section 4).
   * - at 10% uniform load, links asleep in at least 50% of link-slots
     - 0.00% (``make measure``, run ``uniform 0.1``)
     - link sleep is not built (section 1)
   * - ``.ci/run`` in under 15 minutes
     - 26 min 39 s on a clean clone on an 8-core machine, of which about
       9 minutes of builds, 3 minutes of tests and 12 minutes of
       ``make mutants`` (``.ci/run``)
     - The chassis model builds in 6 min 40 s and every chassis test takes
       under 72 s, but most of the time is gcc on the generated C++ of the
       units, and the mutant rows of the egress buffer and the link
       recompile much of their unit (section 5). Measured on two cores of a
       loaded machine, the link unit builds in 421 s and the egress buffer
       unit in 683 s of processor time, and a link mutant row takes 103 to
       181 s, of which 37 s are Verilator and the rest the recompile of
       every file of the changed module (``make unit``, ``make mutants``).
       A whole ``.ci/run`` on two cores was not made.

3 Weaknesses found by tests, probes and review
==============================================

The weaknesses below were found by the designers' probes and by reading the
design. None of them fails a test on main.

.. list-table:: Weaknesses
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Weakness
   * - ingress buffer manager
     - The seven-slot first-stage latency holds when no bank is asked for
       more than 4k + 4 reads over any k consecutive slots. Striped
       allocation never broke this in the tests, but an adversarial placement
       could delay a cell by a slot.
   * - host ingress, ingress buffer manager
     - Two packet ends per cycle cap packets of three beats or fewer on all
       eight channels at once below one beat per cycle per channel.
   * - egress buffer
     - Tokens stay in different banks, so one link's cells tend to share a
       bank. A lane whose bank runs empty while the other banks are pinned
       by tokens takes the token of a lane that has not written for seven
       cycles, one move every two cycles, and is without a token for two
       cycles meanwhile. When every lane writes often, no token moves, so
       free cells that all sit in banks pinned by busy lanes can still give
       ``RSQ_NO_BUFFER``. ``unit_ebm`` covers one receiving lane with the
       host ports stalled, not a chassis run with credits.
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
   * - arbiter, egress credit scheduler
     - Not timed yet. The follower's phase-3 path from the engine's
       order through the table update to the 128-to-1 view reads, and the
       egress scheduler's pool sum before its first grant, are the paths
       most likely to need another stage at 384 MHz. Credit accounting
       keeps +201 ps (section 2).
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
   * - Murphi models
     - The fabric message model does not cover the lent packet (S4). It
       takes about 220 seconds of its five minute limit, so S4 needs a model
       of its own. The control wake (S1) is covered by the restart model,
       within the limits listed in interface section 15.9.
   * - ingress buffer manager, bank sleep
     - The lateness bound of interface section 15.6 rests on the write wait
       of a burst into a small set. The demand rule does not bound the cells
       that one bank holds, so a rise of the demand by more than twice the
       set size within ``BANK_WAKE`` cycles, with the cells of many groups
       in one bank, can ask more than 4k + 4 reads of that bank in k slots
       and delay a cell further. It was not seen in ``unit_ibm`` or the
       chassis tests. Strict priority can also hold a delayed class-3 cell
       behind class-0 cells that joined after it, which the bound does not
       cover at high load with bank sleep on.
   * - power counters
     - ``BANK_WAIT_CYCLES`` counts the event that ``unit_ibm`` checks
       against the testbench's own count, but no test reads the register
       at 0xD40 in a core.
   * - RAM wrapper
     - The behavioural single-port model keeps one written bit per word so
       that a word lost in power-down reads as X. Without ``MQV_FAKERAM`` a
       synthesis of it keeps these bits as flops.

4 Failing tests
===============

A failing test stays in ``dv/tests/tests.txt`` and runs in every
``make test``, and is listed in ``dv/tests/known_failing.txt`` and here, so a
failure is reported as XFAIL and does not fail CI. A listed test that passes
is reported as XPASS and must then be taken off the list. No test is listed
in this release.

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
jobs. That is well above the three to four minutes that the CI time aim
leaves for it. It was not measured at eight jobs or on a quiet machine. The
costs below remain.

.. list-table:: Mutant run costs
   :header-rows: 1
   :widths: 30 70

   * - Rows
     - Cost
   * - link (M14, M15, M17, M18, M44, M45)
     - About 40 of the 100 generated C++ files are recompiled, because each
       of the 64 TX instances of the link testbench carries the changed
       line. A row takes 120 to 290 s of processor time, 1,200 s in all.
   * - egress buffer (M24 to M26)
     - Verilator's DFG pass adds or drops member temporaries, so a header
       changes and the whole unit is recompiled, at about 620 s of
       processor time per row and 1,860 s in all (40% of the run).
       Verilating the unit with ``-fno-dfg`` leaves the headers unchanged
       for M24 (5 files differ instead of 45), but the unit builds do not
       use that option yet.
   * - dispatcher and arbiter
     - Verilator itself takes 20 to 35 s of processor time per row.
   * - M11
     - The eqy proof takes about 230 s of processor time, on up to four jobs.
