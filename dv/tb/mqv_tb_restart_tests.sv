// ============================================================================
// mqv_tb_restart_tests.sv : RESTART, link loss and hot reset tests
// ============================================================================

// verilog_format: off
localparam int RstQuietReset   = 96;
localparam int RstQuietLow     = 10;
localparam int RstQuietMin     = 81;
localparam int RstPipeSlots    = 4;
localparam int RstIrqBit       = 10;
localparam int RstLongCells    = 256;
localparam int RstNumSrcCtr    = 3;
localparam int RstQuietDrop    = 0;
localparam int RstRestarts     = 1;
localparam int RstRestartRx    = 2;
// verilog_format: on

longint rst_ctr       [NumCores][NumCores][RstNumSrcCtr];
longint rst_drop_base;
int     rst_expect_lo [NumCores][NumCores];
int     rst_expect_hi [NumCores][NumCores];
int     rst_resets    [NumCores];
int     rst_max_lat;
bit     rst_misroute_ok;
int     rst_crc_extra;
int     rst_probe_ids [$];
bit [NumCores-1:0] rst_probe_mask;
bit     rst_lost_exact;
int     rst_stale_core;
int     rst_stale_src;

logic [NumCores-1:0] rst_prev_n;

// Reset edges of each core for the loss accounting and the quiet periods
always @(posedge clk_i) begin
  for (int c = 0; c < NumCores; c++) begin
    if (rst_prev_n[c] && !core_rst_no[c]) sb_rst_core_reset(c, cycle_i);
    if (!rst_prev_n[c] && core_rst_no[c]) begin
      sb_rst_synced(c, longint'(sync_base[c]) * CyclesPerSlot);
      crd_quiet_synced(c, longint'(sync_base[c]) * CyclesPerSlot);
    end
  end
  rst_prev_n <= core_rst_no;
end

// ============================================================================
// Helpers
// ============================================================================

function automatic int rst_quiet_slots(int quiet_reg, int max_lat);
  int slots;
  slots = quiet_reg;
  if (2 * max_lat + 4 > slots) slots = 2 * max_lat + 4;
  if (RstQuietMin > slots) slots = RstQuietMin;
  return slots;
endfunction

// Every cell of a pair restart is accounted from here on; TX drops of
// staged cells show as holes in the tags
task automatic rst_begin();
  sb_rst_init();
  tx_gaps_ok      = 1;
  rst_max_lat     = 40;
  rst_misroute_ok = 0;
  rst_crc_extra   = 0;
  rst_probe_ids.delete();
  rst_probe_mask  = '0;
  rst_lost_exact  = 0;
  rst_stale_core  = -1;
  rst_stale_src   = -1;
  rst_drop_base   = tx_drop_found;

  // The RESTART cells of the chassis reset at the start are all heard in
  // a running quiet period, so they count in no RSQ_RESTART
  for (int d = 0; d < NumCores; d++) begin
    rst_resets[d] = 0;
    for (int s = 0; s < NumCores; s++) begin
      rst_expect_lo[d][s] = 0;
      rst_expect_hi[d][s] = 0;
    end
  end
endtask

// Quiet length of every core once a QUIET write is committed
function automatic void rst_quiet_all(int quiet_reg);
  for (int c = 0; c < NumCores; c++) quiet_slots[c] = rst_quiet_slots(quiet_reg, MaxOneWay);
endfunction

// Core d expects between low and high restarts toward source s
function automatic void rst_expect(int d, int s, int low, int high);
  rst_expect_lo[d][s] += low;
  rst_expect_hi[d][s] += high;
endfunction

// RX link r of core j goes down and up, so both ends of its static pair
// restart once, and link 0 restarts the internal pair once. The credit
// monitor rebases the pair's counts itself.
function automatic void rst_link_up(int j, int r);
  int x;
  x = (j - r + NumCores) % NumCores;
  rst_expect(j, x, 1, 1);
  if (x != j) rst_expect(x, j, 1, 1);
endfunction

// Every link at the given one-way latency in slots, set in a chassis reset
task automatic rst_refabric(int one_way_slots);
  fe_first_hop_slots = 4;
  for (int r = 0; r < NumLinks; r++)
  for (int j = 0; j < NumCores; j++)
  fe_second_hop[r][j] = (one_way_slots - fe_first_hop_slots) * CyclesPerSlot;
  chassis_reset(16);
  model_valid   = 1;
  rst_drop_base = tx_drop_found;
  wait_synced();
  for (int c = 0; c < NumCores; c++)
  for (int l = 0; l < NumLinks; l++) rst_restart_tx[c][l] = 0;
endtask

task automatic rst_read_counters();
  for (int c = 0; c < cores_n; c++)
  for (int s = 0; s < cores_n; s++)
  for (int k = 0; k < RstNumSrcCtr; k++)
  read_ctr48(c, RegSrcPwr + 12'(32 * s + 8 * k), rst_ctr[c][s][k]);
endtask

// Hot reset of one core under traffic, with a QUIET write held over the
// release so that it completes in the first cycle after reset
task automatic rst_core_hot(int victim, int hold_slots);
  apb_cmd_t    cmd;
  apb_res_t    res;
  logic [31:0] value;
  @(negedge clk_i);
  core_rst_no[victim] = 1'b0;
  sb_core_reset(victim);
  fabric_tally_clear(victim);
  apb_cmd_q[victim].delete();
  traffic_run(hold_slots);

  cmd.write = 1;
  cmd.addr  = RegQuiet;
  cmd.data  = 32'(RstQuietReset);
  apb_cmd_q[victim].push_back(cmd);
  release_at_safe_cycle(8'(1 << victim));
  apb_wait(victim, res);
  check(!res.slverr, $sformatf("core %0d: QUIET write held through reset", victim));
  apb_read(victim, RegQuiet, value);
  check_eq(value, RstQuietReset, $sformatf(
           "core %0d: QUIET written in the first cycle after reset", victim));
  rst_resets[victim]++;
  for (int d = 0; d < cores_n; d++) if (d != victim) rst_expect(d, victim, 1, 1);
endtask

// Packets from the core to every peer and back, offered once its quiet
// periods are over; each must be delivered
task automatic rst_probe(int core);
  for (int d = 0; d < cores_n; d++) begin
    if (d == core) continue;
    rst_probe_ids.push_back(sb_offer(core, d % NumChans, d, (core + d) % NumChans, d % NumCls,
                                     64 + 40 * d));
    rst_probe_ids.push_back(sb_offer(d, core % NumChans, core, d % NumChans, core % NumCls,
                                     600 + 40 * d));
  end
endtask

// Packets of one pair on many VOQs, so that the pair's grants run far
// ahead of a link outage
task automatic rst_offer_pair(int src, int om, int classes, int per_voq, int bytes);
  for (int n = 0; n < per_voq; n++)
  for (int p = 0; p < ports_n; p++)
  for (int c = 0; c < classes; c++) void'(sb_offer(src, p, om, p, c, bytes));
endtask

// Egress space at rest, after the drain and the credit settle. CRD_FREE is
// the free cells less the reservations in flight (interface 14.9), and no
// register shows the two apart. Every cell must be back in the buffer and
// every reservation in flight must be a balance that an input module holds
// toward the core, so CRD_FREE must equal the buffer less those balances.
// Each balance must lie within the standing allowances A(c) of the run, so
// the expected value does not rest on the balances alone (finding R6).
task automatic rst_check_rest();
  logic   [31:0] value;
  longint        held;
  longint        by_src    [NumCores];
  int            off_allow;
  check(crd_built, "egress space at rest: no credit field or grant seen, cannot be checked");
  if (!crd_built) return;
  for (int d = 0; d < cores_n; d++) begin
    held      = 0;
    off_allow = 0;
    for (int s = 0; s < cores_n; s++) begin
      by_src[s] = 0;
      for (int e = 0; e < FlowsPerPair; e++) begin
        longint balance;
        balance = balance_probe[s][d*FlowsPerPair+e];
        by_src[s] += balance;
        if (balance < crd_allow[e%NumCls] || balance > crd_allow_max[e%NumCls]) off_allow++;
      end
      held += by_src[s];
    end
    check_eq(off_allow, 0, $sformatf(
             "core %0d: balances at rest toward it outside the allowances A(c) of the run", d));
    apb_read(d, RegCrdFree, value);
    check_eq(value[12:0], EbufCells - held, $sformatf(
             "core %0d: CRD_FREE at rest against the buffer less the balances toward it", d));
    if (value[12:0] != EbufCells - held || off_allow != 0)
      $display("  core %0d: balances toward it by source %0d %0d %0d %0d %0d %0d %0d %0d", d,
               by_src[0], by_src[1], by_src[2], by_src[3], by_src[4], by_src[5], by_src[6],
               by_src[7]);
  end
endtask

// ============================================================================
// End-of-test checks of interface section 15.5
// ============================================================================

task automatic rst_final();
  longint      lost      [NumCores][NumCores];
  longint      quiet     [NumCores][NumCores];
  longint      crc       [NumCores];
  longint      pkt_drops [NumCores];
  longint      crc_extra;
  longint      admit;
  logic [31:0] irq_status;

  credit_settle();
  read_counters();
  rst_read_counters();
  for (int d = 0; d < cores_n; d++) begin
    crc[d]       = 0;
    pkt_drops[d] = 0;
    for (int l = 0; l < ports_n; l++) crc[d] += ctr_lnk[d][l][LnkCrcErr];
    for (int p = 0; p < ports_n; p++)
    pkt_drops[d] += ctr_ebm[d][p][EbmDropGap] + ctr_ebm[d][p][EbmDropTimeout];
    for (int s = 0; s < cores_n; s++) begin
      lost[d][s]  = ctr_rsq[d][s][RsqLost];
      quiet[d][s] = rst_ctr[d][s][RstQuietDrop];
    end
  end
  admit = 0;
  for (int c = 0; c < cores_n; c++)
  for (int ch = 0; ch < ports_n; ch++) admit += ctr_ing[c][ch][IngDropAdmit];
  sb_tx_tails();
  sb_rst_accounting(lost, quiet, crc, pkt_drops, admit);
  foreach (rst_probe_ids[k])
  check(!pkts.exists(rst_probe_ids[k]), $sformatf(
        "restart: probe packet %0d to or from a restarted core not delivered", rst_probe_ids[k]));
  crd_final(1);
  rep_final();
  rst_check_rest();

  // Counters of every core
  crc_extra = 0;
  for (int d = 0; d < cores_n; d++) begin
    for (int l = 0; l < ports_n; l++) begin
      string w;
      w = $sformatf("core %0d link %0d", d, l);
      check_eq(ctr_lnk[d][l][LnkCellsTx], tx_data_cnt[d][l], {w, ": LNK_CELLS_TX"});
      check(ctr_lnk[d][l][LnkCrcErr] >= fe_crc_bad[l][d], $sformatf(
            "%s: LNK_CRC_ERR %0d below the %0d cells the fabric corrupted", w,
            ctr_lnk[d][l][LnkCrcErr], fe_crc_bad[l][d]));
      crc_extra += ctr_lnk[d][l][LnkCrcErr] - fe_crc_bad[l][d];
      check_eq(ctr_lnk[d][l][LnkDown], fe_down_events[l][d], {w, ": LNK_DOWN"});
      if (!rst_misroute_ok) check_eq(ctr_lnk[d][l][LnkMisroute], 0, {w, ": LNK_MISROUTE"});
    end
    for (int p = 0; p < ports_n; p++)
    check_eq(ctr_ebm[d][p][EbmPktOut], deliv_cnt[d][p], $sformatf(
             "core %0d port %0d: EBM_PKT_OUT", d, p));
    for (int s = 0; s < cores_n; s++) begin
      string w;
      w = $sformatf("core %0d source %0d", d, s);
      check_eq(ctr_rsq[d][s][RsqLate], 0, {w, ": RSQ_LATE"});
      check_eq(ctr_rsq[d][s][RsqDup], 0, {w, ": RSQ_DUP"});
      check_eq(ctr_rsq[d][s][RsqOutOfWindow], 0, {w, ": RSQ_OUT_OF_WINDOW"});
      check_eq(ctr_rsq[d][s][RsqNoBuffer], 0, {w, ": RSQ_NO_BUFFER"});
      if (rst_resets[d] > 0) continue;
      check_range(rst_ctr[d][s][RstRestarts], rst_expect_lo[d][s], rst_expect_hi[d][s], {
                  w, ": RSQ_RESTART"});
      if (rst_expect_lo[d][s] > 0)
        check(rst_ctr[d][s][RstRestartRx] >= rst_expect_lo[d][s], {
              w, ": LNK_RESTART_RX below one cell per restart"});
      check_range(rst_ctr[d][s][RstRestartRx], fe_restart_heard[s][d],
                  fe_restart_heard[s][d] + fe_restart_maybe[s][d], {
                  w, ": LNK_RESTART_RX against the RESTART cells on the static path"});
      if (rst_expect_hi[d][s] == 0)
        check_eq(rst_ctr[d][s][RstQuietDrop], 0, {w, ": RSQ_QUIET_DROP without a restart"});
    end

    // Status bit 10 follows RSQ_RESTART
    begin
      bit any;
      any = 0;
      for (int s = 0; s < cores_n; s++) if (rst_ctr[d][s][RstRestarts] != 0) any = 1;
      apb_read(d, RegIrqStatus, irq_status);
      if (rst_resets[d] == 0)
        check(irq_status[RstIrqBit] == any, $sformatf(
              "core %0d: IRQ_STATUS bit 10 %0d with RSQ_RESTART %s", d, irq_status[RstIrqBit],
              any ? "counting" : "all 0"));
    end
  end

  // A cell cut short by a reset is one CRC error at its receiver
  check(crc_extra <= rst_crc_extra, $sformatf(
        "CRC errors beyond the fabric's: %0d, at most %0d cut cells expected", crc_extra,
        rst_crc_extra));
  $display("  restart counters: %0d CRC errors from cut cells, %0d probe packets", crc_extra,
           rst_probe_ids.size());
  for (int c = 0; c < cores_n; c++)
  for (int d = 0; d < cores_n; d++)
  if (rst_pair_zero[c][d] != 0)
    $display("  core %0d restarted pair_seq toward core %0d %0d times", c, d, rst_pair_zero[c][d]);

  // Cells dropped at TX by a pair restart against the tag holes and the
  // packets dropped whole, and in each core against its picks that never
  // left
  begin
    longint stage;
    longint core_stage;
    longint unsent;
    stage = 0;
    for (int c = 0; c < cores_n; c++) begin
      core_stage = 0;
      unsent     = 0;
      for (int l = 0; l < ports_n; l++) core_stage += ctr_lnk[c][l][LnkStageDrop];
      for (int v = 0; v < NumVoqs; v++) unsent += im_picked[c][v] - im_sent[c][v];
      stage += core_stage;
      if (crd_built)
        check_eq(core_stage, unsent, $sformatf(
                 "core %0d: LNK_STAGE_DROP against the cells picked and not sent", c));
    end
    check_eq(stage, tx_drop_found - rst_drop_base + rst_whole_cells,
             "LNK_STAGE_DROP against the cells missing at TX");
  end
endtask

// RESTART cells sent on each link since the core's release. A core reset
// sends one in every slot of its quiet period; a link-up restart sends them
// only in static slots, so discharge slots may take a few.
function automatic void rst_check_restart_cells(int core, int expected, bit every_link,
                                                int link = 0);
  int low;
  low = every_link ? expected - 1 : expected - expected / 8;
  for (int l = 0; l < NumLinks; l++) begin
    if (!every_link && l != link) continue;
    check_range(rst_restart_tx[core][l], low, expected + 1, $sformatf(
                "core %0d link %0d: RESTART cells sent in one quiet period", core, l));
  end
endfunction

// ============================================================================
// Lone resets, checked against the losses of section 15.5
// ============================================================================

// A reset of one core leaves one restart at every peer
task automatic rst_lone_begin(int victim);
  rst_begin();
  rst_crc_extra      = NumLinks;
  rst_resets[victim] = 1;
  for (int d = 0; d < cores_n; d++) if (d != victim) rst_expect(d, victim, 1, 1);
endtask

// A further reset of the same core, one quiet period after the last
function automatic void rst_lone_again(int victim);
  rst_resets[victim]++;
  for (int d = 0; d < cores_n; d++) if (d != victim) rst_expect(d, victim, 1, 1);
endfunction

// ============================================================================
// Tests
// ============================================================================

// R5: a link-up restart with QUIET below its floor at the 40-slot latency.
// The far end keeps sending until it hears RESTART, so its last old cells
// arrive nearly twice the latency later and must fall in the quiet period.
task automatic test_rst_quiet();
  int j;
  int r;
  int x;
  set_sinks(80, 100);
  apb_write_all(RegQuiet, 32'(RstQuietLow));
  commit_all();
  rst_quiet_all(RstQuietLow);
  traffic_setup(PatUniform, 0.4, 64, 1500);
  traffic_run(400);

  j = 5;
  r = 3;
  x = (j - r + NumCores) % NumCores;
  fe_down_from[r][j] = slot_i + 5;
  fe_down_to[r][j]   = slot_i + 35;
  rst_link_up(j, r);
  traffic_run(1000);
  rst_check_restart_cells(j, rst_quiet_slots(RstQuietLow, MaxOneWay), 0,
                          (x - j + NumCores) % NumCores);
  rst_probe_mask = (1 << x) | (1 << j);
  rst_stale_core = j;
  rst_stale_src  = x;
endtask

// Case S2: an outage of RX link r of core j, short or longer than the
// pair's window, then link up; both ends of the pair restart
task automatic test_rst_link(bit long_outage);
  int     j;
  int     r;
  int     x;
  longint hit_before;
  longint hit;
  set_sinks(80, 100);
  apb_write_all(RegReasmTimeout, 32'd300);

  // The peer sends into the outage only against credits that it already
  // holds, so the long case provisions W + A(c) = 62 and unpaced grants to
  // lose more than a window of the pair
  if (long_outage) crd_provision_free();
  commit_all();
  traffic_setup(PatUniform, 0.3, 64, 1500);
  traffic_run(300);

  j = 6;
  r = 2;
  x = (j - r + NumCores) % NumCores;
  if (long_outage) rst_offer_pair(x, j, 2, 8, 1680);
  traffic_run(40);
  hit_before = fe_src_hit[x][j];
  fe_down_from[r][j] = slot_i + 2;
  fe_down_to[r][j]   = slot_i + (long_outage ? 600 : 25);
  rst_link_up(j, r);
  traffic_run(long_outage ? 1200 : 600);
  hit = fe_src_hit[x][j] - hit_before;
  $display("  outage of link %0d into core %0d: %0d DATA cells of pair %0d to %0d lost", r, j, hit,
           x, j);
  if (long_outage)
    check(hit > RstLongCells, $sformatf(
          "long outage: %0d cells of the pair lost, need more than %0d", hit, RstLongCells));
  rst_probe_mask = (1 << x) | (1 << j);
endtask

// CRC corruption at a fixed rate, then in bursts that take links down
task automatic test_rst_crc(bit bursts);
  set_sinks(80, 100);
  apb_write_all(RegReasmTimeout, 32'd300);
  commit_all();
  traffic_setup(PatUniform, 0.4, 64, 1500);
  traffic_run(300);
  if (!bursts) begin
    fe_corrupt_ppm = 2000;
    traffic_run(1000);
    fe_corrupt_ppm = 0;
    rst_lost_exact = 1;
  end else begin
    // Six bad cells take a link down on the fourth, four good ones bring it up
    for (int k = 0; k < 3; k++) begin
      fe_corrupt_cells[1+2*k][(2+3*k)%NumCores] = 6;
      rst_link_up((2 + 3 * k) % NumCores, 1 + 2 * k);
      traffic_run(250);
    end
  end
  traffic_run(600);
endtask

// A link into a core goes down for the cells of a discharge slot
task automatic test_rst_dis_drop();
  int target;
  int shift;
  int j;
  int r;
  int arrive;
  apb_write_all(RegReasmTimeout, 32'd300);
  commit_all();
  traffic_setup(PatTransDiag, 0.6, 64, 1500);
  traffic_run(400);
  target = -1;
  for (int n = 0; n < 1500 && target < 0; n++) begin
    target = fe_next_discharge(slot_i + 8, slot_i, shift);
    if (target < 0) traffic_run(1);
  end
  check(target > 0, "a discharge slot for the link drop");
  if (target > 0) begin
    j      = (arb_core + 3) % NumCores;
    r      = 5;
    arrive = target + fe_first_hop_slots + fe_second_hop[r][j] / CyclesPerSlot;
    fe_down_from[r][j] = arrive - 1;
    fe_down_to[r][j]   = arrive + 12;
    rst_link_up(j, r);
    $display("  link %0d into core %0d down in slots %0d to %0d for discharge slot %0d (shift %0d)",
             r, j, arrive - 1, arrive + 12, target, shift);
  end
  traffic_run(800);
endtask

// Hot resets of one core under traffic. Away from the arbiter every link
// takes the 40-slot latency and the peers' QUIET is below its floor. With
// down_slots set, the fabric holds the static link from the core to one
// peer down across the reset and its quiet period.
task automatic test_rst_hot(int victim, int down_slots, int resets);
  int j;
  int r;
  if (victim != arb_core) begin
    set_sinks(70, 100);
    apb_write_all(RegQuiet, 32'(RstQuietLow));
  end
  apb_write_all(RegReasmTimeout, 32'd300);
  commit_all();
  if (victim != arb_core) rst_quiet_all(RstQuietLow);
  traffic_setup((victim == arb_core) ? PatTransDiag : PatUniform, (resets > 1) ? 0.4 : 0.5, 64,
                1500);
  traffic_run(500);
  rst_misroute_ok = (victim == arb_core);
  if (down_slots > 0) begin
    j = (victim + 2) % NumCores;
    r = 2;
    fe_down_from[r][j] = slot_i + 1;
    fe_down_to[r][j]   = slot_i + down_slots;
  end
  for (int n = 0; n < resets; n++) begin
    rst_core_hot(victim, 3 + n);
    rst_crc_extra += NumLinks;
    traffic_run(down_slots + 400 + 17 * n);
    if (n == 0) rst_check_restart_cells(victim, RstQuietReset, 1);
  end
  traffic_run(600);
  rst_probe_mask = 1 << victim;
endtask

// Reset of every fabric element while the cores run. The elements lose the
// cells inside them and their decision tables, and each core reads its
// status in the first cycle after the reset ends.
task automatic test_rst_fabric();
  apb_cmd_t cmd;
  apb_res_t res;
  set_sinks(70, 100);
  apb_write_all(RegReasmTimeout, 32'd300);
  commit_all();
  traffic_setup(PatUniform, 0.3, 64, 1500);
  traffic_run(500);

  // Every output may be cut inside a cell. Cells inside the elements vanish
  // without a fabric tally, so the credit chain leaves every pair out and
  // the egress space check stands for it.
  rst_crc_extra   = NumLinks * NumCores;
  rst_misroute_ok = 1;
  for (int s = 0; s < NumCores; s++)
  for (int d = 0; d < NumCores; d++) pair_void[s][d] = 1;
  @(negedge clk_i);
  fe_rst_no = 1'b0;
  traffic_run(20);
  @(negedge clk_i);
  fe_rst_no = 1'b1;
  cmd.write = 0;
  cmd.addr  = RegStatus;
  cmd.data  = '0;
  for (int c = 0; c < cores_n; c++) apb_cmd_q[c].push_back(cmd);
  for (int c = 0; c < cores_n; c++) begin
    apb_wait(c, res);
    check(!res.slverr && res.rdata[0], $sformatf(
          "core %0d: STATUS read as the fabric leaves reset %08h", c, res.rdata));
  end
  traffic_run(1000);
endtask

// ============================================================================
// Selection
// ============================================================================

// Every test task has one call site, because each site gets its own copy
// in the generated model. The checks of 15.5 run once, at the end.
task automatic rst_select(string name);
  int victim;
  int down_slots;
  int resets;
  bit hot;
  victim     = -1;
  down_slots = 0;
  resets     = 1;
  hot        = 0;
  case (name)
    "reset_core":        victim = 3;
    "reset_arbiter":     victim = arb_core;
    "dis_reset_arbiter": victim = arb_core;
    "dis_reset_order":   victim = arb_core;
    "pwr_reset":         victim = 5;
    default:             ;
  endcase
  if (victim >= 0) rst_lone_begin(victim);
  else rst_begin();
  if (name == "rst_quiet" || name == "rst_core" || name == "rst_reset_down")
    rst_refabric(MaxOneWay);
  if (name == "rst_dis_drop" || name == "rst_arb") dis_prepare();

  case (name)
    "reset_core", "reset_arbiter": test_reset_core(victim);
    "dis_reset_arbiter": begin
      rst_misroute_ok = 1;
      test_dis_reset_arbiter();
    end
    "dis_reset_order": begin
      rst_misroute_ok = 1;
      test_dis_reset_order();
    end
    "pwr_reset":       test_pwr_reset(victim);
    "rst_quiet":       test_rst_quiet();
    "rst_link_short", "rst_link_long": test_rst_link(name == "rst_link_long");
    "rst_crc_rate", "rst_crc_burst": test_rst_crc(name == "rst_crc_burst");
    "rst_dis_drop":    test_rst_dis_drop();
    "rst_core": begin
      victim = 5;
      hot    = 1;
    end
    "rst_arb": begin
      victim = arb_core;
      hot    = 1;
    end
    "rst_reset_down": begin
      victim     = 3;
      down_slots = 300;
      hot        = 1;
    end
    "rst_reserve": begin
      victim = 4;
      resets = 10;
      hot    = 1;
    end
    "rst_fabric":      test_rst_fabric();
    default:           fail($sformatf("no test named %s", name));
  endcase
  if (hot) test_rst_hot(victim, down_slots, resets);
  if (name == "reset_core" || name == "reset_arbiter" || name == "dis_reset_arbiter" ||
      name == "dis_reset_order" || name == "pwr_reset") begin
    rst_check_restart_cells(victim, RstQuietReset, 1);
    rst_probe_mask = 1 << victim;
  end

  for (int c = 0; c < NumCores; c++) if (rst_probe_mask[c]) rst_probe(c);
  drain(10_000, 2_000);
  rst_final();
  if (rst_lost_exact)
    for (int d = 0; d < cores_n; d++)
    for (int s = 0; s < cores_n; s++)
    check_range(ctr_rsq[d][s][RsqLost], fe_src_hit[s][d], fe_src_hit[s][d] + fe_src_maybe[s][d],
                $sformatf("core %0d source %0d: RSQ_LOST against corrupted cells", d, s));
  if (rst_stale_core >= 0) begin
    check(rst_ctr[rst_stale_core][rst_stale_src][RstQuietDrop] > 0, $sformatf(
          "core %0d: no stale cell of core %0d fell in the quiet period", rst_stale_core,
          rst_stale_src));
    $display("  core %0d dropped %0d stale cells of core %0d in its quiet period",
             rst_stale_core, rst_ctr[rst_stale_core][rst_stale_src][RstQuietDrop], rst_stale_src);
  end
  if (victim >= 0) $display("  %0d resets of core %0d", resets, victim);
endtask
