// ============================================================================
// mqv_tb_power_tests.sv : power tests, included in mqv_tb_test
// ============================================================================

// verilog_format: off
localparam logic [11:0] RegPwrStatus   = 12'h020;
localparam logic [11:0] RegClkHoldUnit = 12'h024;
localparam logic [11:0] RegPwrCtrl     = 12'h0E0;
localparam logic [11:0] RegLinkSleep   = 12'h0E4;
localparam logic [11:0] RegQuiet       = 12'h0E8;
localparam logic [11:0] RegBankSleep   = 12'h0EC;
localparam logic [11:0] RegBankEn      = 12'hB00;
localparam logic [11:0] RegLinkPwr     = 12'hB40;
localparam logic [11:0] RegSrcPwr      = 12'hC40;
localparam int          PwrBankTarget  = 25;
localparam int          PwrLinkTarget  = 50;
localparam int          PwrBankWake    = 16;
localparam int          PwrLateSlots   = 6;
localparam int          PwrQuietSlots  = 96;
localparam logic [31:0] PwrCtrlBanks   = 32'h1;
localparam logic [31:0] PwrCtrlLinks   = 32'h2;
// verilog_format: on

bit     pwr_measure_on = 0;
bit     pwr_targets    = 0;
bit     pwr_links_on   = 0;
bit     pwr_window_done = 0;
real    pwr_load       = 0.0;
longint pwr_ctrl_first [NumCores][NumLinks];
longint pwr_ctrl_last  [NumCores][NumLinks];
longint pwr_bank_first [NumCores];
longint pwr_bank_last  [NumCores];
longint pwr_sleep_first[NumCores];
longint pwr_sleep_last [NumCores];
longint pwr_cycle_first;
longint pwr_cycle_last;

// ============================================================================
// Helpers
// ============================================================================

// Enabled bank-cycles and asleep link-slots of one core, summed
task automatic pwr_read_sums(int core, output longint bank_cycles, output longint sleep_slots);
  longint value;
  bank_cycles = 0;
  sleep_slots = 0;
  for (int b = 0; b < NumLinks; b++) begin
    read_ctr48(core, RegBankEn + 12'(8 * b), value);
    bank_cycles += value;
  end
  for (int l = 0; l < NumLinks; l++) begin
    read_ctr48(core, RegLinkPwr + 12'(32 * l), value);
    sleep_slots += value;
  end
endtask

task automatic pwr_window_start();
  for (int c = 0; c < cores_n; c++) pwr_read_sums(c, pwr_bank_first[c], pwr_sleep_first[c]);
  pwr_cycle_first = cycle_i;
endtask

task automatic pwr_window_end();
  for (int c = 0; c < cores_n; c++) pwr_read_sums(c, pwr_bank_last[c], pwr_sleep_last[c]);
  pwr_cycle_last = cycle_i;
endtask

// Fractions of bank-cycles enabled and link-slots asleep over the window.
// The reads of one core take a few cycles, which the margin of a long
// window absorbs.
function automatic void pwr_figures(output real bank_pct, output real sleep_pct);
  longint banks;
  longint sleeps;
  longint cycles;
  banks  = 0;
  sleeps = 0;
  for (int c = 0; c < cores_n; c++) begin
    banks += pwr_bank_last[c] - pwr_bank_first[c];
    sleeps += pwr_sleep_last[c] - pwr_sleep_first[c];
  end
  cycles    = pwr_cycle_last - pwr_cycle_first;
  bank_pct  = 100.0 * real'(banks) / (real'(cycles) * NumLinks * cores_n);
  sleep_pct = 100.0 * real'(sleeps) * CyclesPerSlot / (real'(cycles) * NumLinks * cores_n);
endfunction

task automatic pwr_check_idle_set(string when);
  logic [31:0] status;
  for (int c = 0; c < cores_n; c++) begin
    apb_read(c, RegPwrStatus, status);
    check(status[15:8] == 8'h01 && status[30:28] == 3'd0, $sformatf(
          "core %0d %s: banks awake %02h, set size %0d", c, when, status[15:8],
          status[30:28] + 1));
  end
endtask

// Lateness bound of interface section 15.6 in slots
function automatic int pwr_late_bound(int wake_cycles);
  return (wake_cycles + CyclesPerSlot - 1) / CyclesPerSlot + PwrLateSlots;
endfunction

// Every cell within the lateness bound of the model's slot
function automatic void pwr_check_late(string what);
  longint late;
  longint over;
  int     worst;
  sb_late_cells(quantum, first_slot, slot_i, pwr_late_bound(PwrBankWake), late, over, worst);
  $display("  %s: %0d cells late, at most %0d slots, bound %0d slots", what, late, worst,
           pwr_late_bound(PwrBankWake));
  check_eq(over, 0, $sformatf("%s: cells later than the bank sleep bound", what));
endfunction

// ============================================================================
// Measurement hook
// ============================================================================

// LNK_CTRL_TX of every link of every core
task automatic pwr_read_ctrl(output longint ctrl[NumCores][NumLinks]);
  for (int c = 0; c < cores_n; c++)
  for (int l = 0; l < NumLinks; l++) read_ctr48(c, RegLinkPwr + 12'h10 + 12'(32 * l), ctrl[c][l]);
endtask

// The power targets are checked on uniform traffic at 0.1, with bank and
// link sleep on. Other runs only print the figures, except the dedicated
// control cells, which must be zero over the window above load 0.3.
task automatic pwr_measure_start(pattern_e pat, real load);
  pwr_measure_on = 1;
  pwr_load       = load;
  pwr_targets    = (pat == PatUniform) && (load > 0.09) && (load < 0.11);
  if (pwr_targets) apb_write_all(RegPwrCtrl, PwrCtrlBanks | PwrCtrlLinks);
  fork
    begin
      while (win_end == 32'h7fff_ffff) next_slot();
      while (slot_i < win_first) next_slot();
      pwr_window_start();
      pwr_read_ctrl(pwr_ctrl_first);
      while (slot_i < win_end) next_slot();
      pwr_window_end();
      pwr_read_ctrl(pwr_ctrl_last);
      pwr_window_done = 1;
    end
  join_none
endtask

// The window's register reads must end before any other APB access
task automatic pwr_measure_wait();
  while (pwr_measure_on && !pwr_window_done) next_slot();
endtask

// Measurement runs have link sleep on, applied by the run's first commit,
// except transdiag_free, whose delay target is judged with every link
// awake, and trans-diagonal runs of the small build. +link_sleep=0 or 1
// overrides. Sleep is turned off before the final checks, which compare the
// counters that run in every slot.
task automatic pwr_measure_links(string pattern);
  int value;
  pwr_links_on = pattern == "uniform" || pattern == "bursty" || (pattern == "transdiag" && !measure_small);
  if ($value$plusargs("link_sleep=%d", value)) pwr_links_on = value != 0;
  if (pwr_links_on) apb_write_all(RegPwrCtrl, PwrCtrlLinks);
endtask

task automatic pwr_measure_wake();
  if (pwr_links_on) pwr_links_wake(pwr_targets ? PwrCtrlBanks : 0);
endtask

function automatic void pwr_measure_report();
  real bank_pct;
  real sleep_pct;
  if (!pwr_measure_on) return;
  if (pwr_cycle_last == 0) begin
    check(0, "power: the measurement window did not end");
    return;
  end
  pwr_figures(bank_pct, sleep_pct);
  $display("  measured: links asleep in %0.2f%% of link-slots, %0.2f%% of bank-cycles enabled",
           sleep_pct, bank_pct);
  pwr_ctrl_report();
  if (pwr_targets) begin
    pwr_check_late("bank sleep");
    check(sleep_pct >= PwrLinkTarget, $sformatf(
          "target: links asleep in %0.2f%% of link-slots, need %0d%%", sleep_pct, PwrLinkTarget));
    check(bank_pct <= PwrBankTarget, $sformatf(
          "target: %0.2f%% of bank-cycles enabled, need at most %0d%%", bank_pct, PwrBankTarget));
  end
endfunction

// Dedicated control cells of each link over the measured window, one line
// per core. Above the sleep level no link sleeps, so any cell above load 0.3
// fails the run.
function automatic void pwr_ctrl_report();
  longint total;
  longint links;
  string  line;
  string  state;
  total = 0;
  links = 0;
  state = pwr_links_on ? "on" : "off";
  for (int c = 0; c < cores_n; c++) begin
    line = "";
    for (int l = 0; l < NumLinks; l++) begin
      longint count;
      count = pwr_ctrl_last[c][l] - pwr_ctrl_first[c][l];
      line  = {line, $sformatf(" %0d", count)};
      total += count;
      if (count != 0) links++;
    end
    $display("  control cells of core %0d, links 0 to 7:%s", c, line);
  end
  $display("  measured: %0d dedicated control cells in the window, on %0d of %0d links, link sleep %s",
           total, links, cores_n * NumLinks, state);
  if (pwr_load > 0.3 + 1e-6)
    check_eq(total, 0, "target: dedicated control cells above load 0.3 (LNK_CTRL_TX over the window)");
endfunction

// ============================================================================
// Tests
// ============================================================================

// Uniform traffic at 0.1 with bank sleep: every cell within the lateness
// bound, the active set falls to its one idle bank, and the bank-cycle figure
task automatic test_pwr_banks();
  real    bank_pct;
  real    sleep_pct;
  logic   [31:0] status;
  set_sinks(100, 100);
  apb_write_all(RegPwrCtrl, 32'h1);
  commit_all();
  wait_slots(8 * (16 + 2));
  pwr_check_idle_set("idle");

  first_slot = slot_i;
  traffic_setup(PatUniform, 0.1, 64, 1500);
  pwr_window_start();
  traffic_run(run_slots);

  // The load is read before the counter reads of the window end, which
  // take about one load period while no traffic is offered
  for (int c = 0; c < cores_n; c++) begin
    apb_read(c, RegPwrStatus, status);
    check_range(status[26:16], 40, 221, $sformatf("core %0d: measured load", c));
  end
  pwr_window_end();
  drain(20_000, 3_000);
  pwr_figures(bank_pct, sleep_pct);
  $display("  bank sleep at uniform 0.1: %0.2f%% of bank-cycles enabled", bank_pct);
  check(bank_pct <= PwrBankTarget, $sformatf(
        "%0.2f%% of bank-cycles enabled, need at most %0d%%", bank_pct, PwrBankTarget));
  pwr_check_late("bank sleep");
  wait_slots(8 * (16 + 2));
  pwr_check_idle_set("after the drain");
  finish_checks(0, 7'h40, 7'h00, 0);
endtask

// Rounds of bursts into the one-bank idle set with a slow wake: every channel
// of every core starts 60 packets together, for every OM in turn, and the
// chassis drains between rounds. The cells placed while the added banks wake
// are read by every group once the grants return, and the static departure
// assertion of the TX links must stay silent. The lateness is printed but
// not checked, because strict priority holds delayed low-class cells behind
// later ones at this load.
task automatic test_pwr_banks_burst();
  localparam int Rounds = 18;
  localparam int RoundPkts = 60;
  localparam int BurstWake = 41;
  localparam int BurstFill = 22;
  localparam int BurstHold = 13;
  longint late;
  longint over;
  int     worst;
  set_sinks(100, 100);
  apb_write_all(RegPwrCtrl, PwrCtrlBanks);
  apb_write_all(RegBankSleep, {8'(BurstHold), 4'd0, 4'd1, 2'd0, 6'(BurstFill), 2'd0, 6'(BurstWake)});
  commit_all();
  wait_slots(8 * (BurstHold + 2));
  pwr_check_idle_set("idle");

  first_slot = slot_i;
  for (int round = 0; round < Rounds; round++) begin
    next_slot();
    for (int c = 0; c < cores_n; c++)
    for (int ch = 0; ch < ports_n; ch++)
    for (int k = 0; k < RoundPkts; k++)
    void'(sb_offer(c, ch, (ch + k) % NumCores, $urandom_range(ports_n - 1, 0), $urandom_range(3, 0),
                   $urandom_range(1756, 256)));
    drain(20_000, 3_000);
    wait_slots(8 * (BurstHold + 2));
  end
  pwr_check_idle_set("after the rounds");
  sb_late_cells(quantum, first_slot, slot_i, pwr_late_bound(BurstWake), late, over, worst);
  $display("  bursts: %0d cells late, %0d beyond the bound of %0d slots, at most %0d slots", late,
           over, pwr_late_bound(BurstWake), worst);
  finish_checks(0, 7'h40, 7'h00, 0);
endtask

// Power registers: reset values, fields, holds and counters
task automatic test_pwr_regs();
  logic   [31:0] value;
  longint        first;
  longint        second;
  longint        cycle_first;

  // Reset values and fields
  for (int c = 0; c < cores_n; c++) begin
    apb_read(c, RegPwrCtrl, value);
    check_eq(value, 32'h0, $sformatf("core %0d: PWR_CTRL reset", c));
    apb_read(c, RegLinkSleep, value);
    check_eq(value, 32'h00DE_0208, $sformatf("core %0d: LINK_SLEEP reset", c));
    apb_read(c, RegQuiet, value);
    check_eq(value, 32'd96, $sformatf("core %0d: QUIET reset", c));
    apb_read(c, RegBankSleep, value);
    check_eq(value, 32'h1001_0C10, $sformatf("core %0d: BANK_SLEEP reset", c));
    apb_read(c, RegClkHoldUnit, value);
    check_eq(value, 32'h0, $sformatf("core %0d: CLK_HOLD_UNIT reset", c));
    apb_read(c, RegPwrStatus, value);
    check_eq(value & 32'h7000_FFFF, 32'h7000_FF00, $sformatf(
             "core %0d: PWR_STATUS with every bank awake", c));
  end
  apb_write(2, RegPwrCtrl, 32'hFFFF_FFFF);
  apb_read(2, RegPwrCtrl, value);
  check_eq(value, 32'h3, "PWR_CTRL fields");
  apb_write(2, RegLinkSleep, 32'hFFFF_FFFF);
  apb_read(2, RegLinkSleep, value);
  check_eq(value, 32'h07FF_03FF, "LINK_SLEEP fields");
  apb_write(2, RegBankSleep, 32'hFFFF_FFFF);
  apb_read(2, RegBankSleep, value);
  check_eq(value, 32'hFF0F_3F3F, "BANK_SLEEP fields");
  apb_write(2, RegQuiet, 32'hFFFF_FFFF);
  apb_read(2, RegQuiet, value);
  check_eq(value, 32'hFF, "QUIET fields");
  apb_write(2, RegClkHoldUnit, 32'hFFFF_FFFF);
  apb_read(2, RegClkHoldUnit, value);
  check_eq(value, 32'h01FF_FFFF, "CLK_HOLD_UNIT fields");
  apb_write(2, RegClkHoldUnit, 32'h0);
  apb_write(2, RegPwrCtrl, 32'h0);
  apb_write(2, RegLinkSleep, 32'h00DE_0208);
  apb_write(2, RegBankSleep, 32'h1001_0C10);
  apb_write(2, RegQuiet, 32'd96);

  // Every bank counts every cycle while awake, and the link sleep counters
  // stay 0 with link sleep off
  read_ctr48(4, RegBankEn + 12'h38, first);
  cycle_first = cycle_i;
  wait_slots(50);
  read_ctr48(4, RegBankEn + 12'h38, second);
  check_range(second - first, cycle_i - cycle_first - 8, cycle_i - cycle_first + 8,
              "BANK_EN_CYCLES of bank 7 while awake");
  for (int l = 0; l < NumLinks; l++) begin
    for (int k = 0; k < 4; k++) begin
      read_ctr48(4, RegLinkPwr + 12'(32 * l + 8 * k), first);
      check_eq(first, 0, $sformatf("link %0d power counter %0d", l, k));
    end
  end

  // The chassis reset at the start sends one quiet period of RESTART cells
  // on every link, slots S + 1 to S + Q. Each cell is heard inside a running
  // quiet period, so it counts in LNK_RESTART_RX only.
  for (int c = 0; c < cores_n; c++)
  for (int l = 0; l < NumLinks; l++)
  check_eq(rst_restart_tx[c][l], PwrQuietSlots, $sformatf(
           "core %0d link %0d: RESTART cells sent after the chassis reset", c, l));
  for (int s = 0; s < cores_n; s++) begin
    read_ctr48(4, RegSrcPwr + 12'(32 * s), first);
    check_eq(first, 0, $sformatf("source %0d: RSQ_QUIET_DROP after the chassis reset", s));
    read_ctr48(4, RegSrcPwr + 12'(32 * s + 8), first);
    check_eq(first, 0, $sformatf("source %0d: RSQ_RESTART after the chassis reset", s));
    read_ctr48(4, RegSrcPwr + 12'(32 * s + 16), first);
    check_eq(first, fe_restart_heard[s][4], $sformatf(
             "source %0d: LNK_RESTART_RX against the RESTART cells on the static path", s));
    check_eq(first, PwrQuietSlots, $sformatf(
             "source %0d: LNK_RESTART_RX after the chassis reset", s));
  end

  // Bank sleep on, idle banks sleep and stop counting
  apb_write_all(RegPwrCtrl, 32'h1);
  commit_all();
  wait_slots(8 * (16 + 2));
  pwr_check_idle_set("idle");
  read_ctr48(4, RegBankEn + 12'h38, first);
  wait_slots(20);
  read_ctr48(4, RegBankEn + 12'h38, second);
  check_eq(second - first, 0, "BANK_EN_CYCLES of a sleeping bank");

  // A hold bit wakes a bank outside the set
  apb_write(4, RegClkHoldUnit, 32'h0000_8000);
  wait_cycles(24);
  apb_read(4, RegPwrStatus, value);
  check_eq(value[15:8], 8'h81, "held bank 7 awake");
  apb_write(4, RegClkHoldUnit, 32'h0);
  wait_cycles(8);
  apb_read(4, RegPwrStatus, value);
  check_eq(value[15:8], 8'h01, "bank 7 asleep after the hold");

  // Traffic with a small set, then bank sleep off wakes every bank
  first_slot = slot_i;
  traffic_setup(PatUniform, 0.2, 64, 1500);
  traffic_run(400);
  drain(10_000, 2_000);
  pwr_check_late("bank sleep at 0.2");
  apb_write_all(RegPwrCtrl, 32'h0);
  commit_all();
  for (int c = 0; c < cores_n; c++) begin
    apb_read(c, RegPwrStatus, value);
    check_eq(value[15:8], 8'hFF, $sformatf("core %0d: every bank awake with bank sleep off", c));
  end
  finish_checks(0, 7'h40, 7'h00, 0);
endtask

// Hot reset of one core under traffic while every core has bank sleep on
task automatic test_pwr_reset(int victim);
  logic [31:0] value;
  set_sinks(70, 100);
  apb_write_all(RegReasmTimeout, 32'd300);
  apb_write_all(RegPwrCtrl, 32'h1);
  commit_all();
  traffic_setup(PatUniform, 0.15, 64, 2000);
  traffic_run(600);

  @(negedge clk_i);
  core_rst_no[victim] = 1'b0;
  sb_core_reset(victim);
  fabric_tally_clear(victim);
  apb_cmd_q[victim].delete();
  traffic_run(5);

  // A power register written in the first cycle after the reset ends
  begin
    apb_cmd_t cmd;
    cmd.write = 1;
    cmd.addr  = RegPwrCtrl;
    cmd.data  = 32'h1;
    apb_cmd_q[victim].push_back(cmd);
  end
  release_at_safe_cycle(8'(1 << victim));
  begin
    apb_res_t res;
    apb_wait(victim, res);
    check(!res.slverr, "PWR_CTRL write held through reset");
  end
  apb_read(victim, RegPwrCtrl, value);
  check_eq(value, 32'h1, "PWR_CTRL shadow written in the first cycle after reset");
  apb_read(victim, RegPwrStatus, value);
  check_eq(value[15:8], 8'hFF, "reset core: every bank awake until the commit");
  traffic_run(1000);
endtask

// ============================================================================
// Link sleep
// ============================================================================

longint pwr_link_ctr[NumCores][NumLinks][4];

// LNK_SLEEP_SLOTS, LNK_SLEEP_TX, LNK_CTRL_TX and LNK_SLEEP_RX of every link
task automatic pwr_read_link_ctrs();
  for (int c = 0; c < cores_n; c++)
  for (int l = 0; l < NumLinks; l++)
  for (int k = 0; k < 4; k++) read_ctr48(c, RegLinkPwr + 12'(32 * l + 8 * k), pwr_link_ctr[c][l][k]);
endtask

// Link sleep off, so that every link sends in every slot again before the
// counters that run each slot are compared at the end
task automatic pwr_links_wake(logic [31:0] ctrl);
  apb_write_all(RegPwrCtrl, ctrl);
  commit_all();
  wait_slots(8);
endtask

// The counters against the testbench's tallies, with every link awake. A
// SLEEP cell goes only on the static path, so each one sent on link r of
// core c is received on link r of core c + r.
task automatic pwr_check_link_ctrs(string what, output longint asleep, output longint ctrl);
  asleep = 0;
  ctrl   = 0;
  pwr_read_link_ctrs();
  for (int c = 0; c < cores_n; c++) begin
    for (int l = 0; l < NumLinks; l++) begin
      string w;
      w = $sformatf("%s: core %0d link %0d", what, c, l);
      check_eq(pwr_link_ctr[c][l][0], tx_asleep_slots[c][l], {w, ": LNK_SLEEP_SLOTS"});
      check_eq(pwr_link_ctr[c][l][1], tx_sleep_cnt[c][l], {w, ": LNK_SLEEP_TX"});
      check_eq(pwr_link_ctr[(c+l)%NumCores][l][3], tx_sleep_cnt[c][l], {
               w, ": LNK_SLEEP_RX at the static destination"});
      asleep += pwr_link_ctr[c][l][0];
      ctrl += pwr_link_ctr[c][l][2];
    end
  end
endtask

// ============================================================================
// Link clock gates
// ============================================================================

// Cycles in which a link gate is closed while its link sleeps, and cycles in
// which it is closed at all, from the probes of the core shells
longint pwr_tx_gate_closed[NumCores][NumLinks];
longint pwr_rx_gate_closed[NumCores][NumLinks];
longint pwr_tx_gate_shut  [NumCores][NumLinks];
longint pwr_rx_gate_shut  [NumCores][NumLinks];
longint pwr_rx_gate_asleep[NumCores][NumLinks];

for (genvar c = 0; c < NumCores; c++) begin : g_gate_mon
  for (genvar l = 0; l < NumLinks; l++) begin : g_link
    logic tx_gate_en;
    logic tx_asleep;
    logic rx_gate_en;
    logic rx_asleep;

    assign tx_gate_en = tb_mqv_chassis.tx_gate_en[c][l];
    assign tx_asleep  = tb_mqv_chassis.tx_sleep[c][l];
    assign rx_gate_en = tb_mqv_chassis.rx_gate_en[c][l];
    assign rx_asleep  = tb_mqv_chassis.rx_asleep[c][l];

    always @(posedge clk_i) begin
      if (core_rst_no[c]) begin
        if (!tx_gate_en) pwr_tx_gate_shut[c][l]++;
        if (!tx_gate_en && tx_asleep) pwr_tx_gate_closed[c][l]++;
        if (!rx_gate_en) pwr_rx_gate_shut[c][l]++;
        if (!rx_gate_en && rx_asleep) pwr_rx_gate_closed[c][l]++;
        if (rx_asleep) pwr_rx_gate_asleep[c][l]++;
      end
    end
  end
end

task automatic pwr_gate_clear();
  for (int c = 0; c < NumCores; c++) begin
    for (int l = 0; l < NumLinks; l++) begin
      pwr_tx_gate_closed[c][l] = 0;
      pwr_rx_gate_closed[c][l] = 0;
      pwr_tx_gate_shut[c][l]   = 0;
      pwr_rx_gate_shut[c][l]   = 0;
      pwr_rx_gate_asleep[c][l] = 0;
    end
  end
endtask

// Every link gate closed while its link slept. Then one TX and one RX hold
// bit of core 2, each on a link that sleeps, must keep its gate open until
// it is cleared, and the gate closes again after.
task automatic pwr_check_link_gates();
  int          rx_link;
  int          tx_link;
  logic [31:0] value;
  for (int c = 0; c < cores_n; c++) begin
    for (int l = 0; l < NumLinks; l++) begin
      check(pwr_tx_gate_closed[c][l] > 0, $sformatf(
            "core %0d TX link %0d gate never closed while the link slept", c, l));
      check(pwr_rx_gate_closed[c][l] > 0, $sformatf(
            "core %0d RX link %0d gate never closed while the link slept", c, l));
    end
  end

  tx_link = -1;
  rx_link = -1;
  for (int l = NumLinks - 1; l >= 0; l--) begin
    if (tx_asleep_now[2][l]) tx_link = l;
  end
  for (int l = 0; l < NumLinks; l++) begin
    if (l != tx_link && pwr_rx_gate_closed[2][l] > 0) rx_link = l;
  end
  check(tx_link >= 0 && rx_link >= 0, "core 2 has no sleeping link for the hold check");
  if (tx_link < 0 || rx_link < 0) return;
  $display("  link gates: core 2 TX link %0d closed %0d cycles asleep, RX link %0d %0d cycles",
           tx_link, pwr_tx_gate_closed[2][tx_link], rx_link, pwr_rx_gate_closed[2][rx_link]);

  apb_write(2, RegClkHold, 32'(1) << tx_link);
  apb_write(2, RegClkHoldUnit, 32'(1) << rx_link);
  apb_read(2, RegClkHoldUnit, value);
  check_eq(value, 32'(1) << rx_link, "CLK_HOLD_UNIT read back");
  pwr_gate_clear();
  wait_slots(200);
  check_eq(pwr_tx_gate_shut[2][tx_link], 0, $sformatf(
           "core 2 TX link %0d gate closed with its CLK_HOLD bit set", tx_link));
  check_eq(pwr_rx_gate_shut[2][rx_link], 0, $sformatf(
           "core 2 RX link %0d gate closed with its CLK_HOLD_UNIT bit set", rx_link));
  check(pwr_rx_gate_asleep[2][rx_link] > 0, $sformatf(
        "core 2 RX link %0d never asleep while held open", rx_link));

  apb_write(2, RegClkHold, 32'h0);
  apb_write(2, RegClkHoldUnit, 32'h0);
  pwr_gate_clear();
  wait_slots(200);
  check(pwr_tx_gate_closed[2][tx_link] > 0, $sformatf(
        "core 2 TX link %0d gate did not close after its CLK_HOLD bit was cleared", tx_link));
  check(pwr_rx_gate_closed[2][rx_link] > 0, $sformatf(
        "core 2 RX link %0d gate did not close after its CLK_HOLD_UNIT bit was cleared",
        rx_link));
endtask

// Uniform traffic at 0.1 with link sleep on and bank sleep off: every cell
// leaves in the model's slot, and no link goes down or restarts
task automatic test_pwr_sleep_uniform();
  longint asleep;
  longint ctrl;
  longint value;
  longint slots0;
  set_sinks(100, 100);
  apb_write_all(RegPwrCtrl, PwrCtrlLinks);
  commit_all();
  slots0     = slot_i;
  first_slot = slot_i;
  traffic_setup(PatUniform, 0.1, 64, 1500);
  traffic_run(run_slots);
  drain(20_000, 3_000);
  wait_slots(100);
  check(tx_asleep_now[2] != '0, "links of core 2 awake at rest with link sleep on");
  pwr_check_link_gates();
  pwr_links_wake(0);
  pwr_check_link_ctrs("uniform 0.1", asleep, ctrl);
  $display("  link sleep at uniform 0.1: %0.2f%% of link-slots asleep, %0d dedicated control cells",
           100.0 * real'(asleep) / (real'(slot_i - slots0) * NumLinks * cores_n), ctrl);
  check(asleep > 0, "no link slept at uniform 0.1");
  for (int c = 0; c < cores_n; c++) begin
    for (int s = 0; s < cores_n; s++) begin
      read_ctr48(c, RegSrcPwr + 12'(32 * s + 8), value);
      check_eq(value, 0, $sformatf("core %0d source %0d: RSQ_RESTART with link sleep on", c, s));
    end
  end
  finish_checks(0);
endtask

// Bursty traffic at low load, with a full diagonal set up whenever the
// arbiter core has links asleep. Credits are provisioned so that they never
// bind, so that the rows of the diagonal reach the load level at once. The
// engine must wake the links and order only once all eight are awake, so
// every core and fabric element takes the same shift, no cell is misrouted,
// and orders, discharge slots and departures match the model.
task automatic test_pwr_sleep_arbiter();
  longint asleep;
  longint ctrl;
  int     bursts;
  int     first_dis;
  int     dis;
  dis_prepare();
  crd_provision_free();
  apb_write_all(RegPwrCtrl, PwrCtrlLinks);
  commit_all();
  traffic_setup(PatBursty, 0.05, 64, 1500);
  first_slot = slot_i;
  bursts     = 0;
  first_dis  = slot_i;
  for (int n = 0; n < 8; n++) begin
    int waited;
    traffic_run(150);
    waited = 0;
    while ($countones(tx_asleep_now[arb_core]) < 4 && waited < 400) begin
      traffic_run(1);
      waited++;
    end
    if ($countones(tx_asleep_now[arb_core]) >= 4) bursts++;
    dis_diagonal_burst((n * 3) % NumCores, 2, MaxPktBytes, 1 + n % 2, 2);
  end
  traffic_run(200);
  drain(10_000, 2_000);
  dis = fe_discharges_in(first_dis, slot_i);
  $display("  %0d of 8 diagonals set up with at least four arbiter links asleep, %0d discharge slots",
           bursts, dis);
  check(bursts >= 4, "too few diagonals met sleeping arbiter links");
  check(dis > 0, "no discharge slot ordered with link sleep on");
  check_eq(shift_bad_dst, 0, "cells sent against the fabric's route");
  pwr_links_wake(0);
  pwr_check_link_ctrs("arbiter", asleep, ctrl);
  check(asleep > 0, "no link slept");
  need_sleep_hold = 1;
  dis_finish(0);
endtask

// One-way traffic at low load from core 1 into core 6, which sends nothing
// of its own, with no standing allowance. Every grant of core 6 rides an
// IDLE cell of a link that would sleep, so the control wakes of both sides
// must fire, and every VOQ drains.
task automatic test_pwr_sleep_oneway();
  localparam int Src = 1;
  localparam int Om = 6;
  longint asleep;
  longint ctrl;
  longint im_wakes;
  longint om_wakes;
  int     link_to_om;
  int     link_to_src;
  int     both;
  set_sinks(100, 100);
  crd_set_allow(0);
  apb_write_all(RegPwrCtrl, PwrCtrlLinks);
  commit_all();
  first_slot  = slot_i;
  link_to_om  = (Om - Src + NumCores) % NumCores;
  link_to_src = (Src - Om + NumCores) % NumCores;
  both = 0;
  for (int n = 0; n < 24; n++) begin
    int waited;
    waited = 0;
    while (!(tx_asleep_now[Om][link_to_src] && tx_asleep_now[Src][link_to_om]) && waited < 400) begin
      next_slot();
      waited++;
    end
    if (tx_asleep_now[Om][link_to_src] && tx_asleep_now[Src][link_to_om]) both++;
    void'(sb_offer(Src, n % NumChans, Om, n % NumChans, n % NumCls, 1200 + 40 * n));
    wait_slots(20);
  end
  drain(10_000, 2_000);
  check(sb_outstanding() == 0, "cells of the one-way flow still held");
  crd_read48(Src, RegCrdWake + 12'(32 * Om), im_wakes);
  crd_read48(Om, 12'hA08 + 12'(16 * Src), om_wakes);
  pwr_links_wake(0);
  pwr_check_link_ctrs("one-way", asleep, ctrl);
  $display("  control wakes: %0d at core %0d toward OM %0d, %0d at core %0d toward %0d; control cells %0d and %0d",
           im_wakes, Src, Om, om_wakes, Om, Src, pwr_link_ctr[Src][link_to_om][2],
           pwr_link_ctr[Om][link_to_src][2]);
  $display("  %0d of 24 packets offered with both links of the pair asleep", both);
  check(both >= 12, "too few packets met both links of the pair asleep");
  check(im_wakes > 0, "no IM-side control wake (CRD_WAKE)");
  check(om_wakes > 0, "no OM-side control wake (ECS_WAKE)");
  check(pwr_link_ctr[Om][link_to_src][2] > 0, "no dedicated control cell toward the source");
  check(pwr_link_ctr[Om][link_to_src][0] > 0, "the link toward the source never slept");
  crd_expect_built();
  finish_checks(0);
endtask

// ============================================================================
// RX sleep
// ============================================================================

// verilog_format: off
localparam logic [11:0] RegLnkDown     = 12'h430;
localparam logic [11:0] RegRsqLost     = 12'h600;
localparam int          PwrRxSleepLimit = 80;
localparam int          PwrKeepAlive   = 64;
// verilog_format: on

// Sleep output of TX link l of core c rising again after a wake, which at
// rest is the keep-alive. Gives the slot of the SLEEP cell just sent.
task automatic pwr_wait_fresh_sleep(int c, int l, output int sent);
  int waited;
  waited = 0;
  while (tx_asleep_now[c][l] && waited < 2 * PwrKeepAlive) begin
    next_slot();
    waited++;
  end
  while (!tx_asleep_now[c][l] && waited < 4 * PwrKeepAlive) begin
    next_slot();
    waited++;
  end
  check(tx_asleep_now[c][l], $sformatf("core %0d link %0d: no fresh sleep at rest", c, l));
  sent = slot_i - 1;
endtask

// Until no grant has been made or applied for 200 slots, so that no control
// wake is left and a sleeping link sends only its keep-alive
task automatic pwr_settle();
  longint last;
  longint now;
  int     still;
  last  = -1;
  still = 0;
  for (int s = 0; s < 2000 && still < 200; s++) begin
    next_slot();
    now = 0;
    for (int c = 0; c < cores_n; c++) now += om_grants[c] + im_applied[c];
    if (now != last) still = 0;
    else still++;
    last = now;
  end
  check(still >= 200, "grants still made 2000 slots after the drain");
endtask

// Receiver slot of the last beat of a cell sent in slot sent, to within a
// slot: the first hop, the second hop of the output and the RX register
function automatic int pwr_arrival(int sent, int l, int j);
  return sent + fe_first_hop_slots + (fe_second_hop[l][j] + CyclesPerSlot - 1) / CyclesPerSlot + 1;
endfunction

task automatic pwr_read_lo(int core, logic [11:0] addr, output longint value);
  logic [31:0] lo;
  apb_read(core, addr, lo);
  value = lo;
endtask

// A sleeping RX link ignores a fall of rx_up, and one held silent past the
// sleep limit goes down and restarts its pair. Pair 1 to 4 on link 3 takes
// the rx_up fall, pair 5 to 7 on link 2 the silence.
task automatic test_pwr_sleep_rx();
  localparam int UpSrc = 1;
  localparam int UpLink = 3;
  localparam int DropSrc = 5;
  localparam int DropLink = 2;
  int          up_dst;
  int          drop_dst;
  int          back_link;
  int          sent;
  int          arrive;
  int unsigned ids      [$];
  longint      value;
  longint      restart_first;
  longint      restart_cells;
  bit          awake_seen;
  int          window;
  longint      restart_seen;
  int          last_restart;
  int          asleep_quiet;

  up_dst    = (UpSrc + UpLink) % NumCores;
  drop_dst  = (DropSrc + DropLink) % NumCores;
  back_link = (DropSrc - drop_dst + NumCores) % NumCores;
  rst_begin();
  set_sinks(100, 100);
  apb_write_all(RegReasmTimeout, 32'd300);
  apb_write_all(RegPwrCtrl, PwrCtrlLinks);
  commit_all();

  // Low load, then rest with every link asleep
  first_slot = slot_i;
  traffic_setup(PatUniform, 0.1, 64, 1500);
  traffic_run(500);
  drain(10_000, 2_000);
  pwr_settle();

  // Messages wake each link at rest for a few slots in every few tens, so
  // both links are looked for asleep in one slot within a keep-alive period
  for (int s = 0; s < PwrKeepAlive; s++) begin
    if (tx_asleep_now[UpSrc][UpLink] && tx_asleep_now[DropSrc][DropLink]) break;
    next_slot();
  end
  check(tx_asleep_now[UpSrc][UpLink] && tx_asleep_now[DropSrc][DropLink],
        "links of the two pairs awake at rest with link sleep on");

  // Messages still wake a link at rest, so the rx_up window is fitted into
  // the shortest of three sleeps, at most 40 slots, and must end before
  // the next cell arrives
  window = 40;
  for (int n = 0; n < 3; n++) begin
    int quiet;
    pwr_wait_fresh_sleep(UpSrc, UpLink, sent);
    quiet = 0;
    while (tx_asleep_now[UpSrc][UpLink] && quiet < 2 * PwrKeepAlive) begin
      next_slot();
      quiet++;
    end
    if (quiet - 8 < window) window = quiet - 8;
  end
  $display("  rx_up low for %0d slots behind link 3 of core 1", window);
  check(window >= 8, "link 3 of core 1 sleeps too briefly at rest for the rx_up window");
  pwr_wait_fresh_sleep(UpSrc, UpLink, sent);
  arrive = pwr_arrival(sent, UpLink, up_dst);
  fe_down_from[UpLink][up_dst] = arrive + 3;
  fe_down_to[UpLink][up_dst]   = arrive + 3 + window;
  awake_seen = 0;
  while (slot_i < arrive + window + 6) begin
    next_slot();
    if (slot_i < sent + window + 4 && !tx_asleep_now[UpSrc][UpLink]) awake_seen = 1;
  end
  check(!awake_seen, "link 3 of core 1 woke inside the rx_up window, the case did not run");
  wait_slots(4);
  pwr_read_lo(up_dst, RegLnkDown + 12'(64 * UpLink), value);
  check_eq(value, 0, "rx_up low while asleep: LNK_DOWN of link 3 of core 4");
  read_ctr48(up_dst, RegSrcPwr + 12'(32 * UpSrc + 8), value);
  check_eq(value, 0, "rx_up low while asleep: RSQ_RESTART of core 4 toward 1");
  read_ctr48(UpSrc, RegSrcPwr + 12'(32 * up_dst + 8), value);
  check_eq(value, 0, "rx_up low while asleep: RSQ_RESTART of core 1 toward 4");

  // Traffic on the pair afterwards, every cell delivered
  for (int n = 0; n < 8; n++) begin
    ids.push_back(sb_offer(UpSrc, n, up_dst, n, n % NumCls, 200 + 160 * n));
    ids.push_back(sb_offer(up_dst, n, UpSrc, n, n % NumCls, 1400 - 160 * n));
  end
  traffic_run(300);
  drain(10_000, 2_000);
  foreach (ids[k])
  check(!pkts.exists(ids[k]), $sformatf("pair 1 and 4: packet %0d not delivered", ids[k]));
  check_eq(fe_src_hit[UpSrc][up_dst], 0, "pair 1 to 4: cells lost on the way");
  read_ctr48(up_dst, RegRsqLost + 12'(64 * UpSrc), value);
  check_eq(value, 0, "pair 1 to 4: RSQ_LOST");
  pwr_settle();

  // Every cell of link 2 into core 7 dropped from just after a keep-alive,
  // for twice the sleep limit, with traffic into the silence
  pwr_wait_fresh_sleep(DropSrc, DropLink, sent);
  arrive = pwr_arrival(sent, DropLink, drop_dst);
  fe_drop_from[DropLink][drop_dst] = arrive + 4;
  fe_drop_to[DropLink][drop_dst]   = arrive + 2 * PwrRxSleepLimit;
  rst_link_up(drop_dst, DropLink);
  restart_first = rst_restart_tx[drop_dst][back_link];
  while (slot_i < arrive + 30) next_slot();
  for (int n = 0; n < 6; n++) void'(sb_offer(DropSrc, n, drop_dst, n, n % NumCls, 1200));
  traffic_run(arrive + PwrRxSleepLimit - 4 - slot_i);
  pwr_read_lo(drop_dst, RegLnkDown + 12'(64 * DropLink), value);
  check_eq(value, 0, "silence below the sleep limit: LNK_DOWN of link 2 of core 7");
  traffic_run(arrive + PwrRxSleepLimit + 6 - slot_i);
  pwr_read_lo(drop_dst, RegLnkDown + 12'(64 * DropLink), value);
  check_eq(value, 1, "silence past the sleep limit: LNK_DOWN of link 2 of core 7");

  // The quiet period toward core 5 runs from the outage to one quiet length
  // after the link comes up, and keeps link 6 of core 7 out of SLEEP
  last_restart  = -1;
  restart_seen  = rst_restart_tx[drop_dst][back_link];
  asleep_quiet  = 0;
  for (int s = 0; s < 600; s++) begin
    traffic_run(1);
    if (rst_restart_tx[drop_dst][back_link] != restart_seen) begin
      restart_seen = rst_restart_tx[drop_dst][back_link];
      last_restart = slot_i;
    end
    if (tx_asleep_now[drop_dst][back_link] && (last_restart < 0 || slot_i <= last_restart + 1))
      asleep_quiet++;
  end
  check(last_restart >= 0, "core 7 sent no RESTART cell toward 5 after the outage");
  check_eq(asleep_quiet, 0, "link 6 of core 7: slots in SLEEP during the quiet period toward 5");
  rst_probe(drop_dst);
  drain(10_000, 2_000);
  restart_cells = rst_restart_tx[drop_dst][back_link] - restart_first;
  $display("  silence on link 2 into core 7: %0d DATA cells of pair 5 to 7 lost, %0d RESTART cells back",
           fe_src_hit[DropSrc][drop_dst], restart_cells);
  check(fe_src_hit[DropSrc][drop_dst] > 0, "no DATA cell of pair 5 to 7 went into the silence");
  check_range(restart_cells, PwrQuietSlots - PwrQuietSlots / 8 - 1, PwrQuietSlots + 1,
              "core 7: RESTART cells toward 5 after the link came up");
  check_eq(fe_down_events[DropLink][drop_dst], 1, "fabric: link 2 of core 7 seen down once");
  check_eq(fe_down_events[UpLink][up_dst], 0, "fabric: link 3 of core 4 kept up");

  pwr_links_wake(0);
  rst_final();
endtask

// One cell of the given type ends the sleep of RX link l of core src + l
// while rx_up is low. The link must take the cell, go down once and run
// the link-down restart, and the pair restarts again on link up.
task automatic pwr_rxdown_case(int src, int l, mqv_cell_type_e kind);
  int          dst;
  int          back;
  int          sent;
  int          arrive;
  int          waited;
  int          seen;
  int          first;
  int          id;
  longint      downs;
  longint      events;
  longint      value;
  longint      restart_first;
  longint      restart_cells;
  longint      count_sleep;
  longint      count_idle;
  longint      count_data;
  string       what;
  dst  = (src + l) % NumCores;
  back = (src - dst + NumCores) % NumCores;
  what = $sformatf("%s cell into link %0d of core %0d with rx_up low", kind.name(), l, dst);
  pwr_settle();
  pwr_wait_fresh_sleep(src, l, sent);
  arrive = pwr_arrival(sent, l, dst);
  pwr_read_lo(dst, RegLnkDown + 12'(64 * l), downs);
  events = fe_down_events[l][dst];
  fe_down_from[l][dst] = arrive + 3;
  fe_down_to[l][dst]   = arrive + 3 + 2 * PwrKeepAlive;
  rst_link_up(dst, l);
  restart_first = rst_restart_tx[dst][back];

  // The packet is offered as the sleep starts. At rest every cell from
  // core dst carries a repeated request, which marks a grant entry at the
  // source, so its OM-side control wake sends a SLEEP cell on the link
  // about CTRL_WAIT + 3 slots after the last one. The pick must land ahead
  // of that wake.
  if (kind != CellData) while (slot_i < arrive + 4) next_slot();

  // The next cell on the link, which must reach the receiver in the window
  count_sleep = tx_sleep_cnt[src][l];
  count_idle  = tx_idle_cnt[src][l];
  count_data  = tx_data_cnt[src][l];
  case (kind)
    CellIdle: apb_write(src, RegClkHold, 32'(1 << l));
    CellData: id = sb_offer(src, 0, dst, 0, 0, 200);
    default:  ;
  endcase
  seen   = -1;
  waited = 0;
  while (seen < 0 && waited < 2 * PwrKeepAlive) begin
    next_slot();
    waited++;
    if (tx_sleep_cnt[src][l] != count_sleep) seen = CellSleep;
    else if (tx_idle_cnt[src][l] != count_idle) seen = CellIdle;
    else if (tx_data_cnt[src][l] != count_data) seen = CellData;
  end
  first = slot_i;
  check_eq(seen, int'(kind), {what, ": type of the first cell in the window"});
  check(pwr_arrival(first, l, dst) > fe_down_from[l][dst], $sformatf(
        "%s: first cell sent in slot %0d reaches the receiver before the window opens", what,
        first));
  while (fe_down_events[l][dst] == events && waited < 4 * PwrKeepAlive) begin
    next_slot();
    waited++;
  end
  check_eq(fe_down_events[l][dst], events + 1, {what, ": fabric model saw no link-down"});

  // Window closed, and the sender held awake so that UP_GOOD cells follow
  fe_down_to[l][dst] = slot_i;
  apb_write(src, RegClkHold, 32'(1 << l));
  wait_slots(4);
  pwr_read_lo(dst, RegLnkDown + 12'(64 * l), value);
  check_eq(value, downs + 1, {what, ": LNK_DOWN"});
  wait_slots(16);
  apb_write(src, RegClkHold, 0);
  wait_slots(PwrQuietSlots + 20);
  restart_cells = rst_restart_tx[dst][back] - restart_first;
  $display("  %s: %0d RESTART cells back", what, restart_cells);
  check_range(restart_cells, PwrQuietSlots - PwrQuietSlots / 8 - 1, PwrQuietSlots + 1, {
              what, ": RESTART cells toward the source after the link came up"});
endtask

// A cell that ends an RX sleep while rx_up is low takes the link down: a
// SLEEP cell, an IDLE cell of a link held awake by CLK_HOLD and a DATA cell,
// each on its own pair. Credits never bind, so that no VOQ is blocked and
// the DATA cell is not preceded by an IM-side control wake.
task automatic test_pwr_sleep_rxdown();
  rst_begin();
  set_sinks(100, 100);
  crd_provision_free();
  apb_write_all(RegReasmTimeout, 32'd300);
  apb_write_all(RegPwrCtrl, PwrCtrlLinks);
  commit_all();
  first_slot = slot_i;
  traffic_setup(PatUniform, 0.1, 64, 1500);
  traffic_run(500);
  drain(10_000, 2_000);
  pwr_rxdown_case(1, 3, CellSleep);
  pwr_rxdown_case(2, 5, CellIdle);
  pwr_rxdown_case(5, 1, CellData);
  rst_probe(4);
  rst_probe(7);
  rst_probe(6);
  traffic_run(300);
  drain(10_000, 2_000);
  check_eq(fe_down_events[3][4] + fe_down_events[5][7] + fe_down_events[1][6], 3,
           "fabric: one link-down on each of the three links");
  pwr_links_wake(0);
  rst_final();
endtask

// ============================================================================
// Selection
// ============================================================================

task automatic pwr_select(string name);
  case (name)
    "pwr_banks": test_pwr_banks();
    "pwr_banks_burst": test_pwr_banks_burst();
    "pwr_regs":  test_pwr_regs();
    "pwr_sleep_uniform": test_pwr_sleep_uniform();
    "pwr_sleep_arbiter": test_pwr_sleep_arbiter();
    "pwr_sleep_oneway":  test_pwr_sleep_oneway();
    "pwr_sleep_rx":      test_pwr_sleep_rx();
    "pwr_sleep_rxdown":  test_pwr_sleep_rxdown();
    default:     fail($sformatf("no test named %s", name));
  endcase
endtask
