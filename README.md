# Moquegua-VOQ

Moquegua-VOQ is the fabric adapter core of a modular router line card: one
800 Gb/s ingress and egress stage of a three-stage memory-space-memory Clos
fabric. Eight 100 GbE host channels enter on 512-bit AXI4-Stream slaves, wait
in 256 virtual output queues in a 2 MiB cell buffer and leave on eight fabric
links of 256-byte cells. The egress side puts each source's cells back in
order, reassembles packets in a 1 MiB buffer and sends them on eight
AXI4-Stream masters. One clock of 384 MHz drives the whole core.

```
 AXI-S in x8 -> host ingress -> ingress buffer (8 banks x 1024 cells) -> link TX x8 -> fabric
                  segment,        VOQ lists, free lists       ^  dispatcher: one pick per group
                  admit              |                        |  per slot, strict priority + DRR
                                load monitor -> row in headers -> arbiter (one core) -> decisions
 fabric -> link RX x8 -> resequencer (8 x 256 window) -> egress buffer (8 x 512) -> AXI-S out x8
                          order, loss timeout              reassembly, class queues
 APB4 -> registers: shadow configuration applied at a slot boundary, 48-bit counters, interrupts
```

## Features on main

- Eight host channels at one beat per cycle, segmentation into 240-byte
  cells, admission against per-class VOQ and shared thresholds, whole-packet
  drops for admission, tkeep and oversize, each counted.
- Ingress buffer of eight single-port banks with free lists, per-channel
  pending lists and per-VOQ linked lists with full-width counts.
- Static dispatch: link r of core i carries only cells for OM (i + r) mod 8,
  picked by strict priority over four classes and deficit round robin over
  ports. Packet ends of one VOQ join in arrival-slot order, and each static
  cell is released to its link exactly four slots after its pick, for a
  specified first-stage latency of seven slots. A read budget, acting in
  every cycle, defers static picks that would find more than seven dequeue
  requests ahead of them and ends a staging whose next read would miss its
  discharge slot, so a picked cell keeps its departure slot wherever the
  banks hold the cells.
- Discharge slots: a load monitor with the overload row and its hysteresis
  in every cell header, and a central arbiter (row matrix from static-path
  headers, diagonal detection over all eight shifts, spacing, the
  three-in-a-row rule, round robin, a programmable lead checked against the
  chassis latency at COMMIT, quiet periods) whose decisions fill a
  128-entry table in every core. An order is made only when its first copy
  leaves in a static slot, so a reset of the arbiter core never leaves a
  decision with the fabric elements alone. For each discharge slot the group of the
  shifted OM stages up to eight picks onto the TX links' discharge queues,
  links without a pick send counted idle fill, and a staged cell whose link
  is disabled is dropped and counted.
- Fabric link layer with per-pair sequence numbers, per-VOQ flow sequence
  numbers, CRC-32 per cell, idle cells, link down and up detection and
  per-link counters.
- Resequencer with a 256-cell window per source, a registered arrival check
  (late, duplicate and out-of-window before any buffer write), a pipelined
  release selection and a loss-skip search per source, a loss timeout whose
  skips of one slot start all land in its phase 2, a skip up to the pair_seq
  of the source's last sequence report for cells lost at the end of its
  stream, also of the first stream after a restart or reset, a skip notice
  to reassembly when such a skip releases no cell, and counters that count
  every event of a cycle.
- Egress buffer with reassembly per source, port and class, drops of packets
  hit by a loss (including a loss of a multiple of 64 cells of one flow), a
  reassembly timeout that runs only after a skip of the packet's source, so
  fault-free traffic never times out, and strict-priority output per port.
  Each host master starts a packet in every second cycle, so one-cell
  packets leave at 192 million a second per port. Egress cells are drawn
  from the bank with the most free cells.
- APB4 registers with shadow configuration committed on a slot boundary,
  48-bit counters, sticky interrupts, and the C header `sw/mqv_regs.h`.
- Bank sleep in the ingress buffer, off after reset: the allocator fills the
  fewest awake banks, the active set grows with fill, access rate and the
  channels and groups in use, grows past banks that are nearly full and
  falls to one bank when idle, a bank
  outside it powers its cell RAM down, and a cell that waits for a waking
  bank is held at its host channel with `tready` low and counted. Clock
  gates on the ingress banks, both sides of each host channel, the TX and
  RX side of each fabric link and the arbiter engine, each held open by a
  register bit.

- Credit-based admission across the fabric. Credit accounting keeps per-VOQ
  cumulative counts of cells enqueued, picked and granted, so a VOQ is picked
  only against a positive balance and its request stays within reach of the
  OM's count however deep the VOQ. The egress credit scheduler of each OM
  grants per flow with a standing allowance, paces each port in bytes with a
  refund on arrival and up to two grants per slot, weights classes and
  sources, reserves an egress cell for every grant, caps each port and
  guarantees it a share, and lends one maximum-size packet of space to one
  open packet at a time, keeping the owner until its lent grants are used.
  Cells lost in the fabric are taken off their port's charge through the
  flow's next gap, through the sequence report that IDLE and SLEEP cells
  carry for each VOQ in turn (its stamp count and the pair_seq at which it
  was read), or, when their source has no grant left unused, at once. Requests and grants ride the headers of cells that
  go anyway and are taken only from the pair's static path. The overload row
  counts each VOQ's waiting cells only up to its balance.
- RESTART: a core leaving reset sends RESTART cells on every link for one
  quiet period. An RX link that goes down holds its static pair quiet, and
  when it comes back up both ends of the pair restart it. A core that hears RESTART from a peer restarts the pair's
  sequence numbers, drops cells staged toward it, voids its credits and
  reservations toward it, flushes its resequencer window with the missing
  cells counted as lost, drops its open packets, clears its row at the
  arbiter, and for the quiet period grants nothing to the peer and accepts
  nothing from it.

- Link sleep, off after reset: a TX link with nothing to send while the
  core's measured load is below the sleep level sends a SLEEP cell and
  raises `lnk_tx_sleep_o`, and wakes in time for its next pick, discharge
  slot or waiting message. A message that alone wakes a link goes out in
  one SLEEP cell. The arbiter core orders a shift only while all eight of
  its TX links are awake, and an RX link behind a sleeping peer ignores
  `lnk_rx_up_i` until its next cell or 80 slots of silence. No link sleeps
  while its peer's quiet period runs, and `lnk_tx_sleep_o` always falls the
  wake time ahead of the next cell, RESTART cells included.

`doc/known_issues.rst` lists every open problem.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | the design, `mqv_core.f` file list, lint waivers |
| `dv/` | chassis testbench (`tb/`), reference model (`model/`), unit testbenches (`unit/`), Murphi models (`murphi/`), test list and inputs (`tests/`), mutant table (`mutants/`), scripts |
| `doc/` | interface specification, design description, test plan, design review, known issues |
| `syn/` | elaboration script, flow configuration and constraints, layout hooks and checks |
| `sw/` | register header |

## Use

The tools are Verilator 5.052, Yosys with slang, slang, Python 3, for
`make model` Debian's rumur package, and for `make synth` and `make pnr` the
OpenROAD flow scripts with ASAP7 (`FLOW_HOME`) and Icarus Verilog.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the core |
| `make elab` | Yosys reads the core and rejects latches, loops and bad nets, module by module and then across the flattened core |
| `make test` | builds and runs every test in `dv/tests/tests.txt` |
| `make model` | runs the Murphi models (outside CI) |
| `make sweep` | runs the reference model's load sweep (outside CI) |
| `make mutants` | runs the deliberate test bugs of `dv/mutants/table.tsv` on copies |
| `make synth` | OpenROAD flow synthesis of each unit alone on ASAP7, timed at 384 MHz at the slow corner (outside CI) |
| `make pnr` | OpenROAD flow layout of each unit on ASAP7 (`mqv_reseq`, `mqv_credit`, `mqv_ecs`, `mqv_dispatch`, `mqv_host_ingress`, `mqv_ibm` and `mqv_ebm` whole with the buffers of `MqvLayoutCfg`, the fabric links by link unit, and every other unit whole at full size), checked for open nets, router DRC, port delays, setup and hold at both corners and a gate-level reset from X in Icarus; fails on any block that misses (outside CI) |

`.ci/run` runs `make ci`, which is `make lint`, `make elab`, `make test`
and `make mutants` in one make with one job per core. The builds, the tests
and the mutant rows all take their slots from that one pool, the chassis
builds start first, and every compile goes through ccache, which `.ci/run`
installs when missing and keeps in `build/ccache`.
`make mutants` applies each row of the mutant table to a copy of the tree and
runs its test. `make measure` runs the chassis at 15,000 warm-up and 35,000
measured slots for uniform, bursty and trans-diagonal traffic at 0.3, 0.6 and
0.9 and for uniform traffic at 0.1, all at once, and is not in CI.

The chassis model is built with Verilator's hierarchical flow: one core is
verilated once through a parameterless wrapper (`dv/tb/mqv_tb_core_wrap.sv`)
and shared by the eight instances, so the generated C++ shrinks from about
360 MB to about 85 MB.

## Measured results

The figures below were measured on main, each by the make target named. The
test list, mutant, build and CI figures come from the `.ci/run` of commit
1a7300e on a clean clone. Rows marked "without
credits" were measured before credits and RESTART were wired into the core.
The figures with credits name their commit. Those of commit 47d80c2 predate
link sleep, the resequencer's loss-skip rule and the ingress buffer's
shorter dequeue chain, and have not been measured again.

| Measurement | Figure | Target |
|---|---|---|
| lint: Verilator `-Wall` and slang on `mqv_core` | clean | `make lint` |
| elaboration of the core in Yosys, each module and the flattened core | clean, 209 s of processor time and 2.8 GB peak memory, against 158 s and 0.7 GB for the check of each module alone (`/usr/bin/time -v`, at a machine load of about 20) | `make elab` |
| chassis model build (hierarchical, in one job pool with the unit builds) | 1,209 s of processor time for the full build and 823 s for the small one, in the CI run of commit 1a7300e, with 9.5% ccache hits on a clean clone | `make chassis` |
| test list: 15 unit and model tests, 108 chassis tests (21 of them on the small egress buffer) | in the CI run of commit 38a9af5, every unit and model test passes, 104 chassis tests pass and 4 listed in `doc/known_issues.rst` fail as listed: `chassis_rst_reset_down` (the credit monitor's cut across a restart), `crd_stall_small` (the kept loan owner), `rpt_busy_voq` (eight cells off the model's slot) and `egr_short_all` (64-byte packets on all eight ports at once) | `make test` |
| mutants: 45 rows | in the CI run of commit 38a9af5, 41 killed, 2 proved equivalent by eqy, 2 waived (M05, M43) | `make mutants` |
| whole CI run, commit 38a9af5 | eight jobs on a clean clone with an empty HOME: 53 min 0 s, 9,687 s of processor time (9,341 s user, 346 s system), green, beside a synthesis run at low priority (target under 15 min, missed; no two-core run was made, listed) | `.ci/run` |
| trans-diagonal at 0.3, 0.6 and 0.9, 15,000 + 35,000 slots, without credits | 100.000% of offered delivered at each load, mean first-stage delay 13.79, 113.71 and 140.20 slots, equal to the reference model's; 0 out of order, 0 duplicated | `make measure` |
| uniform at 0.3, 0.6 and 0.9, without credits | 100.000% delivered, mean first-stage delay 9.24, 10.00 and 11.33 slots, equal to the model's; 0 out of order, 0 duplicated | `make measure` |
| bursty at 0.3, 0.6 and 0.9, without credits | 100.000% delivered, mean first-stage delay 18.19, 28.74 and 50.57 slots, equal to the model's; 0 out of order, 0 duplicated; at 0.9 with the reset `REASM_TIMEOUT`, no packet dropped | `make measure` |
| uniform at 0.1 with bank sleep on, without credits | 100.000% delivered, 0 out of order, 0 duplicated; 20.35% of bank-cycles enabled (target at most 25%); 316 of 200,477 cells late, at most 7 slots against the bound of 10; mean first-stage delay 8.9255 slots, 0.0015 above the model's; links asleep 0% (target at least 50%, link sleep not wired) | `make measure` |
| trans-diagonal at 0.3, 0.6 and 0.9 with credits provisioned (W 48, A(c) 14, `EGR_RATE` 65535), 15,000 + 35,000 slots, commit 47d80c2 | 100.000% of offered delivered at each load (target at least 99%); mean first-stage delay 13.78, 116.78 and 140.87 slots against the model's 13.78, 115.95 and 139.91 without credit rules, +0.01%, +0.72% and +0.68% (target within 10%) | `make measure` (`transdiag_free`) |
| uniform 0.6 and 0.9, bursty 0.9, trans-diagonal 0.6 and 0.9, reset configuration with credits binding, commit 47d80c2 | 100.000% delivered; mean first-stage delay 21.46, 30.43, 505.45, 123.50 and 151.87 slots, equal to the model with credit rules; `RSQ_NO_BUFFER` and every drop counter 0 | `make measure` |
| uniform 0.3, bursty 0.3 and 0.6, trans-diagonal 0.3, reset configuration with credits binding, link sleep on except in the trans-diagonal run, commit b01305e | 100.000% delivered; mean first-stage delay 19.10, 96.06, 144.62 and 18.79 slots, equal to the model with credit rules; 0 out of order, 0 duplicated; every other check passes, except that bursty 0.6 sends 5,890 dedicated control cells (target 0 above 0.3, listed) | `make measure` |
| 512-cell egress buffer, uniform, bursty and trans-diagonal at 0.3, 0.6, 0.9 and 1.0 with host `tready` at random 40 to 100%, 1,000 + 5,000 slots, testbench of e90e3bd | no egress overflow and no drop past admission in any run; every backlogged port received in every 100-slot window under uniform traffic, but bursty traffic left 1, 7, 7 and 16 port windows without a cell and trans-diagonal 1, 2, 59 and 99 (listed) | `make measure MEASURE_SIM=chassis_small` |
| `crd_stall`, one host port stalled for 10,000 slots, commit 47d80c2 | pass; during the stall the other ports receive 99.2 to 101.4% of their bytes | `make test_long` |
| `chassis_rst_reserve`, ten hot resets of one core, commit 47d80c2 | pass, no cell lost on the fabric | `make test_long` |
| `chassis_rst_link_long`, a 600-slot outage of one pair, testbench of e90e3bd | pass, 269 cells of the pair lost and counted (scenario needs over 256) | `make test_long` |
| uniform at 0.1 with bank and link sleep on, with credits, commit 4cc9b7a (the design of this release but the registered strap copy of the links) | 100.000% delivered, 0 out of order, 0 duplicated; 63.52% of link-slots asleep (target at least 50%); 22.58% of bank-cycles enabled (target at most 25%); 208 cells late, at most 6 slots against the bound of 10; mean first-stage delay 24.2938 slots against the model's 24.2929; 77,606 dedicated control cells; 1,116 s of processor time | `make measure` |
| uniform, bursty and trans-diagonal at 0.3 with link sleep on, with credits, commit 7573faf | 100.000% delivered; mean first-stage delay equal to the model's; dedicated control cells over the whole run 526, 26,292 and 785 (target 0 above 0.3, listed); the trans-diagonal run departed 236 cells in another slot than the model's, so trans-diagonal runs now keep link sleep off | `make measure` |
| dedicated control cells over the 35,000 measured slots with link sleep on, reset configuration, commit c3e9db7 | bursty 0.6: 22, on six links of core 3 (target 0 above 0.3, missed, listed); bursty 0.9, trans-diagonal 0.6 and 0.9: 0; each run 100.000% delivered and equal to the model cell for cell; uniform 0.35, 0.6 and 0.9, bursty 0.35 and trans-diagonal 0.35 not finished | `make measure MEASURE_SET=ctrl` |
| one 50,000-slot chassis run | 12 min 20 s wall, three runs at once on an idle 8-core machine | `make measure` |
| Murphi fabric message model | 2,508,280 states, no error, 75 s | `make model` |
| Murphi discharge staging model | 684,531 states, no error, 19 s | `make model` |
| Murphi restart and link sleep model | 2,096,511 states, no error, 115 s on a loaded machine, commit 00d2dc8 | `make model` |
| Murphi lending model (one port, two flows, a held-back packet of 3 cells) | 938,728 states, no error, 12 s; with no loans, or with decreases taken off O_p first, it finds a deadlock | `make model` |
| reference model, uniform traffic, core normalisation, loads 0.05 to 1 | 100% delivered, first-stage delay 7.0 to 7.5 slots | `make sweep` |
| reference model, bursty traffic, core normalisation | 100% delivered, delay 7.2 to 16.8 slots | `make sweep` |
| reference model, trans-diagonal, core normalisation with discharge | at least 99.8% delivered at every load, delay 7.0 to 86.0 slots, discharge share up to 0.281 | `make sweep` |
| reference model, trans-diagonal, documents' normalisation, static dispatch only | saturated from 0.25 (0.236 delivered) | `make sweep` |
| reference model beside the figures of Kleban and Weclewski, section 4 (documents' normalisation) | 103 agreements, 11 disagreements: uniform with discharge delivers 96.4% and 92.2% at 0.95 and 1.0 (documents 100%), and trans-diagonal with discharge saturates from 0.65 at a discharge share of 0.333 (documents near 50 slots and 100%); reasons in `doc/test_plan.rst` section 7 | `make sweep` |
| reference model, trans-diagonal target points, 64 to 1500-byte packets | 100.0%, 99.7% and 100.0% delivered at 0.3, 0.6 and 0.9, mean first-stage delay 13.4, 63.2 and 126.4 slots | `make sweep` |
| `mqv_host_ingress` synthesized and timed at 384 MHz, slow corner, on commit 90a2d0f | 352,734 cells, 19,436 flops, 240 `fakeregfile_128x64` (the segmenters' cell staging), worst setup slack +251 ps, synthesis 30 min 29 s wall (12 min 44 s of Yosys processor time); the staging macros take 66,045 of the unit's 105,880 um2 (listed) | `make synth` |
| `mqv_host_ingress` before the run flag and the staging in RAM, on commit 6e8f07e | 408,921 cells, 60,819 flops, no macro, worst setup slack -14,030 ps on 9,504 ends, every one in the top 5,000 reached from `rst_ni` through the unbuffered reset net (listed); with `rst_ni` excluded, a separate timer run gives +481 ps, synthesis 38 min 53 s wall (33 min 24 s of Yosys processor time) | `make synth` |
| `mqv_ibm` synthesized and timed at 384 MHz, slow corner, on commit d4d5e18 | 588,214 cells, 14,321 flops, 384 macros (256 `fakeram7_256x256`, 128 `fakeregfile_128x64`), worst setup slack -3,024 ps on 68,546 ends, from the dequeue requests through the write allocator (listed), synthesis 47 min 35 s wall (41 min 31 s of Yosys processor time) | `make synth` |
| `mqv_ibm` after the dequeue chain was shortened, on commit 49d9aec | 680,494 cells, 14,606 flops, 384 macros, worst setup slack -1,227 ps on 45,124 ends, from the dequeue requests through the write allocator into the free-list count (listed), synthesis 27 min 15 s wall (18 min 57 s of Yosys processor time) | `make synth` |
| layout of the units at 384 MHz, both corners, one run on commit 69df6ca | `mqv_slot_timer`, `mqv_reset_sync`, `mqv_restart`, `mqv_link_pm` and `mqv_link_rx` routed with no open net, no router DRC violation, no negative setup or hold slack and a known reset from X; `mqv_link_rx` 33,415 cells, setup +129.1 ps, hold +12.8 ps; the other units not routed (listed, `doc/architecture.rst` section 5) | `make pnr` |
| every unit of `SYN_DESIGNS` synthesized and timed at 384 MHz on commit 653f56b, one `make synth` from a clean clone, two units at a time on a loaded machine | all 16 finished in 5 h 42 min; no failing end in 15, worst `mqv_link` +4.5 ps and `mqv_dispatch` +12.6 ps; `mqv_ibm` -2,940.5 ps on 52,849 ends (listed) | `make synth` |
| `mqv_core`, hierarchical | no figure: stopped after 61 min in technology mapping at 9.8 GB, when the machine ran out of memory (listed) | `make synth` |
| `mqv_credit` synthesized and timed at 384 MHz, slow corner, on commit 6e8f07e | 170,855 cells, 13,826 flops, no macro, worst setup slack +390 ps, synthesis 21 min 35 s wall (17 min 16 s of Yosys processor time) | `make synth` |
| `mqv_load_mon` synthesized and timed at 384 MHz, slow corner, on commit 6e8f07e | 45,154 cells, 1,752 flops, no macro, worst setup slack +616 ps, synthesis 4 min 33 s wall (4 min 02 s of Yosys processor time) | `make synth` |
| `mqv_dispatch` with the read budget acting in every cycle, the staging limit and the pick taken into the join count as a borrow, on commit 7d76478 | 238,219 cells, 18,210 flops, no macro, worst setup slack +12.6 ps from `slot_i` through the join bins into a visible count, no failing path (+69.3 ps on the same path on d40284a, so runs of nearly the same logic differ by about 60 ps); with the budget as first built (89b59ba) -7.3 ps on 12 ends | `make synth` |
| `mqv_dispatch` synthesized and timed at 384 MHz, slow corner, on commit 6e8f07e | 229,895 cells, 17,967 flops, no macro, worst setup slack +31 ps, synthesis 37 min 04 s wall (31 min 42 s of Yosys processor time) | `make synth` |
| `mqv_arbiter` synthesized and timed at 384 MHz, slow corner, on commit 90a2d0f | 70,010 cells, 1,796 flops, no macro, worst setup slack +587 ps, no path from `rst_ni`, synthesis 36 min 47 s wall (18 min 12 s of Yosys processor time) | `make synth` |
| `mqv_arbiter` before the reset left the gate enable, on commit 9a9ef99 | 71,507 cells, 1,796 flops, no macro, worst setup slack -3,460 ps on one end, from `rst_ni` into the enable of the engine's clock gate through the unbuffered reset net (listed); worst logic path +602 ps, synthesis 37 min 08 s wall (33 min 42 s of Yosys processor time) | `make synth` |
| `mqv_link_tx` synthesized and timed at 384 MHz, slow corner, on commit 6e8f07e | 111,260 cells, 22,772 flops, no macro, worst setup slack +611 ps, synthesis 6 min 31 s wall (5 min 27 s of Yosys processor time) | `make synth` |
| `mqv_pair_seq` synthesized and timed at 384 MHz, slow corner, on commit 6e8f07e | 29,211 cells, 1,608 flops, no macro, worst setup slack +586 ps, synthesis 2 min 34 s wall (1 min 54 s of Yosys processor time) | `make synth` |
| `mqv_link_rx` synthesized and timed at 384 MHz, slow corner, on commit 844a6e4 | 18,788 cells, 4,129 flops, no macro, worst setup slack +1,478.5 ps, synthesis 54 s (+1,531 ps on 1f76fb3) | `make synth` |
| `mqv_link` (eight TX and RX links with clock gates and sleep control) synthesized and timed at 384 MHz, slow corner, on commit 169c68f | 1,073,560 cells, 217,240 flops, no macro, worst setup slack +7.8 ps, from `synced_i` to `crd_sent_o` (port to port), hold +21.4 ps at the fast corner, synthesis 68 min 49 s wall on a loaded machine; before the strap was registered, -260.8 ps on 20 ends from `core_id_i` to the outputs (e9e42f4) | `make synth` |
| `mqv_load_mon` with the credited-cell sum, on commit e9e42f4 | 45,008 cells, 1,766 flops, no macro, worst setup slack +542.8 ps, synthesis 1 min 59 s wall | `make synth` |
| `mqv_arbiter`, `mqv_load_mon`, `mqv_regs`, `mqv_restart` and `mqv_slot_timer`, on commit 89b59ba | worst setup slack +549.5, +542.8, +160.8, +887.8 and +898.0 ps, no failing path | `make synth` |
| `mqv_restart` and `mqv_slot_timer`, on commit e9e42f4 | 2,249 cells and 202 flops, +887.8 ps; 128 cells and 19 flops, +898.0 ps | `make synth` |
| `mqv_reseq`, `mqv_ecs` and `mqv_ebm` with the restart wait, the skip notice and the open state closed by a reassembly drop, on commit 177975f | 157,699 cells, 7,473 flops, 36 macros, +104.3 ps; 261,706 cells, 17,209 flops, +208.1 ps; 956,236 cells, 98,946 flops, 192 macros, +101.0 ps; no failing path in any | `make synth` |
| `mqv_reseq` synthesized and timed at 384 MHz, slow corner, on commit 2f1a0fa | 150,368 cells, 7,271 flops, 36 macros, worst setup slack +106 ps, synthesis 23 min 02 s wall (8 min 26 s of Yosys processor time); the entry ages before their rows were registered gave -601 ps on 49d9aec | `make synth` |
| `mqv_ebm` synthesized and timed at 384 MHz, slow corner, on commit 844a6e4 | 963,068 cells, 98,941 flops, 192 macros, worst setup slack +45.0 ps from the allocator's bank lane state to `out_free_o`, hold +19.4 ps at the fast corner, synthesis 53 min 9 s wall at low priority beside the CI run; on 9e4a7cb, before the master's packet pick and the token order changed, +73.5 ps; before the token refill was restructured, -1,135 ps on 363 ends (a90ab74) | `make synth` |
| `mqv_ecs` synthesized and timed at 384 MHz, slow corner, on commit 43a6fb6 | 275,314 cells, 17,200 flops, no macro, worst setup slack +173.0 ps, from `acc_i` into the gap of a release lane, no failing path; synthesis 49 min 14 s wall at a load of about 20 | `make synth` |
| `mqv_ecs` on commit 7d94318, before its grant counts took the hold last | 268,572 cells, 17,214 flops, no macro, worst setup slack -1,901.5 ps on 415 ends, from `peer_quiet_i` through the hold of the applied grants, the restart cut and the release sum into a port's ordinary count, 80 levels; synthesis 15 min 38 s | `make synth` |
| `mqv_ibm` on commit 7d76478 | 679,858 cells, 14,650 flops, 384 macros, worst setup slack -2,940.5 ps on 52,849 ends, from the dequeue requests into the free-list count, 51 levels, of which 1,625.7 ps is one allocator gate driving 48 unbuffered pins (listed); -1,215.8 ps on d22ddee and -1,393.8 ps on 768e9a8; synthesis 19 min 40 s | `make synth` |
| `mqv_ibm` with a write enable gate in each cell RAM row, on commit a460d6a, from a clean clone | 679,587 cells, 14,650 flops, 384 macros, worst setup slack -791.7 ps on 52,238 ends, from the dequeue requests through a bank's RAM address select into a descriptor RAM read enable, 23 levels; -635.8 ps through the write allocator into the free-list count (listed); synthesis 23 min 12 s wall (22 min 54 s of Yosys processor time); the same run on 8066857 gave -2,940.5 ps | `make synth` |
| `mqv_ebm` with a write enable gate in each cell RAM row, on commit a460d6a, from a clean clone | 956,252 cells, 98,946 flops, 192 macros, worst setup slack +281.0 ps from a master's request address to `drop_free_o`, no failing end, hold +19.4 ps at the fast corner; synthesis 37 min 13 s wall (36 min 49 s of Yosys processor time) | `make synth` |
| `mqv_regs` synthesized and timed at 384 MHz, slow corner, on commit 5ef0713 | 79,511 cells, 17,705 flops, no macro, worst setup slack +161 ps, no path from `rst_ni`, synthesis 26 min 29 s wall (5 min 16 s of Yosys processor time) | `make synth` |
| `mqv_regs` before the run flag, on commit 6e8f07e | 79,582 cells, 17,702 flops, no macro, worst setup slack -49,846 ps from `rst_ni` to `pready` through the unbuffered reset net (listed); worst logic path +161 ps, synthesis 12 min 48 s wall (10 min 27 s of Yosys processor time) | `make synth` |

In the first `make measure` run the final counter checks of the uniform runs
and of bursty 0.3 and 0.9 failed, because the power window's register reads
overlapped the final counter reads in the testbench. With that fixed, the
uniform runs at 0.3, 0.6 and 0.9 and bursty 0.3 were run again and pass every
check, with the figures above. Bursty 0.6 passed every check in the first
run. Bursty 0.9 and the three trans-diagonal runs were run again after the
reassembly timeout and first-copy rules changed, and pass every check.

Each synthesis figure names the commit that it was taken on. The runs on
6e8f07e and on the later commits named, which change only the documents,
shared the machine with simulation builds at a load of 13 to 30 on eight
cores, and the older runs at a load of 25 to 45, where the wall times
are up to seven times the processor times. The units whose synthesis did not
finish or was not run are listed in `doc/known_issues.rst`, and
`doc/architecture.rst` section 4 gives the synthesis settings and the worst
paths. The link sleep figures of commit 7573faf were measured on its
branch, with four runs at once on a loaded machine. The uniform
0.1 figure comes from a separate `make measure` run of that entry alone, on a
loaded machine.
