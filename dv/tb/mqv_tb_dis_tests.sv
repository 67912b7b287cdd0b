// ============================================================================
// mqv_tb_dis_tests.sv : discharge-slot tests, included in mqv_tb_test
// ============================================================================

// verilog_format: off
localparam int DisCiWarm     = 500;
localparam int DisMeasWarm   = 15_000;
localparam int DisQuietSlack = 8;
localparam int DisLoneSearch = 4000;
// verilog_format: on

bit     dis_final_on   = 0;
bit     dis_measure_on = 0;
bit     dis_need_full  = 0;
bit     dis_need_fill  = 0;
bit     dis_need_hit   = 0;
bit     dis_need_late  = 0;
bit     dis_need_stage = 0;
bit     dis_full_window = 0;
bit     dis_crd_free   = 0;
real    dis_load       = 0.0;

longint ctr_dis_slots [NumCores];
longint ctr_dis_late  [NumCores];
longint ctr_arb_orders[NumCores];
longint ctr_idle_fill [NumCores][NumLinks];

// ============================================================================
// Helpers
// ============================================================================

task automatic read_ctr48(int core, logic [11:0] addr, output longint value);
  logic [31:0] lo;
  logic [31:0] hi;
  apb_read(core, addr, lo);
  apb_read(core, addr + 12'h4, hi);
  value = {hi[15:0], lo};
endtask

task automatic dis_read_counters();
  for (int c = 0; c < cores_n; c++) begin
    read_ctr48(c, RegDisSlots, ctr_dis_slots[c]);
    read_ctr48(c, RegDisLate, ctr_dis_late[c]);
    read_ctr48(c, RegArbOrders, ctr_arb_orders[c]);
    for (int l = 0; l < ports_n; l++)
      read_ctr48(c, RegIdleFill + 12'(8 * l), ctr_idle_fill[c][l]);
  end
endtask

// Counters of interface section 12.7 against the model, exactly
task automatic dis_check_counters();
  dis_read_counters();
  for (int c = 0; c < cores_n; c++) begin
    check_eq(ctr_dis_slots[c], mdl_dis_slots[c], $sformatf("core %0d: DIS_SLOTS", c));
    check_eq(ctr_dis_late[c], mdl_dis_late[c], $sformatf("core %0d: DIS_LATE", c));
    check_eq(ctr_arb_orders[c], (c == arb_core) ? mdl_arb_orders : 0, $sformatf(
             "core %0d: ARB_ORDERS", c));
    for (int l = 0; l < ports_n; l++)
      check_eq(ctr_idle_fill[c][l], mdl_idle_fill[c][l], $sformatf(
               "core %0d link %0d: LNK_IDLE_FILL", c, l));
  end
endtask

// The engine orders nothing for L + 4 slots from its first sync pulse, so
// traffic starts once that has passed.
task automatic dis_prepare();
  expect_built = 1;
  while (slot_i < sync_base[arb_core] + cfg_lead + 4 + DisQuietSlack) next_slot();
  set_sinks(100, 100);
endtask

// Fabric latencies in force, and those held back for the next reset
int dis_live_first_hop;
int dis_live_second_hop[NumLinks][NumCores];
int dis_want_first_hop;
int dis_want_second_hop[NumLinks][NumCores];
bit dis_fabric_pending = 0;

// Latencies change only on an edge with the fabric in reset, after it has
// dropped every cell. A delay line that moves under a cell cuts it short.
always @(posedge clk_i) begin
  if (!fe_rst_no) begin
    if (dis_fabric_pending) begin
      fe_first_hop_slots = dis_want_first_hop;
      fe_second_hop      = dis_want_second_hop;
      dis_fabric_pending = 0;
    end
    dis_live_first_hop  = fe_first_hop_slots;
    dis_live_second_hop = fe_second_hop;
  end
end

// The caller sets the new latencies and the fabric runs on with the old
// ones until the chassis reset. Since RESTART the cores send for a quiet
// period before a test starts, so cells are in flight at the call.
task automatic dis_refabric_reset();
  dis_want_first_hop  = fe_first_hop_slots;
  dis_want_second_hop = fe_second_hop;
  fe_first_hop_slots  = dis_live_first_hop;
  fe_second_hop       = dis_live_second_hop;
  dis_fabric_pending  = 1;
  chassis_reset(16);
  check(!dis_fabric_pending, "fabric latencies not applied in the chassis reset");
  model_valid = 1;
endtask

task automatic dis_refabric();
  dis_refabric_reset();
  wait_synced();
endtask

// Every core applies its shadows in the slot returned. The arbiter core's
// COMMIT is polled, so the slot of the change is checked to the cycle
// (interface 9.1) before the model is given it.
task automatic dis_commit_all(output int applied);
  apb_cmd_t    cmd;
  apb_res_t    res;
  logic [31:0] value;
  longint      pending_last;
  longint      clear_first;
  applied = slot_i + 1 + 24;
  for (int c = 0; c < cores_n; c++) begin
    cmd.write = 1;
    cmd.addr  = RegCommit;
    cmd.data  = 32'h0001_0000 | 32'((core_slot(c) + 24) & 16'hFFFF);
    apb_cmd_q[c].push_back(cmd);
  end
  for (int c = 0; c < cores_n; c++) apb_wait(c, res);

  pending_last = -1;
  clear_first  = -1;
  cmd.write    = 0;
  cmd.addr     = RegCommit;
  cmd.data     = '0;
  while (clear_first < 0 && slot_i < applied + 8) begin
    apb_cmd_q[arb_core].push_back(cmd);
    apb_wait(arb_core, res);
    if (res.rdata[31]) pending_last = res.cycle;
    else clear_first = res.cycle;
  end
  check(pending_last < 4 * applied + 1 && clear_first >= 4 * applied + 1 &&
          clear_first < 4 * applied + 12, $sformatf(
        "COMMIT for slot %0d: pending last read in cycle %0d, clear first read in cycle %0d",
        applied, pending_last, clear_first));

  wait_slots(4);
  for (int c = 0; c < cores_n; c++) begin
    apb_read(c, RegStatus, value);
    check(!value[8], $sformatf("core %0d: commit still pending after its slot", c));
    apb_write(c, RegIrqStatus, 32'h40);
  end
endtask

// The final checks of main run first, then dis_final_checks
function automatic void dis_finish(bit faults, bit must_match = 1);
  finish_checks(faults, 7'h40, 7'h00, must_match);
  dis_final_on = 1;
endfunction

task automatic dis_final_checks();
  real share;
  if (!dis_final_on) return;
  $display("  model: %0d orders; discharge slots with eight staged cells at cores 0 to 7: %0d %0d %0d %0d %0d %0d %0d %0d",
           mdl_arb_orders, mdl_full[0], mdl_full[1], mdl_full[2], mdl_full[3], mdl_full[4],
           mdl_full[5], mdl_full[6], mdl_full[7]);
  if (dis_need_full) begin
    for (int k = 0; k < cores_n; k++) begin
      check(shift_fe_dis_by[k] > 0, $sformatf("no discharge slot with shift %0d", k));
      check(mdl_full[k] >= NumCores, $sformatf(
            "model: core %0d has %0d discharge slots with eight staged cells", k, mdl_full[k]));
    end
  end
  if (dis_need_fill) begin
    longint fill;
    fill = 0;
    for (int c = 0; c < cores_n; c++) for (int l = 0; l < ports_n; l++) fill += mdl_idle_fill[c][l];
    check(fill > 0 && mdl_arb_orders > 0, $sformatf(
          "model: %0d orders and %0d IDLE fill cells, the case needs both", mdl_arb_orders, fill));
  end
  if (dis_need_hit) begin
    longint hit;
    hit = 0;
    for (int c = 0; c < cores_n; c++) for (int d = 0; d < cores_n; d++) hit += fe_src_hit[c][d];
    check(hit > 0, "the dropped discharge slots carried no DATA cell");
  end
  if (dis_need_late) begin
    logic [31:0] value;
    check(mdl_dis_late[5] > 0, "model: no late discharge at core 5");
    for (int c = 4; c <= 5; c++) begin
      apb_read(c, RegIrqStatus, value);
      check(value[8] == (mdl_dis_late[c] > 0), $sformatf(
            "core %0d: IRQ_STATUS bit 8 against %0d late discharges", c, mdl_dis_late[c]));
    end
  end
  if (dis_need_stage) dis_check_stage_drops();
  check(rtl_built, "no core sent a row or a decision field: load monitor and arbiter not built");
  if (model_valid) dis_check_counters();
  if (!dis_measure_on) return;
  measure_report();
  share = dis_throughput();
  $display("  first stage: %0.3f%% of the cells offered in the window left in it, model discharge share %0.4f",
           100.0 * share, mdl_share);
  if (dis_full_window)
    check(share >= 0.99, $sformatf(
          "target: %0.3f%% of offered cells left in the window, need 99%%", 100.0 * share));
  if (dis_load >= 0.6)
    check(mdl_dis_slots[0] > 0, $sformatf("model orders no discharge at trans-diagonal %0.2f",
                                          dis_load));
  if (dis_crd_free) crd_free_target();
endtask

// First-stage cells out over cells offered, both in the window
function automatic real dis_throughput();
  longint offered;
  longint departed;
  offered  = 0;
  departed = 0;
  foreach (arrival_list[k]) begin
    if (arrival_list[k].pkt.arrival_slot >= win_first && arrival_list[k].pkt.arrival_slot < win_end)
      offered += cells_of(arrival_list[k].pkt.bytes);
  end
  for (int c = 0; c < cores_n; c++)
  for (int l = 0; l < ports_n; l++)
  foreach (obs_q[c][l][k]) if (obs_q[c][l][k].slot >= win_first && obs_q[c][l][k].slot < win_end)
    departed++;
  return (offered == 0) ? 1.0 : real'(departed) / real'(offered);
endfunction

// Each core x sends packets to OM (x + shift) mod 8 on channel 0, started
// so that their rows reach the arbiter in the same slot.
task automatic dis_diagonal_burst(int shift, int packets, int bytes, int port, int cls);
  int lag [NumCores];
  int most;
  most = 0;
  for (int x = 0; x < cores_n; x++) begin
    int link;
    link   = (arb_core - x + NumCores) % NumCores;
    lag[x] = (x == arb_core) ? 0 :
        2 + (fe_first_hop_slots * CyclesPerSlot + fe_second_hop[link][arb_core] + 3) / CyclesPerSlot;
    if (lag[x] > most) most = lag[x];
  end
  for (int k = 0; k <= most; k++) begin
    for (int x = 0; x < cores_n; x++) begin
      if (most - lag[x] == k)
        for (int n = 0; n < packets; n++)
          void'(sb_offer(x, 0, (x + shift) % NumCores, port, cls, bytes));
    end
    next_slot();
  end
endtask

function automatic int fe_discharges_in(int from, int to);
  int n;
  n = 0;
  foreach (fe_dis_list[k]) if (fe_dis_list[k] >= from && fe_dis_list[k] < to) n++;
  return n;
endfunction

// ============================================================================
// Trans-diagonal throughput and delay
// ============================================================================

// Class 3 can wait thousands of slots at 0.6 and 0.9 under strict priority,
// so the reassembly timeout is set to its largest value.
task automatic test_dis_transdiag(real load, int warm);
  dis_prepare();
  apb_write_all(RegReasmTimeout, 32'd4095);
  if (dis_crd_free) crd_provision_free();
  commit_all();
  traffic_setup(PatTransDiag, load, 64, 1500);
  first_slot = slot_i;
  win_first  = slot_i + warm;
  win_end    = slot_i + run_slots;
  traffic_run(run_slots);
  drain(40_000, 3_000);
  dis_finish(0);
  dis_measure_on  = 1;
  dis_full_window = warm >= DisMeasWarm;
  dis_load        = load;
endtask

// ============================================================================
// Directed discharges
// ============================================================================

// Three 40-cell packets of one VOQ per core on every shift in turn, so most
// discharge slots take eight consecutive cells of one packet (finding R7).
// Credits are provisioned so that they never bind, because a staging takes
// at most the balance of its VOQ, which the reset allowance keeps below eight.
task automatic test_dis_one_voq();
  dis_prepare();
  crd_provision_free();
  commit_all();
  first_slot = slot_i;
  for (int s = 0; s < NumCores; s++) begin
    dis_diagonal_burst(s, 3, MaxPktBytes, s, s % NumCls);
    wait_slots(220);
  end
  drain(4_000, 1_000);
  dis_finish(0);
  dis_need_full = 1;
endtask

// 16-cell bursts drain statically before their discharge slot, which then
// goes out as IDLE fill on every link. Credits are provisioned so that they
// never bind, because with the reset allowance of 4 a burst counts only 4
// cells in its row until its grants return, and no diagonal forms.
task automatic test_dis_drain();
  dis_prepare();
  crd_provision_free();
  commit_all();
  first_slot = slot_i;
  for (int s = 0; s < NumCores; s++) begin
    dis_diagonal_burst((s * 3) % NumCores, 1, 16 * PayloadBytes, 7 - s, 0);
    wait_slots(200);
  end
  drain(4_000, 1_000);
  dis_finish(0);
  dis_need_fill = 1;
endtask

// ============================================================================
// Link drop during a discharge slot
// ============================================================================

// Cells of one core on two links are lost in a discharge slot. The core is
// neither the arbiter nor sending to it, so no row or decision is lost and
// the model stays exact.
task automatic test_dis_link_drop();
  int     target;
  int     shift;
  int     victim;
  int     drops;
  dis_prepare();
  apb_write_all(RegReasmTimeout, 32'd4095);
  commit_all();
  traffic_setup(PatTransDiag, 0.6, 64, 1500);
  first_slot = slot_i;
  traffic_run(400);
  drops = 0;
  for (int n = 0; n < 1500 && drops < 3; n++) begin
    target = fe_next_discharge(slot_i + 8, slot_i, shift);
    victim = -1;
    if (target > 0) begin
      for (int k = 0; k < NumCores; k++) begin
        int x;
        x = (NumCores - 1 - drops - k + 2 * NumCores) % NumCores;
        if (x != arb_core && (x + shift) % NumCores != arb_core && victim < 0) victim = x;
      end
    end
    if (victim >= 0) begin
      for (int r = 2; r < NumLinks; r += 3) begin
        fe_txdrop_from[r][victim] = target;
        fe_txdrop_to[r][victim]   = target + 1;
      end
      $display("  dropping links 2 and 5 of core %0d in discharge slot %0d (shift %0d)", victim,
               target, shift);
      while (slot_i <= target) traffic_run(1);
      drops++;
    end else begin
      traffic_run(1);
    end
  end
  check_eq(drops, 3, "discharge slots found for the link drop");
  traffic_run(600);
  drain(10_000, 2_000);
  dis_finish(1);
  dis_need_hit = 1;
endtask

// ============================================================================
// TX link disabled over a discharge slot
// ============================================================================

// Slot of the fabric's discharge at or after from, within the next 50 slots,
// or -1. The commits fall in T - 4 and T + 3, and no other discharge may
// stage in a commit slot (T + 2, T + 9) or go out from T - 4 to T + 5, so
// the drops of each change come from one discharge slot only.
function automatic int dis_lone_target(int from, output int shift);
  int target;
  target = fe_next_discharge(from, slot_i, shift);
  if (target < 0 || target > slot_i + 50) return -1;
  for (int k = -4; k <= 9; k++) begin
    if (k == 0 || (k > 5 && k < 9)) continue;
    if (fe_table[0][(target+k)%FeTableSlots] != StaticRoute) return -1;
  end
  return target;
endfunction

// Commits TX_ENABLE of one core at a testbench slot
task automatic dis_commit_tx(int core, int slot, bit [7:0] mask);
  apb_write(core, RegTxEnable, 32'(mask));
  apb_write(core, RegCommit, 32'h0001_0000 | 32'((slot - sync_base[core]) & 16'hFFFF));
  tx_enable_changes[core].push_back('{slot: slot, mask: mask});
endtask

// Links 2 and 5 of one core stop sending from two slots before a discharge
// slot T to four after it. Isolated discharge slots can lie over a thousand
// slots apart at trans-diagonal 0.6, so the search runs up to 4000 slots.
// The commits fall in T - 4 and T + 3, well clear of the staging slot T - 6,
// so the cells staged for T on those links are dropped at TX and lost at
// their receiver. Packets of five full cells keep every packet visible at
// TX, so the scoreboard can name the missing cells. Credits are provisioned
// so that they never bind, because with the reset values the search finds
// only one isolated discharge slot in its 4000 slots.
task automatic test_dis_stage_drop();
  int target;
  int shift;
  int victim;
  int drops;
  dis_prepare();
  apb_write_all(RegReasmTimeout, 32'd4095);
  crd_provision_free();
  commit_all();
  traffic_setup(PatTransDiag, 0.6, 5 * PayloadBytes, 5 * PayloadBytes);
  tx_gaps_ok = 1;
  first_slot = slot_i;
  traffic_run(400);
  drops = 0;
  for (int n = 0; n < DisLoneSearch && drops < 3; n++) begin
    target = dis_lone_target(slot_i + 30, shift);
    victim = -1;
    if (target > 0) begin
      // Neither the arbiter nor a core whose row travels on link 2 or 5
      for (int k = 0; k < NumCores && victim < 0; k++) begin
        int x;
        int row_link;
        x        = (drops * 3 + 1 + k) % NumCores;
        row_link = (arb_core - x + NumCores) % NumCores;
        if (x != arb_core && row_link != 2 && row_link != 5) victim = x;
      end
    end
    if (victim >= 0) begin
      $display("  core %0d: links 2 and 5 stop sending around discharge slot %0d (shift %0d)", victim,
               target, shift);
      dis_commit_tx(victim, target - 4, 8'b1101_1011);
      while (slot_i < target - 2) traffic_run(1);
      dis_commit_tx(victim, target + 3, 8'hFF);
      while (slot_i < target + 8) traffic_run(1);
      drops++;
    end else begin
      traffic_run(1);
    end
  end
  check_eq(drops, 3, "isolated discharge slots found for the TX_ENABLE change");
  traffic_run(600);
  drain(10_000, 2_000);
  dis_finish(1);
  dis_need_stage = 1;
endtask

// Staged cells dropped at TX, by the counters, the model and the pair_seq
// holes that the monitor and scoreboard found
task automatic dis_check_stage_drops();
  longint counted;
  longint modelled;
  longint holes;
  counted  = 0;
  modelled = 0;
  holes    = 0;
  for (int c = 0; c < cores_n; c++) begin
    for (int l = 0; l < ports_n; l++) begin
      check_eq(ctr_lnk[c][l][LnkStageDrop], mdl_stage_drop[c][l], $sformatf(
               "core %0d link %0d: LNK_STAGE_DROP", c, l));
      counted += ctr_lnk[c][l][LnkStageDrop];
      modelled += mdl_stage_drop[c][l];
    end
    for (int d = 0; d < cores_n; d++) holes += tx_gap_cells[c][d];
  end
  $display("  stage drops: %0d counted, %0d in the model, %0d pair_seq holes at TX, %0d cells named",
           counted, modelled, holes, tx_drop_found);
  check(modelled > 0, "model: no staged cell met a disabled link");
  check_eq(holes, counted, "pair_seq holes at TX against LNK_STAGE_DROP");
  check_eq(tx_drop_found, counted, "cells missing at TX against LNK_STAGE_DROP");
endtask

// ============================================================================
// Arbiter core reset under traffic
// ============================================================================

// Holds the arbiter core in reset from now, with its scoreboard and fabric
// accounts closed
function automatic void dis_arb_reset();
  core_rst_no[arb_core] = 1'b0;
  sb_core_reset(arb_core);
  fabric_tally_clear(arb_core);
  apb_cmd_q[arb_core].delete();
endfunction

// The reset falls just after a sync pulse, so the arbiter core stays
// unsynchronised past every target it announced before the reset.
task automatic test_dis_reset_arbiter();
  int          reset_slot;
  int          released;
  int          resume;
  logic [31:0] value;
  dis_prepare();
  apb_write_all(RegReasmTimeout, 32'd4095);
  commit_all();
  traffic_setup(PatTransDiag, 0.6, 64, 1500);
  first_slot = slot_i;
  traffic_run(600);

  while ((slot_i + 1) % SyncSlots != 2) traffic_run(1);
  reset_slot = slot_i + 1;
  @(negedge clk_i);
  dis_arb_reset();
  traffic_run(3);
  release_at_safe_cycle(8'(1 << arb_core));
  released = slot_i;
  traffic_run(1600);
  drain(10_000, 2_000);
  check(rtl_built, "no core sent a row or a decision field: load monitor and arbiter not built");

  // Only the targets announced before the reset may discharge until the
  // restarted engine's first orders
  resume = sync_slot[arb_core] + 2 * cfg_lead + 4;
  check_eq(fe_discharges_in(reset_slot + cfg_lead, resume), 0,
           "fabric discharge slots between the reset and the end of the quiet period");
  check(fe_discharges_in(resume, slot_i) > 0, "discharge did not resume after the quiet period");
  check(fe_discharges_in(first_slot, reset_slot) > 0, "no discharge before the reset");
  $display("  arbiter reset in slot %0d, released in %0d, synchronised in %0d; discharge slots: %0d before the reset, %0d from slot %0d",
           reset_slot, released, sync_slot[arb_core], fe_discharges_in(first_slot, reset_slot),
           fe_discharges_in(resume, slot_i), resume);

  // Only integrity is promised after a lone reset in this release
  check_eq(n_dup, 0, "duplicated deliveries");
  check_eq(n_corrupt, 0, "corrupt or unknown deliveries");
  check_eq(n_order, 0, "out-of-order deliveries");
  sb_final_accounting(1, 1);
  apb_read(arb_core, RegId, value);
  check_eq(value, IdValue, "ID of the arbiter core after the run");
endtask

// ============================================================================
// Arbiter core reset within five slots of an order
// ============================================================================

// verilog_format: off
localparam int OrderFirstCopy  = 2;
localparam int OrderCopies     = 4;
localparam int OrderResets     = 5;
localparam int OrderEarliest   = 8;
localparam int OrderLatest     = 48;
localparam int ArbLinkOffSlots = 150;
// verilog_format: on

// One slot of trans-diagonal offers, made in phase 0 of the slot itself
function automatic void dis_offer_now();
  mqv_model_pkg::pkt_t p;
  for (int c = 0; c < cores_n; c++)
  for (int ch = 0; ch < ports_n; ch++)
  if (gens[c][ch].next(slot_i, p)) void'(sb_offer(c, ch, p.om, p.port, p.cls, p.bytes));
endfunction

// ARB_ORDERS of the arbiter core is read back to back, three cycles a read,
// and each read samples the count in the cycle that res.cycle names. An
// order made in slot t shows from phase 1 of slot t + 1, because the counter
// registers its events, so the first read to show it names a cycle in slot
// t + 1 and the order slot is exact. The loop runs on the falling edge so
// that it alone reads the results, offers the traffic of each slot and
// asserts the reset. Resets at offset 1 fall in the slot of the detection,
// after the first beat of its cells; the others fall in phase 0 of slot
// t + offset, before any beat of it leaves.
//
// A read in phase 3 of slot t + 1 is seen in slot t + 2, too late for
// offset 1, and one read in three slots falls there. Such an order is passed
// over and the search goes on, because the loop would otherwise wait for a
// slot that has gone.
task automatic dis_reset_after_order(int offset, output int order_slot, output int reset_slot);
  apb_cmd_t    cmd;
  apb_res_t    res;
  logic [31:0] count;
  longint      prev_cycle;
  int          prev_order;
  int          found;
  int          offered;
  offered    = slot_i + 1;
  count      = '0;
  prev_cycle = -100;
  prev_order = -100;
  found      = -1;
  cmd.write  = 0;
  cmd.addr   = RegArbOrders;
  cmd.data   = '0;
  apb_res_q[arb_core].delete();
  apb_cmd_q[arb_core].push_back(cmd);
  order_slot = -1;
  reset_slot = -1;
  while (reset_slot < 0) begin
    @(negedge clk_i);
    if (phase_i == 0 && slot_i > offered) begin
      dis_offer_now();
      offered = slot_i;
    end
    if (apb_res_q[arb_core].size() > 0) begin
      res = apb_res_q[arb_core].pop_front();
      if (res.rdata != count) begin
        int t;
        t = int'(res.cycle / CyclesPerSlot) - 1;
        if (res.rdata == count + 1 && res.cycle - prev_cycle <= CyclesPerSlot &&
            t - prev_order > 1 && t % SyncSlots >= OrderEarliest &&
            t % SyncSlots <= OrderLatest && found < 0)
          found = t;
        prev_order = t;
        count      = res.rdata;
      end
      prev_cycle = res.cycle;
      if (found < 0) apb_cmd_q[arb_core].push_back(cmd);
    end
    if (found >= 0 && slot_i == found + offset && (offset == 1 || phase_i == 0)) begin
      order_slot = found;
      reset_slot = slot_i;
      dis_arb_reset();
    end else if (found >= 0 && (slot_i > found + offset ||
                                (slot_i == found + offset && phase_i != 0))) begin
      $display("  order in slot %0d seen in slot %0d, too late for a reset in slot t + %0d",
               found, slot_i, offset);
      found = -1;
      apb_cmd_q[arb_core].push_back(cmd);
    end
  end
endtask

// Five resets of the arbiter core under trans-diagonal load, one in each of
// the five slots after an order. The order's copies leave in slots t + 2 to
// t + 5 and its first copy always in a static slot, so the fabric elements
// discharge its target exactly when a copy left before the reset, and every
// core then discharges with them. Orders are taken early in a 128-slot sync
// period, so the arbiter core is silent until after the target.
task automatic test_dis_reset_order();
  int          order_slot   [OrderResets];
  int          reset_slot   [OrderResets];
  int          route        [OrderResets];
  int          target;
  int          left;
  logic [23:0] first;
  logic [31:0] value;
  dis_prepare();
  apb_write_all(RegReasmTimeout, 32'd4095);
  commit_all();
  traffic_setup(PatTransDiag, 0.6, 64, 1500);
  first_slot = slot_i;
  traffic_run(400);

  for (int k = 0; k < OrderResets; k++) begin
    dis_reset_after_order(k + 1, order_slot[k], reset_slot[k]);
    $display("  reset %0d: order in slot %0d, arbiter reset in slot %0d", k, order_slot[k],
             reset_slot[k]);
    if (k > 0) rst_lone_again(arb_core);
    traffic_run(4);
    release_at_safe_cycle(8'(1 << arb_core));
    while (slot_i < sync_base[arb_core] + 2) traffic_run(1);
    route[k] = fe_route_of(0, order_slot[k] + cfg_lead);
    apb_res_q[arb_core].delete();
    while (slot_i < sync_slot[arb_core] + cfg_lead + 4 + DisQuietSlack) traffic_run(1);
    traffic_run(100);
  end
  traffic_run(300);
  drain(10_000, 2_000);
  check(rtl_built, "no core sent a row or a decision field: load monitor and arbiter not built");

  // The first copy names the target in its newest entry
  for (int k = 0; k < OrderResets; k++) begin
    target = order_slot[k] + cfg_lead;
    left   = reset_slot[k] - order_slot[k] - OrderFirstCopy;
    left   = (left < 0) ? 0 : (left > OrderCopies) ? OrderCopies : left;
    first  = obs_dec.exists(order_slot[k] + OrderFirstCopy) ?
        obs_dec[order_slot[k]+OrderFirstCopy] : '0;
    $display("  order in slot %0d, arbiter reset in slot %0d with %0d of its copies sent, target %0d route %0d (-1 static), first copy %06h",
             order_slot[k], reset_slot[k], left, target, route[k], first);
    check_eq(reset_slot[k] - order_slot[k], k + 1, $sformatf("reset %0d: slots after the order", k));
    check((route[k] >= 0) == (left > 0), $sformatf(
          "reset %0d: fabric route %0d in the target slot with %0d copies sent", k, route[k], left));
    if (left > 0)
      check(first[23] && int'(first[7:1]) == target % 128 && int'(first[22:20]) == route[k],
            $sformatf("reset %0d: first copy in slot %0d carries %06h, target %0d", k,
                      order_slot[k] + OrderFirstCopy, first, target));
  end
  check_eq(shift_fe_disagree, 0, "slots in which the fabric elements disagree");
  check_eq(shift_bad_dst, 0, "cells sent against the fabric's route");

  check_eq(n_dup, 0, "duplicated deliveries");
  check_eq(n_corrupt, 0, "corrupt or unknown deliveries");
  check_eq(n_order, 0, "out-of-order deliveries");

  // Packets lost to the pair restarts are classed by the restart accounting
  sb_final_accounting(1, 1);
  apb_read(arb_core, RegId, value);
  check_eq(value, IdValue, "ID of the arbiter core after the run");
endtask

// ============================================================================
// Arbiter TX link disabled
// ============================================================================

// Link 3 of the arbiter core is disabled for 150 slots. The commit slot is
// chosen clear of discharge slots from six before to ten after it, so no
// staged cell meets the disabled link. No target ordered while the link is
// off may discharge, and the copies of the orders made just before it
// still leave on the link for its three extra slots.
task automatic test_dis_arb_link_off();
  int off_slot;
  int on_slot;
  dis_prepare();
  apb_write_all(RegReasmTimeout, 32'd4095);
  commit_all();
  traffic_setup(PatTransDiag, 0.6, 64, 1500);
  first_slot = slot_i;
  traffic_run(600);

  off_slot = -1;
  for (int n = 0; n < 2000 && off_slot < 0; n++) begin
    int clear;
    clear = 1;
    for (int k = -6; k <= 10; k++)
      if (fe_table[0][(slot_i+30+k)%FeTableSlots] != StaticRoute) clear = 0;
    if (clear) off_slot = slot_i + 30;
    else traffic_run(1);
  end
  check(off_slot > 0, "no commit slot clear of discharge slots");
  on_slot = off_slot + ArbLinkOffSlots;
  $display("  arbiter link 3 disabled from slot %0d to slot %0d", off_slot, on_slot);
  dis_commit_tx(arb_core, off_slot, 8'b1111_0111);
  while (slot_i < on_slot - 30) traffic_run(1);
  dis_commit_tx(arb_core, on_slot, 8'hFF);
  traffic_run(600);
  drain(10_000, 2_000);
  dis_finish(0);

  check_eq(fe_discharges_in(off_slot + cfg_lead, on_slot + cfg_lead), 0,
           "fabric discharge slots ordered while an arbiter TX link was disabled");
  check(fe_discharges_in(first_slot, off_slot + cfg_lead) > 0,
        "no discharge slot before the link was disabled");
  check(fe_discharges_in(on_slot + cfg_lead, slot_i) > 0,
        "no discharge slot after the link was enabled again");
endtask

// ============================================================================
// Lead change, refused commits and late copies (finding R8)
// ============================================================================

// A three-slot fabric allows L = 16 with D = 3
task automatic dis_short_fabric();
  fe_first_hop_slots = 1;
  fabric_skew(0, 2);
  dis_refabric();
endtask

task automatic test_dis_lead_change();
  int applied;
  dis_short_fabric();
  dis_prepare();
  apb_write_all(RegReasmTimeout, 32'd4095);
  apb_write_all(RegArbMaxLat, 32'd3);
  commit_all();
  traffic_setup(PatTransDiag, 0.6, 64, 1500);
  first_slot = slot_i;
  traffic_run(600);
  apb_write_all(RegArbLead, 32'd16);
  dis_commit_all(applied);
  cfg_lead_changes.push_back('{slot: applied, lead: 16});
  traffic_run(1200);
  drain(10_000, 2_000);
  dis_finish(0);
  check(fe_discharges_in(first_slot, applied) > 0, "no discharge slot with L = 64");
  check(fe_discharges_in(applied + 68 + 16, slot_i) > 0, "no discharge slot with L = 16");
endtask

task automatic dis_commit_now(int core, bit refused, string what);
  logic [31:0] value;
  apb_write(core, RegCommit, 32'h0);
  wait_slots(3);
  apb_read(core, RegCommit, value);
  check(value[30] == refused && !value[31], $sformatf(
        "%s: COMMIT reads %08h, bit 30 should be %0d", what, value, refused));
  apb_read(core, RegIrqStatus, value);
  check(value[7] == refused, $sformatf("%s: IRQ_STATUS bit 7 is %0d", what, value[7]));
  apb_write(core, RegIrqStatus, 32'hC0);
endtask

// The target field of the arbiter's cells shows the active lead
task automatic dis_expect_lead(int lead, string what);
  int slot;
  wait_slots(4);
  slot = slot_i - 1;
  check(obs_dec.exists(slot) && int'(obs_dec[slot][7:1]) == (slot + lead - 2) % 128, $sformatf(
        "%s: arbiter target field %0d in slot %0d, lead %0d gives %0d", what,
        obs_dec.exists(slot) ? int'(obs_dec[slot][7:1]) : -1, slot, lead, (slot + lead - 2) % 128));
endtask

task automatic test_dis_lead_refused();
  logic [31:0] value;
  int          a;
  a = arb_core;
  set_sinks(100, 100);
  first_slot = slot_i;
  dis_expect_lead(64, "reset value");

  // Below D + 13 with the reset D = 40, and a TX_ENABLE change with it
  apb_write(a, RegTxEnable, 32'h7F);
  apb_write(a, RegArbLead, 32'd52);
  dis_commit_now(a, 1, "L = 52, D = 40");
  dis_expect_lead(64, "after a refused commit");
  wait_slots(8);
  apb_write(a, RegTxEnable, 32'hFF);

  // The bound itself and the ends of the range
  apb_write(a, RegArbMaxLat, 32'd39);
  dis_commit_now(a, 0, "L = 52, D = 39");
  dis_expect_lead(52, "L = 52 accepted");
  apb_write(a, RegArbMaxLat, 32'd0);
  apb_write(a, RegArbLead, 32'd15);
  dis_commit_now(a, 1, "L = 15, D = 0");
  apb_write(a, RegArbLead, 32'd65);
  dis_commit_now(a, 1, "L = 65, D = 0");
  dis_expect_lead(52, "after refused range ends");
  apb_write(a, RegArbLead, 32'd16);
  dis_commit_now(a, 0, "L = 16, D = 0");
  dis_expect_lead(16, "L = 16 accepted");
  apb_write(a, RegArbMaxLat, 32'd40);
  apb_write(a, RegArbLead, 32'd53);
  dis_commit_now(a, 0, "L = 53, D = 40");
  dis_expect_lead(53, "L = 53 accepted");
  apb_read(a, RegArbLead, value);
  check_eq(value[6:0], 53, "ARB_LEAD shadow read back");
  finish_checks(0, 7'h40, 7'h00, 0);
endtask

// The arbiter's copies reach core 5 nine slots after they leave, after the
// staging slot for L = 16, and reach core 0 in discharge slots on links 33
// slots long, after their target. ARB_MAX_LAT is set to 3 so the commit is
// taken. Core 5 must fill its discharge slots with IDLE cells, and core 0
// must drop the copies that arrive after their target rather than read them
// as targets 128 slots on.
task automatic test_dis_late_copy();
  int applied;
  fe_first_hop_slots = 1;
  for (int r = 0; r < NumLinks; r++)
  for (int j = 0; j < NumCores; j++) fe_second_hop[r][j] = $urandom_range(8, 0);
  for (int j = 0; j < NumCores; j++) fe_second_hop[j][j] = 0;
  fe_second_hop[5][5] = 8 * CyclesPerSlot;
  for (int r = 1; r < NumLinks; r++) fe_second_hop[r][0] = MaxSkew * CyclesPerSlot;
  dis_refabric();
  dis_prepare();
  apb_write_all(RegReasmTimeout, 32'd4095);
  apb_write_all(RegArbMaxLat, 32'd3);
  apb_write_all(RegArbLead, 32'd16);
  dis_commit_all(applied);
  cfg_lead_changes.push_back('{slot: applied, lead: 16});
  wait_slots(80);
  traffic_setup(PatTransDiag, 0.6, 64, 1500);
  first_slot = slot_i;
  traffic_run(1500);
  drain(10_000, 2_000);
  dis_finish(0);
  dis_need_late = 1;
endtask

// ============================================================================
// Bursts, skew (findings R1 and R9)
// ============================================================================

// Bursty traffic with diagonal bursts on top. All links are awake in this
// release, so R1 reduces to the same-shift check with full diagonals.
task automatic test_dis_bursty();
  dis_prepare();
  commit_all();
  traffic_setup(PatBursty, 0.5, 64, 1500);
  first_slot = slot_i;
  for (int n = 0; n < 6; n++) begin
    traffic_run(200);
    for (int x = 0; x < cores_n; x++)
      for (int k = 0; k < 2; k++)
        void'(sb_offer(x, 7, (x + 3) % NumCores, 1 + k, 2, MaxPktBytes));
  end
  traffic_run(200);
  drain(10_000, 2_000);
  dis_finish(0);
endtask

// Static cells take link 0, four slots to every output; every other link
// takes 36. Staged cells then trail later static cells of their pair by
// about 32 slots plus staging, which LOSS_TIMEOUT must cover.
task automatic test_dis_skew();
  fe_first_hop_slots = 4;
  for (int j = 0; j < NumCores; j++) begin
    fe_second_hop[0][j] = 4 * CyclesPerSlot;
    for (int r = 1; r < NumLinks; r++) fe_second_hop[r][j] = (4 + MaxSkew) * CyclesPerSlot;
  end
  dis_refabric();
  test_dis_transdiag(0.9, DisCiWarm);
endtask

// ============================================================================
// Arbiter strap falls after an order
// ============================================================================

// verilog_format: off
localparam int StrapPlaces  = 8;
localparam int StrapRounds  = 2;
localparam int StrapLongLow = 90;
// verilog_format: on

typedef struct {
  int lead;
  int order;
  int place;
} strap_trial_t;

int dis_offered;
int dis_strap_falls;
int dis_strap_copied;

// Runs the traffic to the falling edge in the given phase of the given slot,
// offering the packets of each slot in its phase 0
task automatic dis_run_to(int slot, int phase);
  do begin
    @(negedge clk_i);
    if (phase_i == 0 && slot_i > dis_offered) begin
      dis_offer_now();
      dis_offered = slot_i;
    end
  end while (slot_i < slot || (slot_i == slot && phase_i < phase));
  check(slot_i == slot && phase_i == phase, $sformatf(
        "strap change for slot %0d phase %0d made in slot %0d phase %0d", slot, phase, slot_i,
        phase_i));
endtask

// The arbiter core samples the new strap from the phase given
task automatic dis_strap(int slot, int phase, bit value);
  dis_run_to(slot, phase);
  arbiter_en_o = value ? NumCores'(1) << arb_core : '0;
endtask

// The first copy of an order of slot q leaves in slot q + 2 and names the
// target q + L in its newest entry, and every element must route the target
// as that copy says. With the strap low in phase 0 of slot q there is no
// order, so the target stays static.
function automatic void dis_strap_judge(strap_trial_t trial);
  logic [23:0] first;
  int          target;
  int          route;
  bit          copied;
  target = trial.order + trial.lead;
  first  = obs_dec.exists(trial.order + OrderFirstCopy) ? obs_dec[trial.order+OrderFirstCopy] :
      '0;
  copied = first[0] && first[23] && int'(first[7:1]) == target % 128;
  route  = fe_route_of(0, target);
  dis_strap_falls++;
  if (copied) dis_strap_copied++;
  if (trial.place == 0) begin
    check(!first[0], $sformatf(
          "lead %0d, strap low from phase 0 of slot %0d: cells of slot %0d carry the arbiter flag",
          trial.lead, trial.order, trial.order + OrderFirstCopy));
  end else begin
    check(copied, $sformatf(
          "lead %0d, strap low from phase %0d of slot %0d: the order of slot %0d left no copy in slot %0d (fields %06h)",
          trial.lead, trial.place % 4, trial.order + trial.place / 4, trial.order,
          trial.order + OrderFirstCopy, first));
  end
  if (trial.place == 0 || copied)
    check(route == (copied ? int'(first[22:20]) : StaticRoute), $sformatf(
          "lead %0d: fabric route %0d in target slot %0d of slot %0d, first copy %06h", trial.lead,
          route, target, trial.order, first));
endfunction

// The arbiter core's strap rises, and with every row full from LOAD_THRESH 0
// its engine makes its first order in slot q = r + L + 4, r being the first
// slot whose phase 0 sees the strap high (interface section 12.6). The strap
// then falls in each phase of slot q and of slot q + 1, and rises again one
// to 90 slots later, for leads of 16, 40 and 64 on a three-slot fabric.
task automatic test_dis_strap_fall();
  int           leads    [3] = '{16, 40, 64};
  int           lead;
  int           applied;
  int           settle;
  int           rise_slot;
  int           rise_phase;
  int           first_high;
  int           order;
  int           low;
  strap_trial_t trial;
  strap_trial_t pending  [$];
  dis_short_fabric();
  dis_prepare();
  apb_write_all(RegReasmTimeout, 32'd4095);
  apb_write_all(RegArbMaxLat, 32'd3);
  apb_write_all(RegLoadThresh, 32'd0);
  commit_all();
  cfg_load_on  = 0;
  cfg_load_off = 0;
  traffic_setup(PatUniform, 0.5, 64, 1500);
  first_slot       = slot_i;
  dis_offered      = slot_i;
  dis_strap_falls  = 0;
  dis_strap_copied = 0;
  dis_run_to(slot_i + 100, 0);
  check(fe_discharges_in(first_slot, slot_i) > 0, "no discharge slot before the strap falls");

  lead = cfg_lead;
  low  = 1;
  foreach (leads[n]) begin
    // The strap is low across the lead change and its quiet period
    dis_strap(slot_i + 1, 1, 0);
    settle = slot_i + 1;
    if (leads[n] != lead) begin
      apb_write_all(RegArbLead, 32'(leads[n]));
      dis_commit_all(applied);
      cfg_lead_changes.push_back('{slot: applied, lead: leads[n]});
      settle = applied + ((leads[n] > lead) ? leads[n] : lead) + 4;
      lead   = leads[n];
    end
    for (int round = 0; round < StrapRounds; round++) begin
      for (int place = 0; place < StrapPlaces; place++) begin
        rise_slot  = (slot_i + 1 + low > settle) ? slot_i + 1 + low : settle;
        rise_phase = (place + 2 * round) % 4;
        dis_strap(rise_slot, rise_phase, 1);
        first_high = (rise_phase == 0) ? rise_slot : rise_slot + 1;
        order      = first_high + lead + 4;
        dis_strap(order + place / 4, place % 4, 0);
        pending.push_back('{lead: lead, order: order, place: place});
        while (pending.size() > 0 && pending[0].order + pending[0].lead < slot_i - 2)
          dis_strap_judge(pending.pop_front());
        low = (round == 0) ? 1 + place % 3 : 4 + 3 * place;
        if (n == 1 && round == 1 && place == StrapPlaces - 1) low = StrapLongLow;
      end
    end
  end
  dis_strap(slot_i + 1 + low, 3, 1);
  first_high = slot_i + 1;
  dis_run_to(first_high + 2 * lead + 30, 0);
  while (pending.size() > 0) dis_strap_judge(pending.pop_front());
  $display("  strap fell %0d times after an order slot, %0d orders left their first copy",
           dis_strap_falls, dis_strap_copied);
  check(fe_discharges_in(first_high + lead, slot_i) > 0, "no discharge slot after the last rise");
  drain(10_000, 2_000);
  check(rtl_built, "no core sent a row or a decision field: load monitor and arbiter not built");
  check_eq(shift_fe_disagree, 0, "slots in which the fabric elements disagree");
  check_eq(shift_bad_dst, 0, "cells sent against the fabric's route");
  finish_checks(0, 7'h40, 7'h00, 0);
endtask

// ============================================================================
// Selection
// ============================================================================

task automatic dis_select(string name);
  case (name)
    "dis_transdiag_30":    test_dis_transdiag(0.3, DisCiWarm);
    "dis_transdiag_60":    test_dis_transdiag(0.6, DisCiWarm);
    "dis_transdiag_90":    test_dis_transdiag(0.9, DisCiWarm);
    "dis_measure_30":      test_dis_transdiag(0.3, DisMeasWarm);
    "dis_measure_60":      test_dis_transdiag(0.6, DisMeasWarm);
    "dis_measure_90":      test_dis_transdiag(0.9, DisMeasWarm);
    "dis_one_voq":         test_dis_one_voq();
    "dis_drain":           test_dis_drain();
    "dis_link_drop":       test_dis_link_drop();
    "dis_stage_drop":      test_dis_stage_drop();
    "dis_reset_arbiter":   test_dis_reset_arbiter();
    "dis_arb_link_off":    test_dis_arb_link_off();
    "dis_lead_change":     test_dis_lead_change();
    "dis_lead_refused":    test_dis_lead_refused();
    "dis_late_copy":       test_dis_late_copy();
    "dis_bursty":          test_dis_bursty();
    "dis_skew":            test_dis_skew();
    "dis_strap_fall":      test_dis_strap_fall();
    default:               fail($sformatf("no test named %s", name));
  endcase
endtask
