// ============================================================================
// mqv_tb_egress_tests.sv : egress space and host rate tests
// ============================================================================

// verilog_format: off
localparam logic [11:0] RegEcsNoSpace     = 12'h910;
localparam logic [31:0] EgrBankSleepCfg   = 32'h1001_0C07;
localparam int          EgrBankWake       = 7;
localparam int          EgrBankBound      = EgrBankWake + 16;
localparam int          EgrSharedMax      = 7872;
localparam int          EgrLendOm         = 0;
localparam int          EgrLendPorts      = 3;
localparam int          EgrLendCap        = 200;
localparam int          EgrLendCapSmall   = 100;
localparam int          EgrLendSlots      = 1000;
localparam int          EgrLendPct        = 6;
localparam int          EgrRestSlots      = 200;
localparam int          EgrNobufOm        = 3;
localparam int          EgrNobufReady     = 6;
localparam int          EgrNobufSlots     = 1300;
localparam int          EgrLostSrc        = 2;
localparam int          EgrLostOm         = 5;
localparam int          EgrLostPort       = 1;
localparam int          EgrLostCls        = 2;
localparam int          EgrLostOther      = 4;
localparam int          EgrLostCells      = 64;
localparam int          EgrLostCap        = 64;
localparam int          EgrLost64Cap      = 96;
localparam int          EgrLostLater      = 6;
localparam int          EgrBankCore       = 2;
localparam int          EgrBankSlots      = 1200;
localparam int          EgrBankMinBytes   = 1200;
localparam int          EgrRateOm         = 4;
localparam int          EgrRatePort       = 5;
localparam int          EgrRateSlots      = 2000;
localparam int          EgrRateFrom       = 800;
localparam real         EgrRateOffer      = 1.60;
localparam real         EgrRateNeed       = 1.55;
localparam int          EgrShortBytes     = 64;
// verilog_format: on

// ============================================================================
// Helpers
// ============================================================================

// ECS_NO_SPACE of a port over a stretch of slots at rest. With no standing
// allowance and every packet delivered no flow has room, so no slot counts.
task automatic egr_check_rest(int om, int port, string when);
  longint first;
  longint last;
  crd_read48(om, RegEcsNoSpace + 12'(32 * port), first);
  wait_slots(EgrRestSlots);
  crd_read48(om, RegEcsNoSpace + 12'(32 * port), last);
  check_eq(last - first, 0, $sformatf(
           "core %0d port %0d: slots counted in ECS_NO_SPACE in %0d slots at rest %s", om, port,
           EgrRestSlots, when));
endtask

// RSQ_NO_BUFFER of one core summed over the sources
task automatic egr_no_buffer(int om, output longint total);
  longint value;
  total = 0;
  for (int x = 0; x < cores_n; x++) begin
    crd_read48(om, rsq_addr(x, RsqNoBuffer), value);
    total += value;
  end
endtask

// The tests without a standing allowance apply CRD_ALLOW 0 at the first
// slot start, before the OM grants any idle flow its allowance. Grants made
// under the reset allowance would outlast the decrease and stay charged to
// their port, 128 cells for each port.
task automatic egr_early(string name);
  if (name != "crd_lend_stall" && name != "crd_nobuf_stall" && name != "crd_lost_tail" &&
      name != "crd_lost_64" && name != "pwr_banks_nogrant")
    return;
  crd_set_allow(0);
  apb_write_all(RegCommit, 32'h0);
endtask

// Waits until the chosen cells of a flow have all been dropped
task automatic egr_wait_dropped(int src, int om, int limit_slots);
  for (int n = 0; n < limit_slots && fe_flow_drop[src][om] > 0; n++) next_slot();
  check_eq(fe_flow_drop[src][om], 0, $sformatf(
           "fabric: chosen cells of flow %0d.%0d.%0d to OM %0d not yet sent after %0d slots", src,
           EgrLostPort, EgrLostCls, om, limit_slots));
endtask

// The fabric drops the next cells of one flow whole, while the source
// offers exactly that many one-cell packets of it on every channel in turn
task automatic egr_lose_cells(int src, int om, int port, int cls, int cells, int limit_slots);
  fe_flow_drop_port[src][om] = port;
  fe_flow_drop_cls[src][om]  = cls;
  fe_flow_drop[src][om]      = cells;
  for (int k = 0; k < cells; k++)
    void'(sb_offer(src, k % NumChans, om, port, cls, $urandom_range(PayloadBytes, 1)));
  egr_wait_dropped(src, om, limit_slots);
endtask

task automatic egr_wait_delivered(int unsigned id, int limit_slots);
  for (int n = 0; n < limit_slots && pkts.exists(id); n++) next_slot();
endtask

// ============================================================================
// Loans across packet ends (stalled host ports)
// ============================================================================

// Ports 0 to 2 of OM 0 hold tready low for 1,000 slots while each other
// core offers, with probability 0.06 in each slot, a packet of 1 to 9,600
// bytes for one of them, with no standing allowance and a port cap of 200
// cells (100 on the 512-cell build). The ports reach the cap and lend their
// held-back packet from owner to owner. After the release every packet must
// be delivered. The offer is kept low so that the drain after the release
// stays near 4,000 slots.
task automatic test_crd_lend_stall();
  int          cap;
  longint      left;
  logic [31:0] free;
  cap = (EbufCells < 4096) ? EgrLendCapSmall : EgrLendCap;
  set_sinks(100, 100);
  crd_set_allow(0);
  apb_write_all(RegEgrPortCap, 32'(cap));
  commit_all();
  first_slot = slot_i;

  // Stall and offer
  for (int p = 0; p < EgrLendPorts; p++) sink_ready_pct[EgrLendOm][p] = 0;
  for (int n = 0; n < EgrLendSlots; n++) begin
    next_slot();
    for (int x = 0; x < cores_n; x++) begin
      if (x == EgrLendOm || $urandom_range(99, 0) >= EgrLendPct) continue;
      void'(sb_offer(x, $urandom_range(NumChans - 1, 0), EgrLendOm,
                     $urandom_range(EgrLendPorts - 1, 0), $urandom_range(NumCls - 1, 0),
                     $urandom_range(MaxPktBytes, 1)));
    end
  end

  // Release and drain
  for (int p = 0; p < EgrLendPorts; p++) sink_ready_pct[EgrLendOm][p] = 100;
  drain(40_000, 1_000);
  left = sb_outstanding();
  apb_read(EgrLendOm, RegCrdFree, free);
  $display("  cap %0d: %0d packets not delivered after the release, CRD_FREE %0d", cap, left,
           free[12:0]);
  for (int p = 0; p < EgrLendPorts; p++)
    check_eq(deliv_bytes[EgrLendOm][p], dest_bytes[EgrLendOm][p], $sformatf(
             "core %0d port %0d: bytes delivered after the release, against bytes sent to it",
             EgrLendOm, p));
  for (int p = 0; p < EgrLendPorts; p++) egr_check_rest(EgrLendOm, p, "after the release");
  crd_check_no_drop(EgrLendOm, "after the release");
  crd_expect_built();
  finish_checks(0);
endtask

// ============================================================================
// Granted cells with free cells left (stalled host ports)
// ============================================================================

// Seven host ports of OM 3 hold tready low while each other core offers a
// single-cell packet for a random port of OM 3 in every slot. Every cell is
// granted against reserved space, so none may be refused an egress cell.
task automatic test_crd_nobuf_stall();
  longint refused;
  set_sinks(100, 100);
  crd_set_allow(0);
  apb_write_all(RegEgrPortCap, 32'd1024);
  commit_all();
  first_slot = slot_i;

  for (int p = 0; p < ports_n; p++) if (p != EgrNobufReady) sink_ready_pct[EgrNobufOm][p] = 0;
  for (int n = 0; n < EgrNobufSlots; n++) begin
    next_slot();
    for (int x = 0; x < cores_n; x++) begin
      if (x == EgrNobufOm) continue;
      void'(sb_offer(x, n % NumChans, EgrNobufOm, $urandom_range(NumChans - 1, 0),
                     $urandom_range(NumCls - 1, 0), $urandom_range(PayloadBytes, 1)));
    end
  end
  wait_slots(100);
  egr_no_buffer(EgrNobufOm, refused);
  $display("  core %0d: RSQ_NO_BUFFER %0d over the sources at the end of the stall, %0d cells reached the stalled ports",
           EgrNobufOm, refused, egr_port_cells(EgrNobufOm));
  check_eq(refused, 0, $sformatf("core %0d: RSQ_NO_BUFFER summed over the sources", EgrNobufOm));

  for (int p = 0; p < ports_n; p++) sink_ready_pct[EgrNobufOm][p] = 100;
  drain(20_000, 1_000);
  crd_expect_built();
  finish_checks(0);
endtask

// Cells that reached the stalled ports of the test above
function automatic longint egr_port_cells(int om);
  longint total;
  total = 0;
  for (int p = 0; p < ports_n; p++) if (p != EgrNobufReady) total += crd_port_arrived(om, p);
  return total;
endfunction

// ============================================================================
// Cells lost in the fabric
// ============================================================================

// Core 2 sends 64 single-cell packets of flow 2.1.2 to OM 5, whose port cap
// is 64, and the fabric drops every one. A cell of core 2 for another port
// then lets the resequencer skip them, and a packet of core 6 for port 1
// must still be granted and delivered.
task automatic test_crd_lost_tail();
  longint      value;
  longint      grants_before;
  longint      grants_after;
  int unsigned later;
  set_sinks(100, 100);
  crd_set_allow(0);
  apb_write_all(RegEgrPortCap, 32'(EgrLostCap));
  commit_all();
  first_slot = slot_i;

  // Lost tail
  egr_lose_cells(EgrLostSrc, EgrLostOm, EgrLostPort, EgrLostCls, EgrLostCells, 1000);

  // A later cell of the source lets the resequencer skip the tail
  void'(sb_offer(EgrLostSrc, 0, EgrLostOm, EgrLostOther, EgrLostCls, 100));
  wait_slots(300);
  crd_read48(EgrLostOm, rsq_addr(EgrLostSrc, RsqLost), value);
  check_eq(value, EgrLostCells, $sformatf("core %0d source %0d: RSQ_LOST after the lost tail",
                                          EgrLostOm, EgrLostSrc));

  // Another source for the same port
  crd_read48(EgrLostOm, RegEcsGrants + 12'(32 * EgrLostPort), grants_before);
  later = sb_offer(EgrLostLater, 0, EgrLostOm, EgrLostPort, EgrLostCls, 1000);
  egr_wait_delivered(later, 1500);
  crd_read48(EgrLostOm, RegEcsGrants + 12'(32 * EgrLostPort), grants_after);
  $display("  core %0d port %0d: %0d cells granted after the skip", EgrLostOm, EgrLostPort,
           grants_after - grants_before);
  check(grants_after > grants_before, $sformatf(
        "core %0d port %0d: no grant after the lost tail was skipped", EgrLostOm, EgrLostPort));
  check(!pkts.exists(later), $sformatf(
        "packet %0d of core %0d for port %0d not delivered after the lost tail of flow %0d.%0d.%0d",
        later, EgrLostLater, EgrLostPort, EgrLostSrc, EgrLostPort, EgrLostCls));
  drain(4_000, 500);
  crd_expect_built();
  finish_checks(1);
endtask

// Exactly 64 cells of flow 2.1.2 are lost, and the flow then sends again,
// so its next cell shows no flow_seq gap. With port 1 of OM 5 then stalled
// and a cap of 96, the single-cell packets of core 6 must fill the port to
// the cap, as nothing else is stored or in flight for it.
task automatic test_crd_lost_64();
  longint      value;
  longint      arrived;
  int unsigned again;
  set_sinks(100, 100);
  crd_set_allow(0);
  apb_write_all(RegEgrPortCap, 32'(EgrLost64Cap));
  commit_all();
  first_slot = slot_i;

  egr_lose_cells(EgrLostSrc, EgrLostOm, EgrLostPort, EgrLostCls, EgrLostCells, 1000);

  // The flow sends again
  again = sb_offer(EgrLostSrc, 0, EgrLostOm, EgrLostPort, EgrLostCls, 200);
  egr_wait_delivered(again, 1000);
  check(!pkts.exists(again), $sformatf(
        "packet %0d of flow %0d.%0d.%0d not delivered after the loss of 64 cells", again,
        EgrLostSrc, EgrLostPort, EgrLostCls));
  crd_read48(EgrLostOm, rsq_addr(EgrLostSrc, RsqLost), value);
  check_eq(value, EgrLostCells, $sformatf("core %0d source %0d: RSQ_LOST after the loss",
                                          EgrLostOm, EgrLostSrc));

  // Stalled port filled by another source
  sink_ready_pct[EgrLostOm][EgrLostPort] = 0;
  wait_slots(4);
  arrived = crd_port_arrived(EgrLostOm, EgrLostPort);
  for (int k = 0; k < 2 * EgrLost64Cap; k++)
    void'(sb_offer(EgrLostLater, k % NumChans, EgrLostOm, EgrLostPort, k % NumCls,
                   $urandom_range(PayloadBytes, 1)));
  wait_slots(600);
  arrived = crd_port_arrived(EgrLostOm, EgrLostPort) - arrived;
  $display("  core %0d port %0d: %0d cells reached the stalled port, cap %0d", EgrLostOm,
           EgrLostPort, arrived, EgrLost64Cap);
  // The master reads up to three cells ahead of the stalled beat and frees
  // each as it reads it, so the port is charged for the cap and holds up to
  // three cells more
  check(arrived >= EgrLost64Cap && arrived <= EgrLost64Cap + 3, $sformatf(
        "core %0d port %0d: cells reaching the stalled port after the loss of 64 cells: expected %0d to %0d, seen %0d",
        EgrLostOm, EgrLostPort, EgrLost64Cap, EgrLost64Cap + 3, arrived));

  sink_ready_pct[EgrLostOm][EgrLostPort] = 100;
  drain(4_000, 500);
  crd_expect_built();
  finish_checks(1);
endtask

// ============================================================================
// Bank sleep with cells that wait for credits
// ============================================================================

// Bank sleep on with BANK_WAKE 7 and every SHARED_THRESH at 7872. The other
// seven cores grant nothing (port cap 0, no standing allowance, host ports
// stalled) while all eight channels of core 2 offer packets for them at the
// full beat rate. A beat may wait no longer than the bound of interface
// section 15.6, so either the cells are written or admission refuses.
task automatic test_pwr_banks_nogrant();
  int longest;
  int worst_chan;
  set_sinks(100, 100);
  crd_set_allow(0);
  apb_write_all(RegPwrCtrl, PwrCtrlBanks);
  apb_write_all(RegBankSleep, EgrBankSleepCfg);
  for (int c = 0; c < NumCls; c++) apb_write_all(RegSharedThresh + 12'(4 * c), 32'(EgrSharedMax));
  for (int x = 0; x < cores_n; x++) if (x != EgrBankCore) apb_write(x, RegEgrPortCap, 32'd0);
  commit_all();
  for (int x = 0; x < cores_n; x++)
    if (x != EgrBankCore) for (int p = 0; p < ports_n; p++) sink_ready_pct[x][p] = 0;
  wait_slots(8 * (16 + 2));
  first_slot = slot_i;

  // Full beat rate on every channel, two packets queued ahead
  src_gap_pct = 0;
  for (int ch = 0; ch < ports_n; ch++) begin
    src_stall_run[EgrBankCore][ch]     = 0;
    src_stall_longest[EgrBankCore][ch] = 0;
  end
  for (int n = 0; n < EgrBankSlots; n++) begin
    next_slot();
    for (int ch = 0; ch < ports_n; ch++)
      while (src_q[EgrBankCore][ch].size() < 2)
        void'(sb_offer(EgrBankCore, ch,
                       (EgrBankCore + 1 + $urandom_range(NumCores - 2, 0)) % NumCores,
                       $urandom_range(NumChans - 1, 0), $urandom_range(NumCls - 1, 0),
                       $urandom_range(MaxPktBytes, EgrBankMinBytes)));
  end
  longest    = 0;
  worst_chan = 0;
  for (int ch = 0; ch < ports_n; ch++) begin
    $display("  core %0d channel %0d: longest tready low %0d cycles, ending in slot %0d",
             EgrBankCore, ch, src_stall_longest[EgrBankCore][ch],
             src_stall_longest_slot[EgrBankCore][ch]);
    if (src_stall_longest[EgrBankCore][ch] > longest) begin
      longest    = src_stall_longest[EgrBankCore][ch];
      worst_chan = ch;
    end
  end
  check(longest <= EgrBankBound, $sformatf(
        "core %0d channel %0d: tready low for %0d cycles with a beat offered, bound BANK_WAKE + 16 = %0d",
        EgrBankCore, worst_chan, longest, EgrBankBound));

  // Grants return and everything admitted drains
  for (int x = 0; x < cores_n; x++) if (x != EgrBankCore) apb_write(x, RegEgrPortCap, 32'd1024);
  commit_all();
  set_sinks(100, 100);
  drain(20_000, 2_000);
  finish_checks(0, 7'h60, 7'h00, 0);
endtask

// ============================================================================
// 64-byte packets at line rate
// ============================================================================

// The seven other cores offer 64-byte packets for port 5 of OM 4, 1.60 a
// slot in all, for 2,000 slots. 100 GbE carries 64-byte packets at
// 148.81 Mpps (84 bytes with preamble and gap), which is 1.5501 a slot of
// 10.417 ns, so the port must deliver at least 1.55 a slot over the last
// 1,200 slots. The offer is a little above the line rate, so that a port
// that keeps up clears the bound despite the timing of single deliveries at
// the ends of the window.
task automatic test_egr_short_rate();
  real    budget;
  longint first;
  longint last;
  real    rate;
  int     src;
  set_sinks(100, 100);
  commit_all();
  first_slot = slot_i;
  budget     = 0.0;
  first      = 0;
  for (int n = 0; n < EgrRateSlots; n++) begin
    next_slot();
    if (n == EgrRateFrom) first = deliv_cnt[EgrRateOm][EgrRatePort];
    budget += EgrRateOffer;
    while (budget >= 1.0) begin
      budget -= 1.0;
      src = (EgrRateOm + 1 + $urandom_range(NumCores - 2, 0)) % NumCores;
      void'(sb_offer(src, $urandom_range(NumChans - 1, 0), EgrRateOm, EgrRatePort,
                     $urandom_range(NumCls - 1, 0), EgrShortBytes));
    end
  end
  last = deliv_cnt[EgrRateOm][EgrRatePort];
  rate = real'(last - first) / real'(EgrRateSlots - EgrRateFrom);
  $display("  measured: core %0d port %0d delivered %0d packets of %0d bytes in slots %0d to %0d of the offer, %0.3f a slot (%0.1f Mpps), offered %0.2f a slot",
           EgrRateOm, EgrRatePort, last - first, EgrShortBytes, EgrRateFrom, EgrRateSlots,
           rate, rate * 96.0, EgrRateOffer);
  check(rate >= EgrRateNeed, $sformatf(
        "core %0d port %0d: %0.3f packets of %0d bytes a slot, need %0.2f (148.8 Mpps)",
        EgrRateOm, EgrRatePort, rate, EgrShortBytes, EgrRateNeed));
  drain(20_000, 2_000);
  crd_expect_built();
  finish_checks(0);
endtask

// ============================================================================
// Selection
// ============================================================================

task automatic egr_select(string name);
  case (name)
    "crd_lend_stall":    test_crd_lend_stall();
    "crd_nobuf_stall":   test_crd_nobuf_stall();
    "crd_lost_tail":     test_crd_lost_tail();
    "crd_lost_64":       test_crd_lost_64();
    "pwr_banks_nogrant": test_pwr_banks_nogrant();
    "egr_short_rate":    test_egr_short_rate();
    default:             fail($sformatf("no test named %s", name));
  endcase
endtask
