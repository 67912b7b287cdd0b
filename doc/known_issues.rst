==========================
Moquegua-VOQ known issues
==========================

1 Features not built
====================

The units and functions below are part of the specification but not of this
release. Section 12 of ``doc/interface.rst`` gives the rules they will
follow.

.. list-table:: Features not built
   :header-rows: 1
   :widths: 35 65

   * - Feature
     - Effect in this release
   * - credit accounting and the egress credit scheduler
     - cells are sent without credits, so an egress buffer that runs out of
       space loses cells, counted in ``RSQ_NO_BUFFER`` (review findings R3,
       R4, R6, S1, S4, S5, S6)
   * - load monitor, central arbiter and discharge slots
     - dispatch is static only; the trans-diagonal throughput target at
       loads 0.6 and 0.9 cannot be met (section 2)
   * - RESTART and the per-peer restart on link up
     - a core reset alone, or an RX outage of more than 256 cells of one
       pair, leaves the peers' resequencers out of step until pair_seq wraps,
       and the cells lost in between are not counted (finding S2)
   * - link sleep, bank sleep and clock-gate control
     - every link and bank is awake; the power targets are not measured
   * - coverage, formal and layout targets (``make coverage``, ``make
       formal``, ``make pnr``, ``make synth``)
     - not run in this release

2 Missed targets
================

The targets below are missed, each with the figure measured and the make
target that measured it.

.. list-table:: Missed targets
   :header-rows: 1
   :widths: 35 25 40

   * - Target
     - Best figure
     - Reason
   * - trans-diagonal at 0.6 and 0.9: delivered at least 99% of offered
     - 82.9% and 70.0% in the reference model (``make sweep``)
     - static dispatch saturates at a load of 0.415; discharge slots are
       not built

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
   * - resequencer
     - The check path from the RX cell to the egress write is combinational
       through a 2048-to-1 present lookup and has not been timed.
   * - resequencer
     - One source can see up to eight events in one cycle. The counter
       events are drained one per cycle from saturating counts, so
       ``RSQ_LATE``, ``RSQ_DUP`` and ``RSQ_OUT_OF_WINDOW`` undercount if one
       source receives more than 63 of them faster than it drains them.
   * - egress buffer
     - Tokens stay in different banks, so one link's cells tend to share a
       bank, and a lane can go without a token for a short time when its
       bank is nearly empty.
   * - dispatcher
     - About 15,000 flops in a generic synthesis, most of them in the per-VOQ
       join bins.
   * - chassis simulation
     - One core compiles to about 320 MB of C++ in Verilator, so the chassis
       build takes most of the CI time.

4 Failing tests
===============

The chassis tests below are in ``dv/tests/tests.txt`` and run in every
``make test``, but are listed in ``dv/tests/known_failing.txt``, so a failure
is reported as XFAIL and does not fail CI. A listed test that passes is
reported as XPASS and must then be taken off the list.

The figures come from one chassis build of the RTL, run from all-zero initial
state, before the reset assertions were changed to start at the third edge of
reset (with random initial state that build stopped at the first clock edge).
In those runs the scoreboard found every admitted packet delivered once, with
its bytes, in order, and every ingress, link, resequencer and egress counter
matched the testbench's tallies, including the CRC and link-down loss cases.
Two faults remain.

.. list-table:: Failing chassis tests
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Failure
   * - ``chassis_latency``, ``chassis_lengths``, ``chassis_uniform``,
       ``chassis_uniform70``, ``chassis_bursty``, ``chassis_bursty60``,
       ``chassis_drops``, ``chassis_crc``, ``chassis_link_down``
     - Every DATA cell departs one slot earlier than interface section 6
       specifies: a lone cell leaves six slots after its packet's last beat
       instead of seven, so no cell departs in the reference model's slot.
       All their other checks pass.
   * - ``chassis_reset``, ``chassis_reset_core``, ``chassis_reset_arb``
     - A host beat presented through reset is not taken on the third rising
       edge after ``rst_ni`` rises, which interface section 2.1 requires;
       ``tready`` rises a cycle or more later. An APB access held through
       reset completes on the third edge as specified.
   * - ``chassis_registers``
     - passed in that build; listed until a run of the current build shows
       it passing
   * - ``chassis_uniform95``, ``chassis_transdiag``
     - not yet run on the RTL

The chassis simulation is slow: on a loaded machine an unoptimised build ran
at about 20 cycles per second, and ``chassis_lengths`` took 26 minutes, so the
documents' 15,000 plus 35,000-slot measurement mode has not been run on the
RTL.

5 Checks not in CI yet
======================

The mutant table (``dv/mutants/table.tsv``, 30 deliberate test bugs) was
drawn and committed before any run. ``make mutants`` runs it, but it is not
yet part of ``.ci/run`` because its first full run did not finish in this
release. Of the rows whose run finished, every one was caught by its unit
test except M05 and M11, where an extra loop iteration touches only entries
past the end of an array, so the mutant is equivalent (both waived in
``dv/mutants/waivers.tsv``), and M20, whose line was a redundant term of the
resequencer's timer restart and has been removed, so the row now reports its
line as gone. Rows M26, M27, M29 and M30 had not finished.
