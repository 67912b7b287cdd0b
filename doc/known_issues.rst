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
       chassis level). ``make lint`` reaches these modules only through
       their unit builds until they are instantiated.
   * - RESTART and the per-peer restart on link up
     - A core reset alone, or an RX outage of more than 256 cells of one
       pair, leaves the peers' resequencers out of step until pair_seq wraps,
       and the cells lost in between are not counted (finding S2).
   * - link sleep, bank sleep and clock-gate control
     - Every link and bank is awake. The power targets and finding R1 with
       sleeping links are not measured.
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
   * - trans-diagonal at 0.6 and 0.9: delivered at least 99% of offered
     - 82.9% and 70.0% with static dispatch in the reference model
       (``make sweep``)
     - static dispatch saturates at a load of 0.415. Discharge slots now run
       on the chassis, but ``make measure`` has not been run with them, so
       the target figures on the RTL are not measured yet
   * - chassis model built in under 8 minutes, ``.ci/run`` in under 15
       minutes, one 50,000-slot chassis run in under 15 minutes
     - not measured on an idle machine; with several other builds running
       the hierarchical chassis build took about 50 minutes
     - the figures of ``make chassis`` and ``make measure`` must be taken
       again on an idle machine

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
       bank, and a lane can go without a token for a short time when its
       bank is nearly empty. With credits, free cells that all sit in one
       bank can still give ``RSQ_NO_BUFFER`` when several cells arrive in
       one cycle.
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
   * - arbiter, credit units
     - Not synthesized yet. The follower's phase-3 path from the engine's
       order through the table update to the 128-to-1 view reads, and the
       egress scheduler's pool sum before its first grant, are the paths
       most likely to need another stage at 384 MHz.
   * - resequencer
     - An estimate outside the project flow (Yosys and OpenROAD placement,
       slow corner) gives the release selection about -2.3 ns and the
       loss-skip finder about -3.1 ns of slack, both single-cycle, and the
       path from an accept to the window update about -0.8 ns. A non-head
       cell inside a range marked for skipping that arrives before phase 2
       cancels the skip, which then lands one slot later with the shorter
       range; the specification gives that outcome only for a head cell.
   * - arbiter, specification
     - A reset of the arbiter core within five slots of an order whose
       copies so far all left in discharge slots leaves the decision with
       the fabric elements and one core only. Interface section 12.8 gives
       the outcome (the other cores' cells of that slot are misrouted,
       dropped and counted), and the same-shift check of the chassis
       testbench fails in that slot. No test reaches this case. The header
       has no spare bit to mark copies sent in discharge slots, which would
       close it.
   * - reassembly, class 3
     - Under strict priority class 3 waits up to about 4,300 slots at
       trans-diagonal 0.6 and 0.9 in the reference model, past the reset
       ``REASM_TIMEOUT`` of 1024 slots, so the loaded discharge tests set it
       to 4095.
   * - egress credit scheduler
     - Repeated requests keep grant entries pending, so a changed grant can
       wait a few slots behind repeats.
   * - Murphi models
     - The fabric message model does not yet cover the control wake (S1)
       and the lent packet (S4). It takes about 220 seconds of its five
       minute limit, so S4 needs a model of its own.

4 Failing tests
===============

The tests below are in ``dv/tests/tests.txt`` and run in every
``make test``, but are listed in ``dv/tests/known_failing.txt``, so a failure
is reported as XFAIL and does not fail CI. A listed test that passes is
reported as XPASS and must then be taken off the list.

.. list-table:: Failing tests
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Failure
   * - ``chassis_dis_td90``, ``chassis_dis_skew``
     - Every discharge check passes, but 12 cells of each run leave in
       another slot than the model's. In both, packets of one VOQ whose
       arrival slots differ by one joined in the wrong order (for example
       arrival 1935 ahead of 1934), which interface section 6.2 does not
       allow. The cause is thought to lie in the host ingress end arbiter,
       which grants waiting packet ends by round robin. Not fixed in this
       release.
   * - ``chassis_dis_late_copy``
     - The reference model starts after the test's lead change with the old
       lead in its history, so five decision fields differ, and it keeps
       picking into an unbounded static queue after late discharges, while
       interface section 12.5 stops the picks of a group when four of its
       cells wait. The cells of core 5, where every discharge is late, then
       leave in other slots than the model's. The model is to follow.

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
