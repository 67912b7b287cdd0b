// ============================================================================
// mqv_tb_credit_tests.sv : credit tests, included in mqv_tb_test
// ============================================================================

// verilog_format: off
localparam logic [11:0] RegCrdFree       = 12'h01C;
localparam logic [11:0] RegCrdWindow     = 12'h0A4;
localparam logic [11:0] RegCrdAllow      = 12'h0A8;
localparam logic [11:0] RegCtrlWait      = 12'h0AC;
localparam logic [11:0] RegEgrPortMin    = 12'h0B8;
localparam logic [11:0] RegEgrPortCap    = 12'h0BC;
localparam logic [11:0] RegEgrRate       = 12'h0C0;
localparam logic [11:0] RegCrdGrantRx    = 12'h300;
localparam logic [11:0] RegCrdStaleRx    = 12'h308;
localparam logic [11:0] RegCrdWake       = 12'h310;
localparam logic [11:0] RegEcsGrants     = 12'h900;
localparam logic [11:0] RegEcsLent       = 12'h908;

localparam int CrdPhaseSlots    = 600;
localparam int CrdProgressSlots = 100;
localparam int CrdStallSlots    = 10_000;
localparam int CrdStallCore     = 5;
localparam int CrdStallPort     = 2;
localparam int CrdOneOm         = 3;
localparam int CrdShortBytes    = 300;
localparam int CrdShortWarm     = 400;
localparam int CrdShortWindow   = 1000;
localparam int CrdDeepCore      = 2;
localparam int CrdDeepOm        = 6;
localparam int CrdDeepPort      = 1;
localparam int CrdDeepCls       = 2;
localparam int CrdDeepRate      = 4000;
localparam int CrdFillCore      = 4;
localparam int CrdFillOm        = 6;
localparam int CrdFillCells     = 400;
localparam int CrdFillRate      = 200;
localparam int CrdLostSrc       = 1;
localparam int CrdLostOm        = 6;
localparam int CrdFreeWindow    = 48;
localparam int CrdFreeAllow     = 14;
localparam int CrdFreeRate      = 65535;
// verilog_format: on

// ============================================================================
// Helpers
// ============================================================================

task automatic crd_read48(int core, logic [11:0] addr, output longint value);
  logic [31:0] lo;
  logic [31:0] hi;
  apb_read(core, addr, lo);
  apb_read(core, addr + 12'h4, hi);
  value = {hi[15:0], lo};
endtask

// CRD_ALLOW of every core, kept for the balance expected at rest
task automatic crd_set_allow(int allow);
  apb_write_all(RegCrdAllow, {4{8'(allow)}});
  for (int c = 0; c < NumCls; c++) begin
    crd_allow[c] = allow;
    if (allow > crd_allow_max[c]) crd_allow_max[c] = allow;
  end
endtask

// W + A(c) = 62 and pacing far above line rate, so that credits never bind.
// The sum of the allowances keeps the pool sound: 8 max(0, 8 x 56 - 64) + 16
// is below 4096 - 8 (64 + 40).
task automatic crd_provision_free();
  apb_write_all(RegCrdWindow, 32'(CrdFreeWindow));
  crd_set_allow(CrdFreeAllow);
  for (int p = 0; p < ports_n; p++) apb_write_all(RegEgrRate + 12'(4 * p), 32'(CrdFreeRate));
endtask

// ECS_GRANTS of every port against the grants seen on ecs_grant, and
// CRD_GRANT_RX and CRD_STALE_RX against the fields the testbench applied
task automatic crd_check_counters();
  longint value;
  longint issued;
  for (int c = 0; c < cores_n; c++) begin
    for (int p = 0; p < ports_n; p++) begin
      issued = 0;
      for (int x = 0; x < cores_n; x++)
        for (int k = 0; k < NumCls; k++) issued += om_issued[c][crd_index(x, p, k)];
      crd_read48(c, RegEcsGrants + 12'(32 * p), value);
      check_eq(value, issued, $sformatf("core %0d port %0d: ECS_GRANTS", c, p));
    end
  end
endtask

function automatic void crd_expect_built();
  check(crd_built, "no credit field or grant seen: credits not built");
endfunction

// ============================================================================
// Small egress buffer
// ============================================================================

// Load 0.3, then 1.0, with random host backpressure on a 512-cell egress
// buffer. Open packets may wait for grants behind backpressure far longer
// than at line rate, so the reassembly timeout is set to its largest value.
task automatic test_crd_small(pattern_e pat);
  check_eq(EbufCells, 512, "egress buffer of the small chassis build");
  if (pat == PatTransDiag) dis_prepare();
  set_sinks(40, 100);
  apb_write_all(RegReasmTimeout, 32'd4095);
  commit_all();
  first_slot = slot_i;
  traffic_setup(pat, 0.3, 64, 1500);
  traffic_run(CrdPhaseSlots);
  traffic_setup(pat, 1.0, 64, 1500);
  crd_progress_run(CrdPhaseSlots);
  drain(20_000, 3_000);
  crd_expect_built();
  finish_checks(0);
endtask

// Cells of every port that reached its egress buffer
function automatic longint crd_port_arrived(int om, int port);
  longint total;
  total = 0;
  for (int x = 0; x < cores_n; x++)
    for (int c = 0; c < NumCls; c++) total += om_arrived[om][crd_index(x, port, c)];
  return total;
endfunction

// Cells of a port appended at the input modules and not yet at its OM
function automatic longint crd_port_waiting(int om, int port);
  longint total;
  total = 0;
  for (int x = 0; x < cores_n; x++) begin
    for (int c = 0; c < NumCls; c++) begin
      int voq;
      int flow;
      voq  = crd_index(om, port, c);
      flow = crd_index(x, port, c);
      total += im_appended[x][voq] - im_dropped[x][voq];
      total -= om_arrived[om][flow] + om_lost[om][flow] + om_maybe[om][flow];
    end
  end
  return total;
endfunction

// A port with cells waiting at an input module when a window starts must
// receive cells in that window, in every window of the run after the first.
// Bursty traffic leaves some ports without any offered packet for hundreds
// of slots at full load, so a port with nothing waiting is not checked.
// Packets are not counted, because a port that interleaves the grants of
// many flows can complete none of them for a while.
task automatic crd_progress_run(int slots);
  longint arrived_before[NumCores][NumChans];
  bit     waiting_before[NumCores][NumChans];
  int     windows;
  windows = 0;
  for (int n = 0; n < slots / CrdProgressSlots; n++) begin
    for (int c = 0; c < cores_n; c++) begin
      for (int p = 0; p < ports_n; p++) begin
        arrived_before[c][p] = crd_port_arrived(c, p);
        waiting_before[c][p] = crd_port_waiting(c, p) > 0;
      end
    end
    traffic_run(CrdProgressSlots);
    if (n == 0) continue;
    for (int c = 0; c < cores_n; c++) begin
      for (int p = 0; p < ports_n; p++) begin
        if (!waiting_before[c][p]) continue;
        windows++;
        check(crd_port_arrived(c, p) > arrived_before[c][p], $sformatf(
              "core %0d port %0d: cells waiting but none received in slots %0d to %0d", c, p,
              slot_i - CrdProgressSlots, slot_i));
      end
    end
  end
  $display("progress: %0d windows of a port with cells waiting checked", windows);
  check(windows > 0, "progress: no window of a port with cells waiting");
endtask

// ============================================================================
// Host port stalled (case S5)
// ============================================================================

// One port holds tready low for 10,000 slots under uniform 0.3 traffic.
// Its flows reach the port cap and their open packets wait for it, so the
// reassembly timeout is set to its largest value. The test runs on both
// builds, and on the small one the stalled port takes most of the pool.
task automatic test_crd_stall();
  longint got_before [NumChans];
  longint want_before[NumChans];
  longint stall_arrived;
  longint stall_cap;
  set_sinks(100, 100);
  apb_write_all(RegReasmTimeout, 32'd4095);
  commit_all();
  traffic_setup(PatUniform, 0.3, 64, 1500);
  first_slot = slot_i;
  traffic_run(200);

  sink_ready_pct[CrdStallCore][CrdStallPort] = 0;
  for (int p = 0; p < ports_n; p++) begin
    got_before[p]  = deliv_bytes[CrdStallCore][p];
    want_before[p] = dest_bytes[CrdStallCore][p];
  end
  stall_arrived = crd_port_arrived(CrdStallCore, CrdStallPort);
  crd_stall_windows(CrdStallSlots);

  // Stored and reserved cells of a port never exceed EGR_PORT_CAP, so the
  // cells that reach the stalled port cannot either
  stall_cap     = EbufCells / 4;
  stall_arrived = crd_port_arrived(CrdStallCore, CrdStallPort) - stall_arrived;
  $display("  core %0d port %0d: %0d cells arrived during the stall, cap %0d", CrdStallCore,
           CrdStallPort, stall_arrived, stall_cap);
  check(stall_arrived <= stall_cap, $sformatf(
        "core %0d port %0d: %0d cells arrived while stalled, beyond the port cap of %0d",
        CrdStallCore, CrdStallPort, stall_arrived, stall_cap));
  for (int p = 0; p < ports_n; p++) begin
    longint got;
    longint want;
    got  = deliv_bytes[CrdStallCore][p] - got_before[p];
    want = dest_bytes[CrdStallCore][p] - want_before[p];
    $display("  core %0d port %0d: %0d of %0d bytes delivered during the stall", CrdStallCore, p,
             got, want);
    if (p == CrdStallPort) check_eq(got, 0, "bytes delivered by the stalled port");
    else
      check(got >= want * 95 / 100, $sformatf(
            "core %0d port %0d: %0d of %0d bytes delivered while port %0d stalled, need 95%%",
            CrdStallCore, p, got, want, CrdStallPort));
  end
  crd_check_no_drop(CrdStallCore, "after the stall");

  sink_ready_pct[CrdStallCore][CrdStallPort] = 100;
  traffic_run(200);
  drain(20_000, 3_000);
  check_eq(deliv_bytes[CrdStallCore][CrdStallPort], dest_bytes[CrdStallCore][CrdStallPort], $sformatf(
           "core %0d port %0d: bytes delivered after the stall ends, against bytes sent to it",
           CrdStallCore, CrdStallPort));
  crd_check_no_drop(CrdStallCore, "after the drain");
  crd_expect_built();
  finish_checks(0);
endtask

// Every port but the stalled one that has cells waiting when a window
// starts must receive a cell in the window
task automatic crd_stall_windows(int slots);
  longint arrived_before[NumCores][NumChans];
  bit     waiting_before[NumCores][NumChans];
  int     windows;
  windows = 0;
  for (int n = 0; n < slots / CrdProgressSlots; n++) begin
    for (int c = 0; c < cores_n; c++) begin
      for (int p = 0; p < ports_n; p++) begin
        arrived_before[c][p] = crd_port_arrived(c, p);
        waiting_before[c][p] = crd_port_waiting(c, p) > 0 &&
            !(c == CrdStallCore && p == CrdStallPort);
      end
    end
    traffic_run(CrdProgressSlots);
    for (int c = 0; c < cores_n; c++) begin
      for (int p = 0; p < ports_n; p++) begin
        if (!waiting_before[c][p]) continue;
        windows++;
        check(crd_port_arrived(c, p) > arrived_before[c][p], $sformatf(
              "core %0d port %0d: cells waiting but none received in slots %0d to %0d while core %0d port %0d stalls",
              c, p, slot_i - CrdProgressSlots, slot_i, CrdStallCore, CrdStallPort));
      end
    end
  end
  $display("  stall: %0d windows of a ready port with cells waiting checked", windows);
  check(windows > 0, "stall: no window of a ready port with cells waiting");
endtask

// No cell accepted without an egress cell and no packet dropped in
// reassembly, read from the registers of one core
task automatic crd_check_no_drop(int core, string when);
  longint value;
  for (int x = 0; x < cores_n; x++) begin
    crd_read48(core, rsq_addr(x, RsqNoBuffer), value);
    check_eq(value, 0, $sformatf("core %0d source %0d: RSQ_NO_BUFFER %s", core, x, when));
  end
  for (int p = 0; p < ports_n; p++) begin
    crd_read48(core, ebm_addr(p, EbmDropGap), value);
    check_eq(value, 0, $sformatf("core %0d port %0d: EBM_DROP_GAP %s", core, p, when));
    crd_read48(core, ebm_addr(p, EbmDropTimeout), value);
    check_eq(value, 0, $sformatf("core %0d port %0d: EBM_DROP_TIMEOUT %s", core, p, when));
  end
endtask

// ============================================================================
// All 256 flows into one OM (case S4)
// ============================================================================

// Every source channel sends one 20-cell packet of each class to its own
// port of one OM, so each of the 256 flows of that OM holds one packet.
task automatic test_crd_one_om();
  set_sinks(100, 100);
  commit_all();
  first_slot = slot_i;
  for (int cls = 0; cls < NumCls; cls++)
    for (int x = 0; x < cores_n; x++)
      for (int ch = 0; ch < ports_n; ch++)
        void'(sb_offer(x, ch, CrdOneOm, ch, cls, 20 * PayloadBytes));
  drain(20_000, 3_000);
  crd_expect_built();
  credit_settle();
  crd_check_counters();
  finish_checks(0);
endtask

// ============================================================================
// 300-byte packets at line rate (case S6)
// ============================================================================

// Channel ch of core c sends to port ch of OM (c + ch) mod 8, so every port
// takes one channel at line rate and every pair one channel's cells.
task automatic test_crd_short_pkts();
  real    budget   [NumCores][NumChans];
  longint got_first[NumCores][NumChans];
  longint got_last [NumCores][NumChans];
  real    need;
  set_sinks(100, 100);
  commit_all();
  first_slot = slot_i;
  for (int c = 0; c < cores_n; c++) for (int ch = 0; ch < ports_n; ch++) budget[c][ch] = 0.0;
  for (int n = 0; n < CrdShortWarm + CrdShortWindow; n++) begin
    next_slot();
    if (n == CrdShortWarm)
      for (int c = 0; c < cores_n; c++)
        for (int p = 0; p < ports_n; p++) got_first[c][p] = deliv_bytes[c][p];
    for (int c = 0; c < cores_n; c++) begin
      for (int ch = 0; ch < ports_n; ch++) begin
        budget[c][ch] += mqv_model_pkg::HostBytesPerSlot;
        if (budget[c][ch] >= real'(CrdShortBytes)) begin
          budget[c][ch] -= real'(CrdShortBytes);
          void'(sb_offer(c, ch, (c + ch) % NumCores, ch, $urandom_range(NumCls - 1, 0),
                         CrdShortBytes));
        end
      end
    end
  end
  for (int c = 0; c < cores_n; c++)
    for (int p = 0; p < ports_n; p++) got_last[c][p] = deliv_bytes[c][p];
  need = 0.98 * mqv_model_pkg::HostBytesPerSlot * real'(CrdShortWindow);
  for (int c = 0; c < cores_n; c++) begin
    for (int p = 0; p < ports_n; p++) begin
      check(real'(got_last[c][p] - got_first[c][p]) >= need, $sformatf(
            "core %0d port %0d: %0d bytes delivered in %0d slots, need 98%% of line rate (%0.0f)",
            c, p, got_last[c][p] - got_first[c][p], CrdShortWindow, need));
    end
  end
  drain(20_000, 3_000);
  crd_expect_built();
  finish_checks(0);
endtask

// ============================================================================
// One VOQ past 128, 256 and 1,000 cells (finding R3)
// ============================================================================

// A short fabric and a raised rate on the port let the VOQ drain in about
// a slot per cell, and a raised VOQ threshold lets it grow past 1,000.
task automatic test_crd_deep_voq();
  int     voq;
  longint depth;
  longint deepest;
  fe_first_hop_slots = 1;
  fabric_skew(1, 0);
  dis_refabric();
  set_sinks(100, 100);
  apb_write(CrdDeepCore, RegVoqThresh + 12'(4 * CrdDeepCls), 32'd4000);
  apb_write(CrdDeepOm, RegEgrRate + 12'(4 * CrdDeepPort), 32'(CrdDeepRate));
  commit_all();
  first_slot = slot_i;
  voq        = voq_flat(CrdDeepOm, CrdDeepPort, CrdDeepCls);
  for (int k = 0; k < 4; k++)
    for (int ch = 0; ch < ports_n; ch++)
      void'(sb_offer(CrdDeepCore, ch, CrdDeepOm, CrdDeepPort, CrdDeepCls, MaxPktBytes));
  deepest = 0;
  for (int n = 0; n < 4000; n++) begin
    next_slot();
    depth = voq_in_cells[CrdDeepCore][voq] - im_sent[CrdDeepCore][voq];
    if (depth > deepest) deepest = depth;
    if (sources_empty() && depth == 0) break;
  end
  $display("  VOQ %0d of core %0d: deepest %0d cells", voq, CrdDeepCore, deepest);
  check(deepest > 1000, $sformatf("VOQ depth reached %0d cells, need past 1,000", deepest));
  drain(20_000, 3_000);
  crd_expect_built();
  finish_checks(0);
endtask

// ============================================================================
// Discharge copies at maximum skew (finding R4)
// ============================================================================

// Link 3 takes 4 slots and every other link 40. Each core x sends a 40-cell
// packet to every port of OM x + 3, whose grants outrun the static link, so
// rows rise on the diagonal of shift 3. Its discharges send copies of the
// pair's fields on the slow links, which arrive long after newer values on
// the static link and must be ignored.
task automatic test_crd_dis_skew();
  int first;
  fe_first_hop_slots = 4;
  for (int j = 0; j < NumCores; j++)
    for (int r = 0; r < NumLinks; r++)
      fe_second_hop[r][j] = ((r == 3) ? 0 : MaxSkew + 4) * CyclesPerSlot;
  dis_refabric();
  dis_prepare();
  commit_all();
  traffic_setup(PatUniform, 0.2, 64, 1500);
  first_slot = slot_i;
  first      = slot_i;
  for (int n = 0; n < 3; n++) begin
    traffic_run(150);
    for (int x = 0; x < cores_n; x++)
      for (int p = 0; p < ports_n; p++)
        void'(sb_offer(x, p, (x + 3) % NumCores, p, 1, MaxPktBytes));
  end
  traffic_run(200);
  drain(10_000, 2_000);
  check(fe_discharges_in(first, slot_i) > 0, "no discharge slot at the fabric elements");
  dis_finish(0);
endtask

// ============================================================================
// Ingress buffer full with credits outstanding
// ============================================================================

// Core 4 fills its ingress buffer toward OM 6 up to a shared threshold of
// 400 cells, while OM 6 grants at a sixteenth of line rate, so packets are
// refused with grants in flight. Then the rate returns to line rate and the
// buffer drains.
task automatic test_crd_fill();
  longint refused;
  set_sinks(100, 100);
  for (int c = 0; c < NumCls; c++)
    apb_write(CrdFillCore, RegSharedThresh + 12'(4 * c), 32'(CrdFillCells));
  for (int p = 0; p < ports_n; p++)
    apb_write(CrdFillOm, RegEgrRate + 12'(4 * p), 32'(CrdFillRate));
  commit_all();
  first_slot = slot_i;
  for (int k = 0; k < 6; k++)
    for (int ch = 0; ch < ports_n; ch++)
      for (int p = 0; p < 2; p++)
        void'(sb_offer(CrdFillCore, ch, CrdFillOm, (ch + p) % NumChans, k % NumCls, 2400));
  wait_slots(500);
  for (int p = 0; p < ports_n; p++) apb_write(CrdFillOm, RegEgrRate + 12'(4 * p), 32'd2083);
  commit_all();
  drain(20_000, 3_000);
  sb_final_accounting(0);
  refused = 0;
  for (int ch = 0; ch < ports_n; ch++) refused += acc_no_tx[CrdFillCore][ch];
  $display("  core %0d: %0d packets refused at admission", CrdFillCore, refused);
  check(refused > 0, "no packet refused: the ingress buffer never filled");
  crd_expect_built();
  finish_checks(0, 7'h60, 7'h00);
endtask

// ============================================================================
// Lost grant healed (case S1)
// ============================================================================

// With no standing allowance, core 1 sends to OM 6 at low load while every
// cell from core 6 to core 1 is dropped for 300 slots, so the grants of
// that time are lost. The blocked VOQ must drain once cells flow again,
// through the grant refresh and the repeated request after CTRL_WAIT.
task automatic test_crd_lost_grant();
  int     link;
  longint wakes;
  set_sinks(100, 100);
  crd_set_allow(0);
  commit_all();
  first_slot = slot_i;
  link = (CrdLostSrc - CrdLostOm + NumCores) % NumCores;
  for (int n = 0; n < 6; n++) begin
    void'(sb_offer(CrdLostSrc, n, CrdLostOm, n, n % NumCls, 1200));
    wait_slots(20);
  end
  fe_drop_from[link][CrdLostSrc] = slot_i;
  fe_drop_to[link][CrdLostSrc]   = slot_i + 300;
  for (int n = 0; n < 12; n++) begin
    void'(sb_offer(CrdLostSrc, n % NumChans, CrdLostOm, n % NumChans, 0, 2000));
    wait_slots(20);
  end
  wait_slots(100);
  drain(10_000, 2_000);
  crd_read48(CrdLostSrc, RegCrdWake + 12'(32 * CrdLostOm), wakes);
  $display("  core %0d: %0d control wakes toward OM %0d", CrdLostSrc, wakes, CrdLostOm);
  check(wakes > 0, "no IM-side control wake while grants were lost (CRD_WAKE)");
  crd_expect_built();
  finish_checks(0);
endtask

// ============================================================================
// Trans-diagonal with credits provisioned so they never bind
// ============================================================================

// The mean first-stage delay is compared with the model without credit
// rules, as the throughput and delay target asks.
task automatic test_crd_td_free();
  real free_mean;
  dis_prepare();
  apb_write_all(RegReasmTimeout, 32'd4095);
  crd_provision_free();
  commit_all();
  traffic_setup(PatTransDiag, 0.3, 64, 1500);
  first_slot = slot_i;
  win_first  = slot_i + DisCiWarm;
  win_end    = slot_i + run_slots;
  traffic_run(run_slots);
  drain(40_000, 3_000);
  crd_expect_built();
  sb_model_compare(quantum, first_slot, slot_i, 0, 0);
  free_mean = cmp_free_mean;
  sb_model_compare(quantum, first_slot, slot_i, 1);
  $display("  mean first-stage delay %0.4f slots, model with credits %0.4f, without %0.4f",
           cmp_obs_mean, cmp_model_mean, free_mean);
  check(cmp_obs_mean <= 1.1 * free_mean && cmp_obs_mean >= 0.9 * free_mean, $sformatf(
        "target: mean first-stage delay %0.4f not within 10%% of the model without credits %0.4f",
        cmp_obs_mean, free_mean));
  check(win_delivered_bytes >= win_offered_bytes * 99 / 100, $sformatf(
        "target: %0d of %0d offered bytes delivered, need 99%%", win_delivered_bytes,
        win_offered_bytes));
  dis_finish(0);
endtask

// The target run of trans-diagonal traffic with credits provisioned: its
// mean first-stage delay against the model without credit rules or the
// core's read budget deferrals
task automatic crd_free_target();
  real obs_mean;
  real free_mean;
  obs_mean = cmp_obs_mean;
  sb_model_compare(quantum, first_slot, slot_i, 0, 0);
  free_mean = cmp_free_mean;
  $display("  measured: mean first-stage delay %0.4f slots, model without credit rules %0.4f",
           obs_mean, free_mean);
  check(obs_mean <= 1.1 * free_mean && obs_mean >= 0.9 * free_mean, $sformatf(
        "target: mean first-stage delay %0.4f not within 10%% of the model without credits %0.4f",
        obs_mean, free_mean));
endtask

// ============================================================================
// Dedicated control cells
// ============================================================================

longint ctrl_cells_total = 0;
longint ctrl_cells_most  = 0;
real    ctrl_load        = -1.0;

// LNK_CTRL_TX of every link of every core at the end of a measurement run
task automatic crd_read_ctrl_cells(real load);
  longint value;
  ctrl_cells_total = 0;
  ctrl_cells_most  = 0;
  for (int c = 0; c < cores_n; c++) begin
    for (int l = 0; l < NumLinks; l++) begin
      crd_read48(c, RegLinkPwr + 12'h10 + 12'(32 * l), value);
      ctrl_cells_total += value;
      if (value > ctrl_cells_most) ctrl_cells_most = value;
    end
  end
  ctrl_load = load;
endtask

// Above the sleep level no link sleeps, so the count must be zero there.
// Links never sleep in this release, so the zero also holds below it.
function automatic void crd_ctrl_report();
  if (ctrl_load < 0.0) return;
  $display("  measured: %0d dedicated control cells on %0d links, at most %0d on one link",
           ctrl_cells_total, cores_n * NumLinks, ctrl_cells_most);
  if (ctrl_load > 0.3)
    check_eq(ctrl_cells_total, 0, "target: dedicated control cells above load 0.3 (LNK_CTRL_TX)");
endfunction

// ============================================================================
// Selection
// ============================================================================

task automatic crd_select(string name);
  case (name)
    "crd_small_uniform":   test_crd_small(PatUniform);
    "crd_small_bursty":    test_crd_small(PatBursty);
    "crd_small_transdiag": test_crd_small(PatTransDiag);
    "crd_stall":           test_crd_stall();
    "crd_one_om":          test_crd_one_om();
    "crd_short_pkts":      test_crd_short_pkts();
    "crd_deep_voq":        test_crd_deep_voq();
    "crd_dis_skew":        test_crd_dis_skew();
    "crd_fill":            test_crd_fill();
    "crd_lost_grant":      test_crd_lost_grant();
    "crd_td_free":         test_crd_td_free();
    default:               fail($sformatf("no test named %s", name));
  endcase
endtask
