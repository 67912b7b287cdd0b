=====================================
Moquegua-VOQ design review findings
=====================================

1 Method
========

The plan was reviewed before design work by reviewers who had no part in it
and read only the requirements and the plan. Each finding below is a concrete
case that breaks the plan as written. The plan was corrected before the RTL
was written, and each finding maps to the test or run that covers it. A
second review of the plan added the findings S1 to S6. Findings whose unit is
not built yet say so, and their rule is already written into the
specification (``doc/interface.rst``, sections 12 to 14).

A review of later changes to the specification, made from the requirements
and ``doc/interface.rst`` without the RTL, added the findings C1 to C7. It
covered the settling of a source, the loan owner and the free cell margin
(section 14.6), the host egress master (section 7.3), the egress cell held
ready per RX link (section 7.1), the growth and write cap of the bank set
(section 15.6) and the arbiter flag (section 12.3). C4 and C7 were closed in
the specification, and C6 by the read budget of section 15.6. The others are
not fixed yet and are listed in ``doc/known_issues.rst`` section 3.

A review of the sequence report added the findings D1 to D8. The report is
carried by IDLE and SLEEP cells and gives the stamp count of one VOQ and the
pair_seq at which it was read, so that the egress credit scheduler releases
the charge of cells lost in the fabric (section 14.6). The review was made
from ``doc/interface.rst`` (sections 5, 6.3, 7.1 to 7.4, 12.5, 14 and 15)
before the rule was written into it and without the RTL. D1, D2, D3, D5, D6
and D7 were fixed in the specification and the RTL, D4 was answered in the
text, and D8 states limits that are listed in ``doc/known_issues.rst``.

The skip up to the P of the last report (section 7.1) added the findings D9
to D14, from the report model and the chassis tests of a lost stream end.
Runs of the chassis testbench with bank sleep on added the finding E1, a
second case of C6 that the write cap of section 15.6 cannot reach.

The report model extended with restarts, quiet periods and skip notices
added the findings G1 to G5 (section 15.9). G1 and G3 are the two cases of
a lost stream end that D9 left open, and G2, G4 and G5 record the limits
of the rules that close them. A review of sections 7.1, 7.4, 14.6, 14.10
and 15.4 with those rules, made from ``doc/interface.rst`` without the RTL,
added G6 to G8, and the lending model extended with losses added G9.

A review of the skip up to P and of the read budget of section 15.6, made
from ``doc/interface.rst`` alone without the RTL or any run, added the
findings F1 to F7. F1, F2, F4 and F6 were fixed in the specification and
the RTL, F3 and F7 are answered in the text, and F5 is listed in
``doc/known_issues.rst`` section 3. The fix of F4 and F6 added H4, the
setup path that the budget put into ``mqv_dispatch``. A review of that fix,
the staging limit and the budget kept after bank sleep is switched off
(sections 6.2, 12.5 and 15.6), made from ``doc/interface.rst`` and a cycle
model of its text without the RTL, added H1 to H3. They were fixed by
letting the budget act in every cycle (section 6.4), with the reference
model of the testbench taking the budget's deferrals and refused staging
picks from the core. A review of that change, made from ``doc/interface.rst``
and a cycle model of eight banks without the RTL, added J1 to J7.

2 Findings
==========

The findings, their severity, the fix and the covering test are given in the
table below. Test names are entries of ``dv/tests/tests.txt``.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A sleeping TX link of the arbiter core misses every copy of a
       discharge decision, so one core and one fabric element keep the slot
       static while the others shift.
     - critical
     - A shift is a candidate only while every arbiter TX link is awake. A
       full diagonal wakes them first.
     - ``unit_arbiter`` (orders only on a full diagonal, never four
       discharge slots in a row); ``chassis_dis_bursty`` (full diagonals
       from bursts, same shift in every core and fabric element, no
       misrouted cell, with every link awake); ``chassis_pwr_sleep_arb``
       (full diagonals with at least four arbiter links asleep, same shift
       everywhere, no misrouted cell; with the hold removed in a scratch
       copy the fabric elements apply different routes)
   * - R2
     - With sleep allowed at any load, row changes and announcements meet
       sleeping links and become hundreds of dedicated control cells above 30%
       load.
     - critical
     - Links sleep only below a programmable offered load (default 0.2).
       Dedicated control cells are counted per link.
     - ``chassis_pwr_sleep`` (uniform 0.1 with link sleep, exact against
       the model); ``make measure`` counts dedicated control cells, which
       miss the target of zero at 0.3 (``doc/known_issues.rst`` section 2)
   * - R3
     - A VOQ deeper than 128 cells wraps mod-128 counters, reads as nearly
       empty and strands its cells.
     - critical
     - Full-width enqueue and pick counts per VOQ. The request carries a
       bounded cumulative count.
     - ``unit_ibm`` (VOQ past 128, 256 and 1000 cells, then drained);
       ``unit_credit`` (request count, wrap and acceptance window);
       ``crd_deep_voq`` (a VOQ past 1,000 cells keeps its request within
       W of its grants, then drains)
   * - R4
     - Copies of cumulative counts sent in a discharge slot arrive late on
       skewed links and move a grant backwards, so cells leave without credit.
     - critical
     - Request, grant and row are taken only from the pair's static path and
       only when ahead by 1 to 63.
     - Murphi message model (``make model``); ``unit_credit`` (values
       taken only from the static path and only 1 to 63 ahead);
       ``crd_dis_skew`` (discharge copies on slow links ignored, no pick
       without a credit)
   * - R5
     - A RESTART quiet period shorter than twice the one-way latency accepts
       a stale cell and an old grant.
     - critical
     - The quiet period exceeds twice the maximum one-way latency plus the RX
       pipeline. Request and grant fields are ignored in either side's quiet
       period.
     - Murphi restart model (fails with a quiet period of two slots);
       ``unit_restart`` (quiet length from ``QUIET`` and ``ARB_MAX_LAT``);
       ``chassis_rst_quiet`` and ``chassis_rst_core`` (stale cells dropped
       in the quiet period)
   * - R6
     - Egress reservations in flight leak when a peer restarts, until the
       egress buffer is fully reserved.
     - critical
     - Reservations in flight are kept per source and released and counted
       on RESTART.
     - Murphi message model; ``unit_ecs`` (reservations of a restarted
       source released); ``chassis_reset_core`` and
       ``chassis_rst_reserve`` (long list, ten resets, no leak)
   * - R7
     - Eight discharge cells in one single-port bank cannot all be read in
       one slot.
     - critical
     - Payloads are read when a cell enters a TX queue. Discharge picks are
       made early enough for eight reads from one bank, and writes avoid
       banks with reads pending.
     - ``unit_ibm`` (eight cells of one VOQ in one bank read within two
       slots); ``chassis_dis_one_voq`` (discharge slots of eight consecutive
       cells of one VOQ on every shift leave whole)
   * - R8
     - A lead shorter than the latency makes a late decision look 108 slots
       ahead. A lead decrease lets the arbiter re-decide an announced slot.
     - critical
     - A commit with a lead below the latency bound is refused. Followers
       take only targets within 64 slots. The quiet period after a lead
       change covers the longer lead.
     - ``unit_arbiter`` (window rule, late copy ignored, quiet period after
       a lead change); ``unit_regs`` (refused commit);
       ``chassis_dis_lead`` (lead change from 64 to 16 under traffic),
       ``chassis_dis_lead_refused`` (commits below the bound refused) and
       ``chassis_dis_late_copy`` (copies after their staging slot or their
       target)
   * - R9
     - Static cells overtake staged discharge cells by more than the loss
       timeout, which then skips fault-free cells.
     - major
     - Discharge picks are made at exactly T - S_prep. The loss timeout
       exceeds S_prep plus the skew plus the pipeline.
     - ``unit_reseq`` (timeout one slot under and one over); Murphi staging
       model; ``chassis_dis_skew`` (trans-diagonal at 0.9 with static cells
       on an 8-slot link and staged cells on 40-slot links, zero
       ``RSQ_LOST`` and ``RSQ_LATE``)
   * - S1
     - A grant waits for a cell that is going anyway, so an OM with no
       traffic of its own never returns it on a sleeping link, and a blocked
       VOQ stalls for good.
     - critical
     - A waiting grant wakes its link after CTRL_WAIT slots, and a repeated
       request makes the OM send its current grant again.
     - ``unit_credit`` and ``unit_ecs`` (repeat request resends the grant,
       control wake after ``CTRL_WAIT``); ``crd_lost_grant`` (grants lost
       for 300 slots, the wake count rises and the blocked VOQs drain, with
       every link awake); ``chassis_pwr_sleep_oneway`` (one-way traffic at
       low load with both links of the pair asleep, no VOQ left blocked)
   * - S2
     - An outage that loses more than 256 cells of one pair leaves the
       resequencer head behind the window. Later cells are dropped as late or
       out of window until pair_seq wraps, and the lost cells are never
       counted or their reservations released.
     - critical
     - When an RX link goes down, its core restarts the static pair and
       holds it quiet until the link is up. When the link comes back up,
       both ends of the pair run the per-peer RESTART procedure.
     - Murphi restart model (``make model``), which also found that an
       outage starting while the receiver sleeps needs the keep-alive and RX
       sleep limit of interface section 15.3; ``unit_restart`` (link-up
       restart); ``chassis_rst_link_short``, ``chassis_rst_reset_down`` and
       ``chassis_rst_link_long`` (long list, more than 256 cells of one
       pair lost), which now fails its scenario check because the pair is
       held quiet from the start of the outage and credits stop the cells
       toward the down link after 98 (``doc/known_issues.rst``)
   * - S3
     - A loss of exactly 64 cells of one flow keeps flow_seq in step, so
       reassembly splices two packets into one that looks good.
     - major
     - The resequencer counts skipped cells per source, and reassembly drops
       the open packet when 64 or more were skipped since the flow's previous
       cell.
     - ``unit_ebm`` (skip of 64); ``unit_reseq`` (skip count)
   * - S4
     - Per-cell grants rotating over 256 flows of 20-cell packets fill the
       egress buffer with partial packets, so nothing completes and nothing
       more can be granted.
     - critical
     - One maximum-size packet of space per port is withheld from ordinary
       grants and lent to one open packet at a time.
     - ``unit_ecs`` (lending); ``crd_one_om`` (20-cell packets of all 256
       flows into one OM on the 512-cell build)
   * - S5
     - A host port that holds tready low gathers every egress cell and
       blocks the other seven ports.
     - major
     - Reserved plus stored cells per port are limited, and each port has a
       guaranteed share.
     - ``unit_ecs`` (cap and share); ``crd_stall`` (long list, one port
       stalled for 10,000 slots)
   * - S6
     - Pacing grants in cells holds two-cell 300-byte packets to 67% of line
       rate, and 64-byte packets need more than one grant per slot.
     - major
     - Pacing counts bytes with a refund on arrival, and a port may grant
       twice per slot.
     - ``unit_ecs`` (pacing in bytes, two grants per slot);
       ``crd_short_pkts`` (300-byte packets at line rate on every port)
   * - C1
     - On the 4,096-cell build every port holds open packets in its share and
       the pool, the pool is full to within 7 cells, and the owner flow of
       each port has one ordinary cell of a 40-cell packet. The eight ports
       lend in step. The free cell condition of 24 fails once the loans pass
       296 cells, with 38 lent per port, so every owner still lacks one cell,
       nothing drains and no grant is made again. With the former margin of
       16 the loans reach 39 per port and the packets complete.
     - hang
     - none yet
     - none yet, listed in ``doc/known_issues.rst``
   * - C2
     - On the 512-cell build (A(c) of 0) the loan owner f of port p has an
       open packet, and its next 64 cells are lost in the fabric without a
       link-down. Its source sends one cell of another flow and then nothing
       for f, so the 64 cells are skipped and the source settles. G_f mod 64
       equals the expected value, so f stays open and is kept as owner with
       no room in its request. The next time no ordinary grant of p fits, p
       lends nothing and its open packets wait until the source sends f again
       or restarts.
     - hang
     - none yet
     - none yet, listed in ``doc/known_issues.rst``
   * - C3
     - The owner of port p has 39 lent cells of a 40-cell packet stored and
       its eop is lost. Its source sends one cell of another flow and
       settles. The settle ends the owner, but the 39 cells stay in the open
       packet at reassembly and in L_p, so the next owner can borrow one
       cell. While no ordinary grant of p fits, p grants at most that cell
       until the reassembly timeout drops the packet, about
       ``REASM_TIMEOUT`` slots later. Section 14.6 states that every lent
       cell belongs to a complete packet or to the owner.
     - performance
     - none yet
     - none yet, listed in ``doc/known_issues.rst``
   * - C4
     - Source x has lost cells in K(x, p). Its last accepted cell is
       released in cycle c and a restart of x is pulsed in cycle c. In cycle
       c + 1 the settle condition holds on the counts up to cycle c, and the
       restart clears the state of x. Both rules take K(x, p) from U_p, and
       section 14.6 does not say that only one of them acts. Taken twice,
       U_p falls below the port's stored cells and the pool is overbooked.
     - spec ambiguity
     - The design already blocks a settle in the cycle of a restart pulse
       and in the cycle after it. Section 14.10 now says that K(x, p) is
       taken once.
     - none yet
   * - C5
     - With bank sleep on and ``BANK_WAKE`` 7, cells for OMs that grant
       nothing fill banks 0 to 6 to 1,024 cells and leave room in bank 7. At
       rest D is 0, so the set shrinks to bank 0. A 64-byte packet then
       arrives in phase 0 of a slot. Each slot start finds one more full
       bank (A - O + 1 is A + 1), so bank 7 joins the set at the seventh slot
       start and the cell is written 28 cycles after its beat, against
       ``BANK_WAKE`` + 16 = 23 cycles in section 15.6.
     - performance
     - none yet
     - none yet, listed in ``doc/known_issues.rst``
   * - C6
     - With bank sleep on, ``BANK_WAKE`` 48 and a set of bank 0 alone, six
       channels start 16-cell packets to six OMs with credits provisioned.
       D = 6 takes the set to three banks. One of three is awake, more than
       a quarter, so no write cap applies and bank 0 takes the first eight
       cells of each packet. Once the packets join, the six groups ask bank 0
       for six reads per slot for eight slots, 48 against 4k + 4 = 36, and
       picked cells miss slot p + 4. Section 15.6 excepts only cells waiting
       for credits in a set of one or two banks.
     - performance
     - The read budget of section 15.6 defers the picks that would find
       more than seven requests ahead of them, so every picked cell keeps
       slot p + 4.
     - ``chassis_pwr_banks_six_burst``, ``chassis_pwr_banks_wake_sweep``
   * - C7
     - A host master picks its next packet in the cycle after it reads the
       last cell of the previous one. In that cycle the eop of a class 0
       packet joins while a class 3 packet waits complete. Section 7.3 orders
       only packets that complete later than the pick, and section 11 gives
       no outcome, so the reference model and the design may send either
       first.
     - spec ambiguity
     - Section 7.3 and the table of section 11 state the design's outcome:
       a pick sees only packets whose eop joined before its cycle.
     - none yet, listed in ``doc/known_issues.rst``
   * - D1
     - An outage restarts the pair from x at core j. The flush of x's window
       (128 present and 128 missing entries) outlasts j's quiet period by
       about 66 slots. After the quiet period j grants the allowance of flow
       f, x sends four cells of f (pair_seq 0 to 3) and then an IDLE cell
       whose report gives s = 4 and P = 4. The report is taken, because
       request fields of x are taken again, and the flush head still runs in
       the old numbering. When the flush head reaches 4, e_f is still 0
       because releases of x are ignored, so n = 4 is taken from U_p and
       K(x, p) while the four cells are in flight. Each of them accepted
       after the flush lowers K(x, p) again, and U_p falls below the cells
       that the port holds.
     - over-release
     - Fixed as proposed (sections 14.6 and 14.10, ``mqv_ecs``). A report of x is neither taken nor held from the
       restart pulse of x until the first cell of x accepted after the quiet
       period, the span in which section 14.10 ignores the releases and
       losses of x.
     - ``unit_ecs`` (report in a quiet period), ``rpt_restart_flush``
   * - D2
     - On the 512-cell build (A(c) of 0) the tail cell of flow f at
       pair_seq 12 is lost, cell 13 of another flow of x is accepted and 12
       is skipped. The report of f (s counts cell 12, P = 14) is held while
       the release of cell 13 waits for a release lane. Once 13 is released,
       the resolution and the settle of x both hold in cycle c on the events
       up to c - 1. The resolution takes n = 1 from U_p and K(x, p), and the
       settle takes the K(x, p) that still counts that cell, so U_p loses it
       twice. A resolution in the cycle that clears the state of x after a
       restart pulse does the same.
     - over-release
     - Fixed as proposed (section 14.6, ``mqv_ecs``). A settle of x and a restart pulse of x drop x's
       report in their own cycle, so no report of x is resolved in the cycle
       of a settle or in the cycle that clears the state of x.
     - ``unit_ecs`` (report and settle in one cycle), ``rpt_settle_same``
   * - D3
     - Cells of flow f with flow_seq 0 to 4 take pair_seq 100 to 104 and all
       arrive, and the report gives s = 5 and P = 105. The release of 104 is
       presented in cycle c - 1, so H_x = 105 and D_x hold and the report
       resolves in cycle c. Under section 14.8 that release counts from
       cycle c + 1, and the rule does not say which events e_f includes. Read
       then, e_f is 4 and n = 1 is taken. The release then finds e_f = 5 and
       counts a gap of 63, and the next report of f gives
       n = (5 - 69) mod 128 = 64, so U_p falls 128 cells too low.
     - over-release
     - Fixed as proposed (sections 7.1 and 14.6, ``mqv_reseq`` and ``mqv_ecs``). The resolution reads e_f, K(x, p) and the counts of
       unused grants after every event presented up to cycle c - 1, as the
       settle does. D_x is low from the read of an entry of x until its
       release is presented.
     - ``unit_ecs`` (report with releases on their way), ``unit_reseq``, ``make model`` (rule switch ``WAIT_DRAIN``)
   * - D4
     - A discharge slot brings cells of x with pair_seq P - 4 to P + 3 on
       eight links, and the report of f, whose tail cell at P - 6 was
       skipped, is held. Their releases follow one another, so when the head
       reaches P the release of P - 1 is still in the read pipeline and D_x
       is low. In the next cycle the head is P + 1 and the report is dropped.
       A skip that covers P, or another source that takes the one resolution
       of the cycle, drops the report the same way. The lost cell stays
       charged until a later report of f meets the head exactly.
     - leak
     - Not taken. Section 14.6 drops a report that the head passes, and a later report replaces it. Once the pair has no DATA on its way the head stays at the P of every later report, so the cells stay charged only while the pair keeps sending. The fix below was proposed and is not built. The resequencer does not release or skip the entry at
       P of a source with a held report until the report is resolved. A skip
       that covers P stops at P and goes on once the report is resolved.
     - ``unit_ecs`` (report passed by the head), ``make model`` (rule switch ``DROP_PASSED``)
   * - D5
     - The tail of flow f of x is lost and its VOQ is idle, so its request
       count no longer changes. Another VOQ of the pair is credit bound, the
       pair sends IDLE cells between its DATA cells, and each grant applied
       changes that VOQ's request count. A pending entry is chosen before any
       entry that is not pending, so every IDLE cell names the busy VOQ and f
       is not reported while it runs. With no entry pending the pointer
       still advances at each DATA cell, so a pair that sends DATA and IDLE
       in alternate slots names only 16 VOQs. The internal pair advances it
       in every slot, so link 0 asleep reports only the VOQs that its
       keep-alive period lands on. An idle pair whose link sleeps reports a
       VOQ once in 32 keep-alive periods, not once in 32 slots.
     - leak
     - Fixed as proposed (section 5.1, ``mqv_link_tx``). The report names the VOQ of a pointer of its own for
       each pair, which advances by one at each cell with a report that link
       TX reports sent. The report period of a sleeping link is stated.
     - ``unit_link``, ``rpt_busy_voq``
   * - D6
     - Port p is at its share with the pool full, and its owner f has a
       30-cell packet open on lent grants. Earlier 64 cells of f were lost at
       once without a link-down, and the release after them counted no gap,
       so e_f is 64 short. A report of f now resolves with n = 64 and marks
       f not open. The owner passes on once f's due is 0, and the next cells
       of f are in sequence and without sop, so f is not open again before
       its eop. The packet can only complete on ordinary grants, which do not
       fit, and the reassembly timeout does not run for it unless x skips
       again, so the packet and the space it holds wait for good.
     - hang
     - Fixed in section 14.6 and ``mqv_ecs``. A resolution leaves the open
       state as it is, and the flow closes when reassembly drops its open
       packet by the timeout (G9). A settle closes the flow only when its
       count moves by other than a multiple of 64, because a multiple of 64
       is a loss that an earlier release of the flow has already passed.
     - ``unit_ecs``, ``rpt_owner_64``
   * - D7
     - Sections 5.1 and 15.3 give 0 for the header fields that the report
       reuses, and section 14.6 keeps a 6-bit expected value. The stamp at
       the TX-queue push does not exclude a cell toward x that reaches a TX
       queue in the quiet period. Section 15.4 drops it without pair_seq or
       flow_seq, and stamped it would add one to s that no grant of the new
       pair state backs. The rule does not say whether P and N_v are read
       before or after a stamp of the same cycle, and it leaves open whether
       a report that loses the one resolution of a cycle is kept.
     - text
     - Fixed as proposed (sections 5.1, 14.6 and 15.3, ``mqv_link_tx`` and ``mqv_pair_seq``). The report fields go into the header table of section
       5.1 and into section 15.3, and the 7-bit e_f into section 14.6. Cells
       dropped under section 15.4 are not stamped. Both counts are read
       before the stamps of their cycle, and a report not resolved in its
       cycle is kept.
     - ``unit_link`` (stamp in the load cycle)
   * - D8
     - A pair whose static link sends DATA in every static slot carries no
       report. The lost tail of a flow, or 64 cells lost at once, then stays
       charged while the pair is busy, which is the load at which the port
       needs the space. The lost tail of a whole pair (no later DATA cell, so
       no skip) stays in F_x and blocks every later report of x. Both limits
       are stated with the rule but not in section 14.6.
     - leak
     - The second limit is fixed by D9. The first is stated in section 14.6
       and listed in ``doc/known_issues.rst`` section 3, not fixed. If it must
       go, a static slot that has carried no report for 64 slots sends an
       IDLE cell with one, at the cost of the fixed departure slot of section
       6.3.
     - ``crd_lost_busy_pair``
   * - E1
     - With bank sleep on and ``BANK_WAKE`` 48, six channels start 16-cell
       packets to six OMs that grant nothing, into a set of bank 0 alone.
       The cells wait for credits, mostly in bank 0, and the set shrinks
       back to one bank. When the six OMs grant together, the six groups
       pick from bank 0 in every slot, six reads per slot against four, and
       a picked cell misses slot p + 4. No write placement can prevent it,
       because the grants may come for any groups at any time.
     - critical
     - The read budget of section 15.6 counts the requests that wait in the
       buffer and lets a static pick find at most seven ahead of it. The
       other picks are deferred, with a rotating pointer so that deferred
       groups go first.
     - ``chassis_pwr_banks_six_held``, ``chassis_pwr_banks_six_held_small``,
       ``unit_dispatch`` (budget phase against a model of the rule)
   * - D9
     - Source x sends 64 one-cell packets to port p, the fabric loses all of
       them, and x sends no further DATA cell to the core. Nothing skips
       them, so they stay in F_x, every report of x waits, and port p grants
       nothing. The report model without the rule below shows it: the last
       cell is lost, the source stops and the charge is never released.
     - leak
     - Fixed in section 7.1 and ``mqv_reseq``. The resequencer keeps the P
       of the last report of each source, and with no entry present and P
       1 to 256 beyond a missing head the loss timer runs and the skip ends
       at P.
     - ``crd_lost_end``, ``crd_lost_end_allow`` and their 512-cell builds;
       ``unit_reseq`` (lost end of a stream)
   * - D10
     - A skip up to P taken before every cell below P has landed covers a
       cell still in flight, which then arrives behind the head (report
       model with the skip allowed at once).
     - loss
     - The skip waits ``LOSS_TIMEOUT`` slot starts from the report, which
       exceeds the staging time plus the skew (section 7.1).
     - ``unit_reseq`` (lost end of a stream at a timeout of 48 slots)
   * - D11
     - A skip that passes P covers the position of the next cell stamped,
       which then arrives behind the head (report model with the skip one
       entry past P).
     - loss
     - The skip stops at P, and a P that the head has reached or passed is
       dropped, so an old P never aliases after the pair_seq wraps.
     - ``unit_reseq`` (lost end of a stream with a stale report, and across
       the wrap)
   * - D12
     - All 256 entries from the head are lost and P is the head plus 256,
       whose window index is the head's own, so a search for P finds the
       head and skips nothing.
     - leak
     - The stop bit goes one entry back, so 255 entries are skipped and the
       last one a timeout later.
     - ``unit_reseq`` (lost window at the end of a stream)
   * - D13
     - Every cell of the first DATA stream after a restart is lost. Reports
       of the source are not taken until a cell is accepted, so the cells
       stay in F_x until the next cell of the source.
     - leak
     - Fixed by the restart wait of section 7.4 (G1).
     - see G1
   * - D14
     - The timer starts at a report whose P lies beyond a lost head, and a
       later report raises P while it runs. The skip then covers cells sent
       just before the later report, which may still be on their way. The
       report model abstracts the timer and misses this, and
       ``crd_lost_end`` showed the skip 12 slots after the report that
       covered the last lost cell, with ``LOSS_TIMEOUT`` 20.
     - loss
     - With no entry present, a report that brings a new P restarts the
       timer (section 7.1).
     - ``unit_reseq`` (lost end of a stream); ``crd_lost_end`` (not rerun
       after the fix)
   * - G1
     - The first DATA stream of x after a restart, or after power-up, is
       lost whole and x then sends only IDLE cells. Under the former rule
       neither the resequencer nor the scheduler takes a report of x until
       a cell of x is accepted, so the cells are never skipped and stay in
       F_x and charged to their port. The report model with that rule shows
       it with one lost cell.
     - leak
     - Fixed in sections 7.1, 7.4, 14.6 and 14.10, ``mqv_reseq`` and
       ``mqv_ecs``. Both units take reports, and the scheduler losses and
       releases, from the end of one restart wait that the resequencer
       keeps and whose report decode it passes on.
     - ``unit_reseq`` (report after a restart, first stream after a restart
       lost whole), ``unit_ecs`` (reports in a quiet period)
   * - G2
     - A report that x sent before its restart arrives after the quiet
       period and is taken under the wait of G1. Its count and P belong to
       the earlier pair state, so its resolution releases more cells than
       the flow has charged (report model with the quiet period allowed to
       end while cells and reports of the earlier epoch are in the fabric).
     - over-release
     - None needed. The quiet period exceeds twice the latency bound plus
       the RX pipeline (section 15.4), so no cell or report of the earlier
       epoch arrives after it. The wait of G1 rests on that bound.
     - ``dv/murphi/mqv_report.m``, which assumes the bound. No test sends
       a report past the quiet period.
   * - G3
     - The last cells of a stream, eop included, are lost and the source
       sends only IDLE cells. The skip up to P releases no entry, so
       reassembly never sees the source's new skip count, the open packet
       is never timed out and its stored cells hold the port's space
       (report model without the notice).
     - hang
     - Fixed in sections 7.1 and 7.2, ``mqv_reseq`` and
       ``mqv_ebm_reasm``. A skip that ends at a missing entry sends a skip
       notice with the source's skip count on a release lane, and the
       timeout starts from it.
     - ``unit_ebm`` (end notice), ``unit_reseq`` (lost end of a stream and
       its other end-skip cases, which expect each notice)
   * - G4
     - The flush of x outlasts the quiet period while reassembly holds the
       release queue. If the wait of G1 ended with the flush itself, flushed
       releases still queued would reach the scheduler after its state of x
       was cleared and count gaps against an expected count of 0, taking
       cells from U_p that the restart had already taken.
     - over-release
     - The wait also lasts until every release of the flush has passed the
       release handshake (section 7.4).
     - ``unit_ecs`` (restarts under traffic), ``unit_reseq`` (restarts
       under traffic with backpressure)
   * - G5
     - A skip notice counted as a release would clear D_x, delaying a
       resolution, and would be taken by the scheduler as a release of flow
       (x, 0, 0) with a flow_seq gap.
     - over-release
     - The scheduler passes over notices and D_x does not count them
       (sections 7.1 and 14.6).
     - ``unit_reseq`` (head and drain flag tests with end skips)
   * - G6
     - x restarts and its flush outlasts the quiet period. The flush ends in
       cycle t with its last releases still queued, because reassembly is
       not taking releases, and DATA drops of x stopped at t. A new-epoch
       cell of x is accepted at t + 1, and its release passes the handshake
       inside the restart wait, where the scheduler ignores it. The
       accepted-not-released count of x stays 1, so x never settles, and the
       next release of the flow counts a gap that takes a delivered cell
       from U_p.
     - over-release
     - Fixed in section 7.4 and ``mqv_reseq``. DATA cells of x are dropped
       and counted in ``RSQ_QUIET_DROP`` until the restart wait ends, and
       their positions are skipped after it.
     - ``unit_reseq`` (restart wait held past the flush)
   * - G7
     - Core c resets while peer x sends IDLE cells whose report P is about
       100. The text tied the report blackout to a restart pulse, and a
       core reset gives none, so c could take P = 100 in its first quiet
       period, skip 0 to 99 and later drop the new epoch of x as late or
       out of window.
     - loss
     - Section 15.4 states that a core reset gives a restart wait for every
       peer from reset to the end of its first quiet period, and 7.4 refers
       to it. Every peer is quiet from reset in ``mqv_restart``, and the
       resequencer's quiet level now resets to 1, so the wait also covers
       the cycle after reset before the level follows.
     - ``unit_reseq`` (core reset, reports of an earlier epoch)
   * - G8
     - Source 2 flushes a window of 128 present entries while source 5
       skips up to P. The text gave the flush both lanes first and the
       notice the second lane first, with no outcome, and the nine-cycle
       notice bound and the 648-cycle flush bound cannot both hold.
     - text
     - The notice takes the second lane also against a flushing source, as
       ``mqv_reseq`` does. The flush bound of section 7.4 adds one cycle per
       notice in the flush, 704 cycles with the reset ``LOSS_TIMEOUT``.
     - not run; ``unit_reseq`` has no flush that meets a notice
   * - G9
     - A loan owner at the cap loses the lent cells at the end of its
       stream while its source still holds the rest of the packet. The skip
       up to P resolves the report with a lost tail, which closed the flow,
       so the loan passed to another flow and the owner's remaining cells
       were never granted while the port stalled (``crd_lost_owner``, and
       the lending model with the former rule: a stored packet whose flow
       is no longer open). Keeping the flow open alone would hold the loan
       for good once the source sends nothing more (the lending model
       deadlocks).
     - hang
     - Fixed in section 14.6, ``mqv_ecs``, ``mqv_ebm_reasm`` and
       ``mqv_core``. A resolution leaves the open state as it is, and a
       reassembly timeout drop closes the flow, so the port gets the loan
       back within ``LOSS_TIMEOUT`` + ``REASM_TIMEOUT`` + 64 slots of the
       first report beyond the loss. A settle still closes the flow (see
       ``doc/known_issues.rst``).
     - ``dv/murphi/mqv_lend.m``; ``unit_ecs`` (owner's report);
       ``crd_lost_owner``, ``crd_lost_owner_small``
   * - F1
     - A report with P = 100 starts the timer of a lost head 99 with no
       entry present. A discharge then sends cells 100 to 107, cell 103 on
       the static link and cells 100 to 102 on links 30 slots slower, and no
       IDLE slot on the static link carries a new P before cell 103. The
       timer reaches ``LOSS_TIMEOUT`` 4 slots after cell 103 arrives and
       skips 99 to 102, three fault-free cells that then arrive late.
     - loss
     - Fixed in section 7.1 and ``mqv_reseq``. While no entry is present, the
       cycle in which a cell is accepted restarts the timer, as a new P
       does (D14), so the skip waits a full timeout from the first later
       cell, as it does without a report.
     - ``unit_reseq`` (its model restarts the timer with the first cell
       into an empty window); no test sends the discharge of the case
   * - F2
     - A restart pulse arrives while a skip is marked and not yet in effect.
       The text did not say whether the skip still takes effect, and
       ``RSQ_LOST`` differs by up to 255 between the two readings.
     - text
     - Section 7.1 states that the pulse cancels the marked skip, as the RTL
       does.
     - ``unit_reseq`` (report after a restart)
   * - F3
     - A resolution takes back only the flow that its report names, so the
       lost tail of a flow waits for a report that names its VOQ, up to 32
       reports later. At P = H + 256 the resequencer holds the P in use while
       the scheduler drops a held report as behind the head.
     - text
     - Neither leaks a count. The skip of D12 leaves the last entry to a
       second timeout, after which the head is 255 behind P and both units
       agree.
     - ``unit_reseq`` (lost window at the end of a stream)
   * - F4
     - Staging picks are counted in the read budget but never deferred.
       Three in-time discharges in consecutive slots, with the cells of their
       groups in bank 0 of a set of one bank, add 24 requests in 16 cycles,
       so a staged cell can be read after the link takes it.
     - bound violated
     - Fixed in sections 12.5 and 15.6, ``mqv_dispatch`` and
       ``mqv_dispatch_group``. A staging pick in staging cycle j is made only
       while A' + j is at most 16, so its read finds at most 15 - j requests
       ahead of it, and the first pick refused ends the staging. The links
       without a pick send IDLE fill and the cells stay in their VOQs.
       Holding back static picks instead would not cover the requests that
       wait from earlier slots, and 24 staging reads alone fill bank 0 up to
       the last cycle of the third slot.
     - ``unit_dispatch`` (every request read by a stand-in buffer of one
       bank, one per cycle, with runs of three discharges, checked against
       its deadline, and the same buffer without the budget reading late)
   * - F5
     - A group deferred once in slot p, whose only eligible cell is of class
       3, then has a class 0 packet of 60 cells join. The class 3 cell leaves
       60 slots after its slot of section 6, against L + e = L + 1.
     - bound violated
     - Not fixed, listed. Sections 6.4 and 15.6 say that strict priority
       can keep a delayed cell of a low class behind cells of a higher class
       that join after it, and give no bound for it.
     - none
   * - F6
     - Software clears ``PWR_CTRL.bank_sleep`` while the credited cells of
       many groups are held in bank 0. The budget stops acting, eight picks
       a slot ask bank 0 for reads, and picked cells miss slot p + 4 until
       the bank drains.
     - bound violated
     - Fixed in section 6.4 and ``mqv_dispatch``. The budget acts in every
       cycle (H1), so a change of ``PWR_CTRL`` does not change it.
     - ``chassis_pwr_banks_six_off``
   * - F7
     - After three stagings in a row the wait count can leave the budget at
       0 and then 1, so a group is deferred in more than two slots in a row,
       against the text.
     - text
     - The bound of two deferred slots in a row holds outside discharge
       staging, as the text says. Within it no fixed bound on e is given.
     - ``chassis_pwr_banks_six_burst``
   * - H1
     - With ``PWR_CTRL`` 0 from reset, ``CRD_ALLOW`` 0 and six OMs granting
       nothing, one channel sends three rounds of a one-cell class 0 packet
       and a seven-cell class 3 packet to each of the six OMs. Nothing is
       read, so the write rotation places all 18 class 0 cells in one bank.
       Once the OMs grant, the six groups pick class 0 in three slots in a
       row, six requests a slot on that bank, and the last reads of the
       third slot come after the cells' departure slot. With three in-time
       discharges in a row, staged reads come late as well.
     - bound violated
     - Fixed in section 6.4, ``mqv_dispatch``, ``mqv_dispatch_group`` and
       ``mqv_ibm``. The budget counts every request as if it were on one
       bank, so it holds wherever the cells are held, and it now acts in
       every cycle. It also defers picks where the banks are spread, so the
       reference model takes the deferred slots and refused staging picks
       from the core and checks what the text leaves to check of them. A
       budget counted per bank would defer less, but needs the bank of each
       picked cell when the pick is made, which is known only after the
       cells before it in its VOQ have been read.
     - ``chassis_pwr_banks_gather_static``, ``chassis_pwr_banks_gather_stage``
   * - H2
     - The budget ends a staging toward OM j after five picks. Section 12.1
       gives the count of W(T - 5, j) without all the staging picks, and
       section 15.6 says only that the row bit of slots T - 5 and T - 4 can
       differ, so the reference model cannot give the row field of the cells
       sent in T - 2 and T - 1 or the orders made from them.
     - model gap
     - Fixed in section 12.1. W(T - 5, j) and W(T - 4, j) exclude the picks
       that the staging would make if it ran to its end, unless it ended in
       a staging cycle before phase 1 of the slot, and the reference model
       does the same with the refusal cycle taken from the core.
     - ``chassis_pwr_banks_six_stage`` (row fields checked against the
       model)
   * - H3
     - Bank sleep on, groups 1, 4 and 5 hold their cells in bank 0, and
       in-time discharges toward OMs 1, 4 and 5 come close together. The
       budget ends three stagings of group 5 early and never defers it, so
       e is 0, yet its cells depart up to 12 slots after the slot section 6
       gives, beyond L + e with L = 10 (a cycle model of the section 15.6
       text).
     - bound violated
     - Fixed in sections 6.4 and 15.6. The bound L + e is gone. Departure
       slots follow section 6 with the deferrals and refusals taken as
       given, and the bound L of bank sleep counts from those slots.
     - ``chassis_pwr_banks_six_stage``, ``chassis_pwr_banks_six_off``
       (departures checked against the model)
   * - H4
     - With the read budget, ``make synth`` of ``mqv_dispatch`` (commit
       ``89b59ba``) fails by 7.3 ps on 12 ends, on a path of 52 levels from a
       group's ``avail_q`` through the staging pick into a VOQ count of the
       join. A staging limit formed from the queue count of the same cycle
       (``43fcf5f``) fails by 53.4 ps on 71 ends from the ``deq_queued_i``
       port.
     - timing
     - Fixed in ``mqv_dispatch_join``, ``mqv_dispatch`` and
       ``mqv_dispatch_group``. The pick enters a visible count as a borrow
       over the precomputed sum, the staging limit takes the queue count of
       the cycle before from a register, and the staging total is summed in
       two cycles, which ``596cc6c`` (-15.3 ps on 28 ends) showed to be
       needed. Commit ``d40284a`` has +69.3 ps and no failing end.
     - ``make synth SYN_DESIGNS=mqv_dispatch``
   * - J1
     - Section 6.4 did not say whether several requests of one group can
       wait in the buffer at once. Read one way, two requests of one group
       are read in one cycle and a later static cell reaches its link first.
       Read the other way, staging picks wait inside the group where the
       budget does not count them, and staging pick 7 of a discharge toward
       OM 0 is read one cycle after its deadline.
     - text
     - Fixed in section 6.4. The buffer accepts every request in the cycle
       it is presented, and only the first waiting request of each group
       competes, oldest first, for its bank and TX link, as the RTL does.
     - ``unit_ibm`` (assertions ``a_progress`` and ``a_one_read`` of the
       dequeue stage)
   * - J2
     - The count of picks that an ended staging leaves out of W(T - 5, j)
       was given only as the picks it would make with no refusal, which also
       reads as the picks made, and left the count open with fewer than
       eight links enabled.
     - text
     - Fixed in section 12.1. The count is the smaller of the links that
       get the picks and the sum over the VOQs of the smaller of the waiting
       cells and the credit at the snapshot.
     - ``chassis_pwr_banks_six_stage``
   * - J3
     - Section 6.4 said that a verifier takes the budget's decisions from
       the core without naming them, so a core that deferred at random
       would pass.
     - text
     - Fixed in section 6.4. It names the deferred groups of each slot and
       the refusal cycle of each ended staging, and lists what is left to
       check of them.
     - ``chassis_pwr_banks_six_stage``
   * - J4
     - The bound L of bank sleep, with the deferrals taken as given, misses
       a deferral in a slot after the one in which the model picks a cell
       whose join was delayed, which moves that cell up to two slots more,
       and the cells that strict priority holds behind a later class.
     - bound violated
     - Answered in section 15.6, which now says that neither is bounded.
       Listed in ``doc/known_issues.rst`` section 3.
     - none
   * - J5
     - The sentence that a group is deferred in at most two slots in a row
       read as unconditional, but around a staging the budget can defer a
       group in three slots in a row (the case of F7).
     - text
     - Fixed in section 6.4, which limits it to slots in which no group
       stages.
     - none
   * - J6
     - Section 11 had no row for dequeue requests that meet on a bank or a
       TX link, and section 6.4 cited section 11 for the write rotation,
       which only section 15.6 gives.
     - text
     - Fixed in sections 11 and 6.4.
     - none
   * - J7
     - The budget's A and S clashed with the active set A of section 15.6
       and the pick count S of section 14.1.
     - text
     - Fixed in section 6.4. The measures are Zq, Zv and Zs and their sum
       Z.
     - none
