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
is reported as XFAIL and does not fail CI. None of them has yet been seen to
complete on the RTL. The first chassis build on the RTL stopped in its first
clock cycle on a reset assertion of the link TX, which sampled flops that a
reset held low from time zero clears only at the first clock edge. That
assertion, and two of the same form in the segmenter and the egress buffer,
now start checking at the third edge of reset. The runs before that were made
against a stand-in for the core and say nothing about the RTL. A listed test
that passes is reported as XPASS and must then be taken off the list.

.. list-table:: Listed chassis tests
   :header-rows: 1

   * - Test
     - Reason listed
   * - ``chassis_latency``, ``chassis_lengths``, ``chassis_registers``,
       ``chassis_uniform``, ``chassis_uniform70``, ``chassis_uniform95``,
       ``chassis_bursty``, ``chassis_bursty60``, ``chassis_transdiag``,
       ``chassis_drops``, ``chassis_crc``, ``chassis_link_down``,
       ``chassis_reset``, ``chassis_reset_core``, ``chassis_reset_arb``
     - not yet seen to complete on the RTL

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
