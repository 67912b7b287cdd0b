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

logic [NumCores-1:0] rst_prev_n;

// Reset edges of each core for the loss accounting
always @(posedge clk_i) begin
  for (int c = 0; c < NumCores; c++) begin
    if (rst_prev_n[c] && !core_rst_no[c]) sb_rst_core_reset(c, cycle_i);
    if (!rst_prev_n[c] && core_rst_no[c])
      sb_rst_synced(c, longint'(sync_base[c]) * CyclesPerSlot);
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
  rst_drop_base   = tx_drop_found;

  // Every core restarts every peer once after the reset at the start
  for (int d = 0; d < NumCores; d++) begin
    rst_resets[d] = 0;
    for (int s = 0; s < NumCores; s++) begin
      rst_expect_lo[d][s] = (d != s);
      rst_expect_hi[d][s] = (d != s);
    end
  end
endtask

// Core d expects between low and high restarts toward source s
function automatic void rst_expect(int d, int s, int low, int high);
  rst_expect_lo[d][s] += low;
  rst_expect_hi[d][s] += high;
endfunction

// RX link r of core j goes down and up, so both ends of its static pair
// restart once. The credit chain of the testbench leaves the pair out,
// because both ends rebase their counts.
function automatic void rst_link_up(int j, int r);
  int x;
  x = (j - r + NumCores) % NumCores;
  rst_expect(j, x, 1, 1);
  rst_expect(x, j, 1, 1);
  pair_void[x][j] = 1;
  pair_void[j][x] = 1;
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
  for (int d = 0; d < NumCores; d++)
  for (int s = 0; s < NumCores; s++) if (d != s) rst_expect(d, s, 1, 1);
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

// Egress space at rest: free cells less the reservations in flight equal
// the buffer less every balance held toward the OM (finding R6)
task automatic rst_check_space();
  logic   [31:0] value;
  longint        held;
  for (int d = 0; d < cores_n; d++) begin
    held = 0;
    for (int s = 0; s < cores_n; s++)
    for (int e = 0; e < FlowsPerPair; e++) held += balance_probe[s][d*FlowsPerPair+e];
    apb_read(d, RegCrdFree, value);
    check_eq(value[12:0], EbufCells - held, $sformatf(
             "core %0d: CRD_FREE at rest against the buffer less the balances toward it", d));
  end
endtask

// ============================================================================
// End-of-test checks of interface section 15.5
// ============================================================================

task automatic rst_final();
  longint      lost      [NumCores][NumCores];
  longint      quiet     [NumCores][NumCores];
  longint      crc       [NumCores];
  longint      crc_extra;
  longint      admit;
  logic [31:0] irq_status;

  credit_settle();
  read_counters();
  rst_read_counters();
  for (int d = 0; d < cores_n; d++) begin
    crc[d] = 0;
    for (int l = 0; l < ports_n; l++) crc[d] += ctr_lnk[d][l][LnkCrcErr];
    for (int s = 0; s < cores_n; s++) begin
      lost[d][s]  = ctr_rsq[d][s][RsqLost];
      quiet[d][s] = rst_ctr[d][s][RstQuietDrop];
    end
  end
  admit = 0;
  for (int c = 0; c < cores_n; c++)
  for (int ch = 0; ch < ports_n; ch++) admit += ctr_ing[c][ch][IngDropAdmit];
  sb_tx_tails();
  sb_rst_accounting(lost, quiet, crc, admit);
  foreach (rst_probe_ids[k])
  check(!pkts.exists(rst_probe_ids[k]), $sformatf(
        "restart: probe packet %0d to or from a restarted core not delivered", rst_probe_ids[k]));
  crd_final(1);
  if (crd_built) rst_check_space();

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
      if (d == s || rst_resets[d] > 0) continue;
      check_range(rst_ctr[d][s][RstRestarts], rst_expect_lo[d][s], rst_expect_hi[d][s], {
                  w, ": RSQ_RESTART"});
      if (rst_expect_lo[d][s] > 0)
        check(rst_ctr[d][s][RstRestartRx] >= rst_expect_lo[d][s], {
              w, ": LNK_RESTART_RX below one cell per restart"});
      if (rst_expect_hi[d][s] == 0) begin
        check_eq(rst_ctr[d][s][RstRestartRx], 0, {w, ": LNK_RESTART_RX without a restart"});
        check_eq(rst_ctr[d][s][RstQuietDrop], 0, {w, ": RSQ_QUIET_DROP without a restart"});
      end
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

  // Cells dropped at TX by a pair restart against the tag holes
  begin
    longint stage;
    stage = 0;
    for (int c = 0; c < cores_n; c++)
    for (int l = 0; l < ports_n; l++) stage += ctr_lnk[c][l][LnkStageDrop];
    check_eq(stage, tx_drop_found - rst_drop_base,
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

task automatic rst_lone_end(int victim);
  rst_check_restart_cells(victim, RstQuietReset, 1);
  rst_probe(victim);
  drain(10_000, 2_000);
  rst_final();
endtask

task automatic rst_lone_reset(string name);
  int victim;
  victim = (name == "reset_core") ? 3 : (name == "dis_reset_arbiter") ? arb_core : 0;
  rst_lone_begin(victim);
  if (name == "dis_reset_arbiter") begin
    rst_misroute_ok = 1;
    test_dis_reset_arbiter();
  end else begin
    test_reset_core(victim);
  end
  rst_lone_end(victim);
endtask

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
  int down_at;
  rst_begin();
  rst_refabric(MaxOneWay);
  set_sinks(80, 100);
  apb_write_all(RegQuiet, 32'(RstQuietLow));
  commit_all();
  traffic_setup(PatUniform, 0.4, 64, 1500);
  traffic_run(400);

  j = 5;
  r = 3;
  x = (j - r + NumCores) % NumCores;
  down_at = slot_i + 5;
  fe_down_from[r][j] = down_at;
  fe_down_to[r][j]   = down_at + 30;
  rst_link_up(j, r);
  traffic_run(1000);
  rst_check_restart_cells(j, rst_quiet_slots(RstQuietLow, MaxOneWay), 0,
                          (x - j + NumCores) % NumCores);
  rst_probe(x);
  rst_probe(j);
  drain(10_000, 2_000);
  rst_final();
  check(rst_ctr[j][x][RstQuietDrop] > 0, $sformatf(
        "core %0d: no stale cell of core %0d fell in the quiet period", j, x));
  $display("  core %0d dropped %0d stale cells of core %0d in its quiet period", j,
           rst_ctr[j][x][RstQuietDrop], x);
endtask

// R6: ten hot resets of one core under traffic. Every other core must
// release the reservations of each restart, so its egress space returns
// to the buffer less the balances at rest.
task automatic test_rst_reserve();
  int victim;
  victim = 4;
  rst_begin();
  set_sinks(70, 100);
  apb_write_all(RegReasmTimeout, 32'd300);
  commit_all();
  traffic_setup(PatUniform, 0.4, 64, 1500);
  traffic_run(300);
  for (int n = 0; n < 10; n++) begin
    rst_core_hot(victim, 3 + n);
    rst_crc_extra += NumLinks;
    traffic_run(300 + 17 * n);
  end
  traffic_run(400);
  rst_probe(victim);
  drain(10_000, 2_000);
  rst_final();
  $display("  %0d resets of core %0d", rst_resets[victim], victim);
endtask

// Case S2: an outage of RX link r of core j, short or longer than the
// pair's window, then link up; both ends of the pair restart
task automatic test_rst_link(bit long_outage);
  int     j;
  int     r;
  int     x;
  longint hit_before;
  longint hit;
  rst_begin();
  set_sinks(80, 100);
  apb_write_all(RegReasmTimeout, 32'd300);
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
  rst_probe(x);
  rst_probe(j);
  drain(10_000, 2_000);
  rst_final();
endtask

// CRC corruption at a fixed rate, then in bursts that take links down
task automatic test_rst_crc(bit bursts);
  rst_begin();
  set_sinks(80, 100);
  apb_write_all(RegReasmTimeout, 32'd300);
  commit_all();
  traffic_setup(PatUniform, 0.4, 64, 1500);
  traffic_run(300);
  if (!bursts) begin
    fe_corrupt_ppm = 2000;
    traffic_run(1000);
    fe_corrupt_ppm = 0;
  end else begin
    // Six bad cells take a link down on the fourth, four good ones bring it up
    for (int k = 0; k < 3; k++) begin
      int j;
      int r;
      j = (2 + 3 * k) % NumCores;
      r = 1 + 2 * k;
      fe_corrupt_cells[r][j] = 6;
      rst_link_up(j, r);
      traffic_run(250);
    end
  end
  traffic_run(600);
  drain(10_000, 2_000);
  rst_final();
  if (!bursts) begin
    for (int d = 0; d < cores_n; d++)
    for (int s = 0; s < cores_n; s++)
    check_range(ctr_rsq[d][s][RsqLost], fe_src_hit[s][d], fe_src_hit[s][d] + fe_src_maybe[s][d],
                $sformatf("core %0d source %0d: RSQ_LOST against corrupted cells", d, s));
  end
endtask

// A link into a core goes down for the cells of a discharge slot
task automatic test_rst_dis_drop();
  int target;
  int shift;
  int j;
  int r;
  int arrive;
  dis_prepare();
  rst_begin();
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
    j = (arb_core + 3) % NumCores;
    r = 5;
    arrive = target + fe_first_hop_slots + fe_second_hop[r][j] / CyclesPerSlot;
    fe_down_from[r][j] = arrive - 1;
    fe_down_to[r][j]   = arrive + 12;
    rst_link_up(j, r);
    $display("  link %0d into core %0d down in slots %0d to %0d for discharge slot %0d (shift %0d)",
             r, j, arrive - 1, arrive + 12, target, shift);
  end
  traffic_run(800);
  drain(10_000, 2_000);
  rst_final();
endtask

// Hot reset of one core or of the arbiter core under traffic. Away from the
// arbiter every link takes the 40-slot latency and the peers' QUIET is
// below its floor. With down_slots set, the fabric holds the static link
// from the core to one peer down across the reset and its quiet period.
task automatic test_rst_hot(int victim, int down_slots = 0);
  int j;
  int r;
  rst_begin();
  if (victim == arb_core) begin
    dis_prepare();
  end else begin
    rst_refabric(MaxOneWay);
    set_sinks(70, 100);
    apb_write_all(RegQuiet, 32'(RstQuietLow));
  end
  apb_write_all(RegReasmTimeout, 32'd300);
  commit_all();
  traffic_setup((victim == arb_core) ? PatTransDiag : PatUniform, 0.5, 64, 1500);
  traffic_run(500);
  rst_crc_extra   = NumLinks;
  rst_misroute_ok = (victim == arb_core);
  if (down_slots > 0) begin
    j = (victim + 2) % NumCores;
    r = 2;
    fe_down_from[r][j] = slot_i + 1;
    fe_down_to[r][j]   = slot_i + down_slots;
  end
  rst_core_hot(victim, 6);
  traffic_run(down_slots + 400);
  rst_check_restart_cells(victim, RstQuietReset, 1);
  traffic_run(600);
  rst_probe(victim);
  drain(10_000, 2_000);
  rst_final();
endtask

// Reset of every fabric element while the cores run. The elements lose the
// cells inside them and their decision tables, and each core reads its
// status in the first cycle after the reset ends.
task automatic test_rst_fabric();
  apb_cmd_t cmd;
  apb_res_t res;
  rst_begin();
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
  drain(10_000, 2_000);
  rst_final();
endtask

// ============================================================================
// Selection
// ============================================================================

task automatic rst_select(string name);
  case (name)
    "reset_core", "reset_arbiter", "dis_reset_arbiter": rst_lone_reset(name);
    "rst_quiet":       test_rst_quiet();
    "rst_reserve":     test_rst_reserve();
    "rst_link_short":  test_rst_link(0);
    "rst_link_long":   test_rst_link(1);
    "rst_crc_rate":    test_rst_crc(0);
    "rst_crc_burst":   test_rst_crc(1);
    "rst_dis_drop":    test_rst_dis_drop();
    "rst_core":        test_rst_hot(5);
    "rst_arb":         test_rst_hot(arb_core);
    "rst_reset_down":  test_rst_hot(3, 300);
    "rst_fabric":      test_rst_fabric();
    default:           fail($sformatf("no test named %s", name));
  endcase
endtask
