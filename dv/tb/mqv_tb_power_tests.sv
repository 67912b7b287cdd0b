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
// verilog_format: on

bit     pwr_measure_on = 0;
bit     pwr_targets    = 0;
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

// The power targets are checked on uniform traffic at 0.1, with bank and
// link sleep on. Other runs keep them off and only print the figures.
task automatic pwr_measure_start(pattern_e pat, real load);
  pwr_measure_on = 1;
  pwr_targets    = (pat == PatUniform) && (load > 0.09) && (load < 0.11);
  if (pwr_targets) apb_write_all(RegPwrCtrl, 32'h3);
  fork
    begin
      while (win_end == 32'h7fff_ffff) next_slot();
      while (slot_i < win_first) next_slot();
      pwr_window_start();
      while (slot_i < win_end) next_slot();
      pwr_window_end();
    end
  join_none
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
  if (pwr_targets) begin
    pwr_check_late("bank sleep");
    check(sleep_pct >= PwrLinkTarget, $sformatf(
          "target: links asleep in %0.2f%% of link-slots, need %0d%%", sleep_pct, PwrLinkTarget));
    check(bank_pct <= PwrBankTarget, $sformatf(
          "target: %0.2f%% of bank-cycles enabled, need at most %0d%%", bank_pct, PwrBankTarget));
  end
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

  // Every bank counts every cycle while awake, and the counters of the
  // unbuilt link sleep stay 0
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
// Selection
// ============================================================================

task automatic pwr_select(string name);
  case (name)
    "pwr_banks": test_pwr_banks();
    "pwr_regs":  test_pwr_regs();
    default:     fail($sformatf("no test named %s", name));
  endcase
endtask
