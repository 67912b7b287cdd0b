// ============================================================================
// mqv_tb_lost_tests.sv : fabric losses under allowances, loans and CRC
// ============================================================================

// verilog_format: off
localparam int LostRoom          = 64;
localparam int LostOtherCls      = 1;
localparam int LostOwnerRate     = 520;
localparam int LostOpenSlots     = 1000;
localparam int LostDropSlots     = 2000;
localparam int LostLoanSlots     = 1500;
localparam int LostFillSlots     = 600;
localparam int LostCrcOm         = 3;
localparam int LostCrcPort       = 6;
localparam int LostCrcPct        = 3;
localparam int LostCrcMaxBytes   = 2400;
localparam int LostCrcStall      = 600;
localparam int LostCrcBurstAt    = 80;
localparam int LostCrcBurst      = 3;
localparam int LostCrcAfter      = 300;
localparam int LostCrcLater      = 16;
localparam int LostReportSlots   = 200;
localparam int LostBusyCls       = 3;
localparam int LostBusyPorts     = 7;
localparam int LostBusyPkts      = 5;
localparam int LostBusyBytes     = 4800;
localparam int LostBusySlots     = 150;
localparam int LostBusyPct       = 95;
localparam int LostEndTimeout    = 20;
localparam int LostEndSlack      = 10;
localparam int LostEndSmallAllow = 2;
localparam int LostEndSlots      = 1500;
localparam int LostEndReasm      = 200;
localparam int LostEndReasmSpan  = 64;
localparam int LostEndTailMax    = 3;
localparam int LostEndThird      = 3;
localparam int LostEndLateMax    = 5;
localparam int LostEndOpenSlots  = 1500;
localparam int LostEndFreeSlots  = 64;
// verilog_format: on

// Tail drops armed at the fabric, per source: cells dropped and the slot
int lost_tail_cut  [NumCores];
int lost_tail_slot [NumCores];

// ============================================================================
// Helpers
// ============================================================================

// Cells that the standing allowances hold at one port for one source
function automatic int lost_allow_sum();
  int total;
  total = 0;
  for (int c = 0; c < NumCls; c++) total += crd_allow[c];
  return total;
endfunction

// One packet for the CRC test port from each other core, each with the
// given probability in percent
task automatic lost_crc_offer(int pct);
  for (int x = 0; x < cores_n; x++) begin
    if (x == LostCrcOm || $urandom_range(99, 0) >= pct) continue;
    void'(sb_offer(x, $urandom_range(NumChans - 1, 0), LostCrcOm, LostCrcPort,
                   $urandom_range(NumCls - 1, 0), $urandom_range(LostCrcMaxBytes, 1)));
  end
endtask

// Port 1 of OM 5 holds tready low while core 6 offers twice the cap in
// one-cell packets of every class. At rest each of the port's 32 flows holds
// its allowance in flight, so the port must grant the cap less the 8 sum(A)
// cells of those, and up to four more for the cells that its master has
// read and freed, three ahead of the stalled beat and the one cell that a
// beat of a one-cell packet carries (interface section 7.3). The cells that
// reach the port add the allowances of core 6's own flows.
task automatic lost_fill_cap(int cap, string when);
  int     room;
  int     held;
  longint grants_before;
  longint grants_after;
  longint arrived;
  room = cap - NumCores * lost_allow_sum();
  held = (NumCores - 1) * lost_allow_sum();
  sink_ready_pct[EgrLostOm][EgrLostPort] = 0;
  wait_slots(4);
  crd_read48(EgrLostOm, RegEcsGrants + 12'(32 * EgrLostPort), grants_before);
  arrived = crd_port_arrived(EgrLostOm, EgrLostPort);
  for (int k = 0; k < 2 * cap; k++)
    void'(sb_offer(EgrLostLater, k % NumChans, EgrLostOm, EgrLostPort, k % NumCls,
                   $urandom_range(PayloadBytes, 1)));
  wait_slots(LostFillSlots);
  arrived = crd_port_arrived(EgrLostOm, EgrLostPort) - arrived;
  crd_read48(EgrLostOm, RegEcsGrants + 12'(32 * EgrLostPort), grants_after);
  $display("  core %0d port %0d stalled %s: %0d cells granted and %0d arrived, cap %0d, %0d held as allowances",
           EgrLostOm, EgrLostPort, when, grants_after - grants_before, arrived, cap,
           NumCores * lost_allow_sum());
  check_range(grants_after - grants_before, room, room + 4, $sformatf(
              "core %0d port %0d: ECS_GRANTS of the stalled port %s", EgrLostOm, EgrLostPort,
              when));
  check_range(arrived, cap - held, cap - held + 4, $sformatf(
              "core %0d port %0d: cells reaching the stalled port %s", EgrLostOm, EgrLostPort,
              when));
  sink_ready_pct[EgrLostOm][EgrLostPort] = 100;
endtask

// Reports of VOQ 5.1.2 that OM 5 heard from core 2 since a count was taken
function automatic longint lost_reports();
  return fe_report_fwd[EgrLostSrc][EgrLostOm][EgrLostPort*NumCls+EgrLostCls];
endfunction

// ============================================================================
// Lost tail under the standing allowance
// ============================================================================

// As crd_lost_tail, with CRD_ALLOW left at its reset value. The 32 flows of
// port 1 hold 8 sum(A) cells as allowances, so the cap is set 64 above
// that, and the 64 lost cells take all the room left. After the skip, port 1
// holds tready low while core 6 offers one-cell packets of every class. The
// 28 flows of the other cores keep their allowances in flight, so the port
// must store the cap less those, and up to four cells more that its master
// has read, as in lost_fill_cap.
task automatic test_crd_lost_tail_allow();
  int          cap;
  int          held;
  longint      value;
  longint      grants_before;
  longint      grants_after;
  longint      arrived;
  int unsigned later;
  held = (NumCores - 1) * lost_allow_sum();
  cap  = NumCores * lost_allow_sum() + LostRoom;
  set_sinks(100, 100);
  apb_write_all(RegEgrPortCap, 32'(cap));
  commit_all();
  first_slot = slot_i;

  // Lost tail
  egr_lose_cells(EgrLostSrc, EgrLostOm, EgrLostPort, EgrLostCls, EgrLostCells, LostDropSlots);

  // Skip, then a packet of another source
  void'(sb_offer(EgrLostSrc, 0, EgrLostOm, EgrLostOther, EgrLostCls, 100));
  wait_slots(300);
  crd_read48(EgrLostOm, rsq_addr(EgrLostSrc, RsqLost), value);
  check_eq(value, EgrLostCells, $sformatf("core %0d source %0d: RSQ_LOST after the lost tail",
                                          EgrLostOm, EgrLostSrc));
  crd_read48(EgrLostOm, RegEcsGrants + 12'(32 * EgrLostPort), grants_before);
  later = sb_offer(EgrLostLater, 0, EgrLostOm, EgrLostPort, EgrLostCls, 1000);
  egr_wait_delivered(later, LostLoanSlots);
  crd_read48(EgrLostOm, RegEcsGrants + 12'(32 * EgrLostPort), grants_after);
  $display("  core %0d port %0d: cap %0d, allowances %0d, %0d cells granted after the skip",
           EgrLostOm, EgrLostPort, cap, NumCores * lost_allow_sum(),
           grants_after - grants_before);
  check(!pkts.exists(later), $sformatf(
        "packet %0d of core %0d for port %0d not delivered after the lost tail of flow %0d.%0d.%0d",
        later, EgrLostLater, EgrLostPort, EgrLostSrc, EgrLostPort, EgrLostCls));

  // Stalled port filled by core 6
  sink_ready_pct[EgrLostOm][EgrLostPort] = 0;
  wait_slots(4);
  arrived = crd_port_arrived(EgrLostOm, EgrLostPort);
  for (int k = 0; k < 2 * cap; k++)
    void'(sb_offer(EgrLostLater, k % NumChans, EgrLostOm, EgrLostPort, k % NumCls,
                   $urandom_range(PayloadBytes, 1)));
  wait_slots(LostFillSlots);
  arrived = crd_port_arrived(EgrLostOm, EgrLostPort) - arrived;
  $display("  core %0d port %0d: %0d cells reached the stalled port, cap %0d, %0d held as allowances of other cores",
           EgrLostOm, EgrLostPort, arrived, cap, held);
  check_range(arrived, cap - held, cap - held + 4, $sformatf(
              "core %0d port %0d: cells reaching the stalled port after 64 lost cells were skipped",
              EgrLostOm, EgrLostPort));

  sink_ready_pct[EgrLostOm][EgrLostPort] = 100;
  drain(4_000, 500);
  crd_expect_built();
  finish_checks(1);
endtask

// ============================================================================
// Exactly 64 lost cells under the standing allowance
// ============================================================================

// As crd_lost_64 with CRD_ALLOW at its reset value and EGR_PORT_CAP 64 above
// the allowances of the port's 32 flows. The flow's next cell shows no
// flow_seq gap and the source never settles while its allowances stand, so
// only the sequence reports of VOQ 5.1.2 that follow the skip can take the
// 64 cells off port 1.
task automatic test_crd_lost_64_allow();
  int          cap;
  longint      value;
  longint      reports;
  int unsigned again;
  cap = NumCores * lost_allow_sum() + LostRoom;
  set_sinks(100, 100);
  apb_write_all(RegEgrPortCap, 32'(cap));
  commit_all();
  first_slot = slot_i;

  // Loss, then the flow sends again
  egr_lose_cells(EgrLostSrc, EgrLostOm, EgrLostPort, EgrLostCls, EgrLostCells, LostDropSlots);
  again = sb_offer(EgrLostSrc, 0, EgrLostOm, EgrLostPort, EgrLostCls, 200);
  egr_wait_delivered(again, LostLoanSlots);
  check(!pkts.exists(again), $sformatf(
        "packet %0d of flow %0d.%0d.%0d not delivered after the loss of 64 cells", again,
        EgrLostSrc, EgrLostPort, EgrLostCls));
  reports = lost_reports();
  wait_slots(LostReportSlots);
  crd_read48(EgrLostOm, rsq_addr(EgrLostSrc, RsqLost), value);
  check_eq(value, EgrLostCells, $sformatf("core %0d source %0d: RSQ_LOST after the loss",
                                          EgrLostOm, EgrLostSrc));
  $display("  core %0d: %0d reports of VOQ %0d.%0d.%0d from core %0d heard in the %0d slots after the skip",
           EgrLostOm, lost_reports() - reports, EgrLostOm, EgrLostPort, EgrLostCls, EgrLostSrc,
           LostReportSlots);
  if (rep_on)
    check(lost_reports() > reports, $sformatf(
          "core %0d: no report of VOQ %0d.%0d.%0d from core %0d heard after the skip", EgrLostOm,
          EgrLostOm, EgrLostPort, EgrLostCls, EgrLostSrc));

  lost_fill_cap(cap, "after the loss of 64 cells");
  drain(4_000, 500);
  crd_expect_built();
  finish_checks(1);
endtask

// ============================================================================
// Lost tail of a busy pair
// ============================================================================

// Core 2 first queues five 4,800-byte packets of class 3 on each channel,
// for ports 0 and 2 to 7 of OM 5, so that its static link to OM 5 sends DATA
// in nearly every slot and carries no report. The 64 one-cell packets of
// flow 2.1.2 queue behind them, go first on the link by their class, and are
// dropped whole, and the resequencer skips them behind the busy cells. Once
// the busy flows drain, the pair sends IDLE cells, whose reports of VOQ
// 5.1.2 must release the 64 cells, so that port 1 takes its cap again as in
// crd_lost_64_allow.
task automatic test_crd_lost_busy_pair();
  int     cap;
  int     link;
  int     sent;
  int     port;
  longint data_before;
  longint value;
  longint reports;
  cap  = NumCores * lost_allow_sum() + LostRoom;
  link = (EgrLostOm - EgrLostSrc + NumCores) % NumCores;
  set_sinks(100, 100);
  apb_write_all(RegEgrPortCap, 32'(cap));
  commit_all();
  first_slot = slot_i;

  // Busy flows, then the lost tail behind them
  for (int n = 0; n < LostBusyPkts; n++) begin
    for (int ch = 0; ch < NumChans; ch++) begin
      port = (ch + n) % LostBusyPorts;
      if (port >= EgrLostPort) port++;
      void'(sb_offer(EgrLostSrc, ch, EgrLostOm, port, LostBusyCls, LostBusyBytes));
    end
  end
  egr_lose_cells(EgrLostSrc, EgrLostOm, EgrLostPort, EgrLostCls, EgrLostCells, LostDropSlots);

  // The pair stays busy past the skip
  data_before = tx_data_cnt[EgrLostSrc][link];
  reports     = lost_reports();
  wait_slots(LostBusySlots);
  sent = int'(tx_data_cnt[EgrLostSrc][link] - data_before);
  crd_read48(EgrLostOm, rsq_addr(EgrLostSrc, RsqLost), value);
  $display("  core %0d link %0d: %0d DATA cells in the %0d slots after the drop, %0d reports of VOQ %0d.%0d.%0d heard",
           EgrLostSrc, link, sent, LostBusySlots, lost_reports() - reports, EgrLostOm,
           EgrLostPort, EgrLostCls);
  check(sent * 100 >= LostBusySlots * LostBusyPct, $sformatf(
        "core %0d link %0d: %0d DATA cells in the %0d slots after the lost tail, the pair must stay busy",
        EgrLostSrc, link, sent, LostBusySlots));
  check_eq(value, EgrLostCells, $sformatf(
           "core %0d source %0d: RSQ_LOST while the pair is busy", EgrLostOm, EgrLostSrc));

  // Idle pair
  drain(8_000, 1_000);
  reports = lost_reports();
  wait_slots(LostReportSlots);
  $display("  core %0d: %0d reports of VOQ %0d.%0d.%0d from core %0d heard in %0d slots of the idle pair",
           EgrLostOm, lost_reports() - reports, EgrLostOm, EgrLostPort, EgrLostCls, EgrLostSrc,
           LostReportSlots);
  if (rep_on)
    check(lost_reports() > reports, $sformatf(
          "core %0d: no report of VOQ %0d.%0d.%0d from core %0d heard on the idle pair",
          EgrLostOm, EgrLostOm, EgrLostPort, EgrLostCls, EgrLostSrc));

  lost_fill_cap(cap, "after the lost tail of the busy pair");
  drain(4_000, 500);
  crd_expect_built();
  finish_checks(1);
endtask

// ============================================================================
// Lost cells of a loan owner
// ============================================================================

// Port 1 of OM 5 holds tready low, with its grant rate at a quarter of line
// rate so that 40-cell packets of flows 2.1.2 and 6.1.1 both open before
// they are granted in full. A cap just above the allowances then stops the
// ordinary grants of port 1, and flow 2.1.2 takes the loan, as the lower
// index. Every cell of it from then on is lost. A cell of core 2 for port 4
// lets the resequencer skip them, and the packet of core 6 must then
// complete on loans while the port is still stalled.
task automatic test_crd_lost_owner();
  int          om;
  int          owner_flow;
  int          other_flow;
  int          cells;
  int          owner_lost;
  int          n;
  longint      value;
  longint      owner_lent;
  int unsigned trigger;
  om         = EgrLostOm;
  owner_flow = crd_index(EgrLostSrc, EgrLostPort, EgrLostCls);
  other_flow = crd_index(EgrLostLater, EgrLostPort, LostOtherCls);
  cells      = cells_of(MaxPktBytes);
  set_sinks(100, 100);
  apb_write(om, RegEgrRate + 12'(4 * EgrLostPort), 32'(LostOwnerRate));
  commit_all();
  first_slot = slot_i;

  // Both packets open
  sink_ready_pct[om][EgrLostPort] = 0;
  void'(sb_offer(EgrLostSrc, 0, om, EgrLostPort, EgrLostCls, MaxPktBytes));
  void'(sb_offer(EgrLostLater, 0, om, EgrLostPort, LostOtherCls, MaxPktBytes));
  for (n = 0; n < LostOpenSlots; n++) begin
    if (om_arrived[om][owner_flow] > 0 && om_arrived[om][other_flow] > 0) break;
    next_slot();
  end
  check(om_arrived[om][owner_flow] > 0 && om_arrived[om][other_flow] > 0, $sformatf(
        "core %0d port %0d: first cells of flows %0d.%0d.%0d and %0d.%0d.%0d not arrived after %0d slots",
        om, EgrLostPort, EgrLostSrc, EgrLostPort, EgrLostCls, EgrLostLater, EgrLostPort,
        LostOtherCls, LostOpenSlots));

  // Port 1 at its cap, the owner's cells lost from here on
  apb_write(om, RegEgrPortCap, 32'(NumCores * lost_allow_sum() + 1));
  commit_all();
  owner_lost                        = cells - int'(om_arrived[om][owner_flow]);
  fe_flow_drop_port[EgrLostSrc][om] = EgrLostPort;
  fe_flow_drop_cls[EgrLostSrc][om]  = EgrLostCls;
  fe_flow_drop[EgrLostSrc][om]      = owner_lost;
  $display("  core %0d port %0d: cap applied with %0d and %0d cells arrived, %0d cells of flow %0d.%0d.%0d to be lost",
           om, EgrLostPort, om_arrived[om][owner_flow], om_arrived[om][other_flow], owner_lost,
           EgrLostSrc, EgrLostPort, EgrLostCls);
  egr_wait_dropped(EgrLostSrc, om, LostDropSlots);
  owner_lent = om_lent[om][owner_flow];
  check(owner_lent > 0, $sformatf("core %0d port %0d: no grant lent to flow %0d.%0d.%0d at the cap",
                                  om, EgrLostPort, EgrLostSrc, EgrLostPort, EgrLostCls));
  check_eq(om_lent[om][other_flow], 0, $sformatf(
           "core %0d port %0d: grants lent to flow %0d.%0d.%0d while the owner's cells were lost",
           om, EgrLostPort, EgrLostLater, EgrLostPort, LostOtherCls));

  // Skip, then the other packet completes on loans
  trigger = sb_offer(EgrLostSrc, 0, om, EgrLostOther, EgrLostCls, 100);
  for (n = 0; n < LostLoanSlots && om_arrived[om][other_flow] < cells; n++) next_slot();
  egr_wait_delivered(trigger, 200);
  crd_read48(om, rsq_addr(EgrLostSrc, RsqLost), value);
  check_eq(value, owner_lost, $sformatf("core %0d source %0d: RSQ_LOST after the owner's lost cells",
                                        om, EgrLostSrc));
  check(!pkts.exists(trigger), $sformatf(
        "packet %0d of core %0d for port %0d not delivered", trigger, EgrLostSrc, EgrLostOther));
  $display("  core %0d port %0d: %0d grants lent to flow %0d.%0d.%0d, %0d to flow %0d.%0d.%0d, which has %0d of %0d cells after %0d slots",
           om, EgrLostPort, owner_lent, EgrLostSrc, EgrLostPort, EgrLostCls,
           om_lent[om][other_flow], EgrLostLater, EgrLostPort, LostOtherCls,
           om_arrived[om][other_flow], cells, n);
  check_eq(om_arrived[om][other_flow], cells, $sformatf(
           "core %0d port %0d: cells of the open packet of flow %0d.%0d.%0d arrived at the stalled port within %0d slots of the skip",
           om, EgrLostPort, EgrLostLater, EgrLostPort, LostOtherCls, LostLoanSlots));

  // Release
  apb_write(om, RegEgrPortCap, 32'(EbufCells / 4));
  apb_write(om, RegEgrRate + 12'(4 * EgrLostPort), 32'd2083);
  commit_all();
  sink_ready_pct[om][EgrLostPort] = 100;
  drain(6_000, 1_500);
  crd_expect_built();
  finish_checks(1);
endtask

// ============================================================================
// CRC burst at a stalled port
// ============================================================================

// The seven other cores offer packets of 1 to 2,400 bytes and random class
// for port 6 of OM 3, which holds tready low for 600 slots. In slot 80 of
// the stall the next three DATA cells on each RX link of OM 3 are
// corrupted, three being one below DOWN_CRC. Offers go on for 300 slots
// after the release, so that every hole is skipped, and 16 packets offered
// after the drain must all be delivered.
task automatic test_crd_lost_crc();
  int          left;
  int          missing;
  longint      grants_before;
  longint      grants_after;
  int unsigned ids          [LostCrcLater];
  set_sinks(100, 100);
  commit_all();
  first_slot = slot_i;

  // Stall with a CRC burst
  sink_ready_pct[LostCrcOm][LostCrcPort] = 0;
  for (int n = 0; n < LostCrcStall; n++) begin
    next_slot();
    if (n == LostCrcBurstAt) begin
      for (int r = 1; r < NumLinks; r++) begin
        fe_corrupt_sel[r][LostCrcOm]  = HitAny;
        fe_corrupt_data[r][LostCrcOm] = LostCrcBurst;
      end
    end
    lost_crc_offer(LostCrcPct);
  end

  // Release
  sink_ready_pct[LostCrcOm][LostCrcPort] = 100;
  for (int n = 0; n < LostCrcAfter; n++) begin
    next_slot();
    lost_crc_offer(LostCrcPct);
  end
  left = 0;
  for (int r = 1; r < NumLinks; r++) left += fe_corrupt_data[r][LostCrcOm];
  check_eq(left, 0, $sformatf("fabric: corruptions toward core %0d still to make", LostCrcOm));
  left = 0;
  for (int r = 0; r < NumLinks; r++) left += fe_down_events[r][LostCrcOm];
  check_eq(left, 0, $sformatf("fabric: RX links of core %0d seen down", LostCrcOm));
  drain(8_000, 1_500);

  // The port keeps granting
  crd_read48(LostCrcOm, RegEcsGrants + 12'(32 * LostCrcPort), grants_before);
  for (int k = 0; k < LostCrcLater; k++)
    ids[k] = sb_offer((LostCrcOm + 1 + k % (NumCores - 1)) % NumCores, k % NumChans, LostCrcOm,
                      LostCrcPort, k % NumCls, $urandom_range(LostCrcMaxBytes, 1));
  missing = 0;
  for (int k = 0; k < LostCrcLater; k++) begin
    egr_wait_delivered(ids[k], LostLoanSlots);
    if (pkts.exists(ids[k])) missing++;
  end
  crd_read48(LostCrcOm, RegEcsGrants + 12'(32 * LostCrcPort), grants_after);
  $display("  core %0d port %0d: %0d cells granted and %0d of %0d packets undelivered after the drain",
           LostCrcOm, LostCrcPort, grants_after - grants_before, missing, LostCrcLater);
  check_eq(missing, 0, $sformatf("core %0d port %0d: packets offered after the CRC burst not delivered",
                                 LostCrcOm, LostCrcPort));
  check(grants_after > grants_before, $sformatf(
        "core %0d port %0d: no grant after the CRC burst", LostCrcOm, LostCrcPort));
  drain(2_000, 500);
  crd_expect_built();
  finish_checks(1);
endtask

// ============================================================================
// Lost cells at the end of a source's DATA stream
// ============================================================================

// The tests without a standing allowance apply CRD_ALLOW 0 at the first slot
// start, as egr_early does, so that no grant of the reset allowance stays
// charged to port 1.
task automatic lost_early(string name);
  if (name != "crd_lost_end" && name != "crd_lost_end_first" && name != "crd_lost_end_restart" &&
      name != "crd_lost_end_open")
    return;
  crd_set_allow(0);
  apb_write_all(RegCommit, 32'h0);
endtask

// The 512-cell build resets every A(c) to 0, and a sum of A(c) above 2
// leaves its pool unsound, so its allowance variant gives class 2 alone an
// allowance of 2.
task automatic lost_end_allow();
  if (EbufCells >= 2048) return;
  apb_write_all(RegCrdAllow, 32'(LostEndSmallAllow) << (8 * EgrLostCls));
  crd_allow[EgrLostCls] = LostEndSmallAllow;
  if (LostEndSmallAllow > crd_allow_max[EgrLostCls]) crd_allow_max[EgrLostCls] = LostEndSmallAllow;
endtask

// Reports of any VOQ that OM 5 heard from core 2 on its static path
function automatic longint lost_end_reports();
  longint total;
  total = 0;
  for (int e = 0; e < FlowsPerPair; e++) total += fe_report_fwd[EgrLostSrc][EgrLostOm][e];
  return total;
endfunction

// Free cells less the reservations that the standing allowances of all 256
// idle flows toward one core hold
function automatic int lost_end_idle_free();
  return EbufCells - NumCores * NumChans * lost_allow_sum();
endfunction

// Core 2 first delivers one packet to port 4 of OM 5, so that OM 5 takes
// its reports again after the restart of the chassis reset. It then sends
// single-cell packets of flow 2.1.2 to OM 5 and the fabric drops every one.
// They are its last DATA cells toward core 5, so its static link then
// carries IDLE cells with their reports only. Port 1 has its cap at the
// allowances of its 32 flows plus the lost cells, so its ordinary grants
// fit again only once they are released, and until then the packet of core
// 6 can complete only on the loan of the held-back packet. The lost cells are 64, or on
// the 512-cell build with an allowance the 48 that its pool leaves beside
// the allowances of port 1. The skip must come LOSS_TIMEOUT slot starts
// after the first report, and the bound adds 10 slots: the IDLE cell of the
// next slot and its four beats, the RX pipeline up to the resequencer, the
// skip in phase 2 and its count five cycles later, and the counter read.
// Core 6 then offers a packet of one cell more than its allowance for port
// 1, which needs a new grant, and the port must grant it without a loan.
// The fabric drops the last cells of the stream of core 2 toward core 5.
// Watches for the first report after them and for RSQ_LOST reaching their
// count, over bound slots, and returns the report slot (-1 if none) and the
// last RSQ_LOST read.
task automatic lost_end_watch(int cells, int bound, string what, output int report_slot,
                              output longint value);
  int     drop_slot;
  int     lost_slot;
  longint reports;
  egr_lose_cells(EgrLostSrc, EgrLostOm, EgrLostPort, EgrLostCls, cells, LostDropSlots);
  drop_slot   = slot_i;
  reports     = lost_end_reports();
  report_slot = -1;
  lost_slot   = -1;
  value       = 0;
  while (slot_i - drop_slot < bound) begin
    next_slot();
    if (report_slot < 0 && lost_end_reports() > reports) report_slot = slot_i;
    crd_read48(EgrLostOm, rsq_addr(EgrLostSrc, RsqLost), value);
    if (lost_slot < 0 && value == cells) lost_slot = slot_i;
  end
  $display("  core %0d source %0d: %0d cells%s lost, last one in slot %0d, first report after it in slot %0d, RSQ_LOST %0d in slot %0d",
           EgrLostOm, EgrLostSrc, cells, what, drop_slot, report_slot, value, lost_slot);
endtask

task automatic test_crd_lost_end(bit allow);
  int          share;
  int          pool;
  int          cells;
  int          cap;
  int          bound;
  int          report_slot;
  longint      value;
  longint      grants_before;
  longint      grants_after;
  longint      lent_before;
  longint      lent_after;
  logic [31:0] free;
  int unsigned first;
  int unsigned later;
  share = (EbufCells / 8 - 48 < 64) ? EbufCells / 8 - 48 : 64;
  pool  = EbufCells - 8 * (share + 40);
  set_sinks(100, 100);
  if (allow) lost_end_allow();
  cells = share + pool - 16 - NumCores * lost_allow_sum();
  if (cells > EgrLostCells) cells = EgrLostCells;
  cap   = NumCores * lost_allow_sum() + cells;
  bound = LostEndTimeout + LostEndSlack;
  apb_write_all(RegEgrPortCap, 32'(cap));
  apb_write(EgrLostOm, RegLossTimeout, 32'(LostEndTimeout));
  commit_all();
  first_slot = slot_i;

  // One cell of core 2 accepted
  first = sb_offer(EgrLostSrc, 0, EgrLostOm, EgrLostOther, EgrLostCls, 100);
  egr_wait_delivered(first, LostEndSlots);
  check(!pkts.exists(first), $sformatf("packet %0d of core %0d for port %0d not delivered", first,
                                       EgrLostSrc, EgrLostOther));
  wait_slots(LostReportSlots);

  // Egress space at rest
  apb_read(EgrLostOm, RegCrdFree, free);
  check_eq(free[12:0], lost_end_idle_free(), $sformatf(
           "core %0d: CRD_FREE at rest before the loss", EgrLostOm));

  // Lost cells end the stream of core 2 toward core 5
  lost_end_watch(cells, bound, "", report_slot, value);
  if (rep_on)
    check(report_slot >= 0, $sformatf(
          "core %0d: no report from core %0d heard in the %0d slots after its last DATA cell",
          EgrLostOm, EgrLostSrc, bound));
  check_eq(value, cells, $sformatf(
           "core %0d source %0d: RSQ_LOST %0d slots after the last lost cell", EgrLostOm,
           EgrLostSrc, bound));

  // Reservations and charge released
  wait_slots(4);
  apb_read(EgrLostOm, RegCrdFree, free);
  check_eq(free[12:0], lost_end_idle_free(), $sformatf(
           "core %0d: CRD_FREE %0d slots after the last lost cell", EgrLostOm, bound + 4));
  crd_read48(EgrLostOm, RegEcsGrants + 12'(32 * EgrLostPort), grants_before);
  crd_read48(EgrLostOm, RegEcsLent + 12'(32 * EgrLostPort), lent_before);
  later = sb_offer(EgrLostLater, 0, EgrLostOm, EgrLostPort, EgrLostCls,
                   crd_allow[EgrLostCls] * PayloadBytes + 100);
  egr_wait_delivered(later, LostEndSlots);
  crd_read48(EgrLostOm, RegEcsGrants + 12'(32 * EgrLostPort), grants_after);
  crd_read48(EgrLostOm, RegEcsLent + 12'(32 * EgrLostPort), lent_after);
  $display("  core %0d port %0d: cap %0d, allowances %0d, %0d cells granted after the loss, %0d of them lent",
           EgrLostOm, EgrLostPort, cap, NumCores * lost_allow_sum(), grants_after - grants_before,
           lent_after - lent_before);
  check(grants_after - lent_after > grants_before - lent_before, $sformatf(
        "core %0d port %0d: no ordinary grant after the cells lost at the end of the stream of core %0d",
        EgrLostOm, EgrLostPort, EgrLostSrc));
  check_eq(lent_after - lent_before, 0, $sformatf(
           "core %0d port %0d: grants lent after the cells lost at the end of the stream of core %0d",
           EgrLostOm, EgrLostPort, EgrLostSrc));
  check(!pkts.exists(later), $sformatf(
        "packet %0d of core %0d for port %0d not delivered within %0d slots after the cells lost at the end of the stream of core %0d",
        later, EgrLostLater, EgrLostPort, LostEndSlots, EgrLostSrc));

  // Port at rest again
  egr_check_rest(EgrLostOm, EgrLostPort, "after the cells lost at the end of a stream");
  apb_read(EgrLostOm, RegCrdFree, free);
  check_eq(free[12:0], lost_end_idle_free(), $sformatf(
           "core %0d: CRD_FREE at rest after the packet of core %0d", EgrLostOm, EgrLostLater));
  drain(4_000, 500);
  crd_expect_built();
  finish_checks(1);
endtask

// ============================================================================
// Lost first stream and lost packet tails at a stream end
// ============================================================================

// Hot reset of one core in an idle chassis. CRD_ALLOW 0 is held over the
// release and applied at its first slot, before its own quiet period lets
// it grant the reset allowance to any flow. Returns once the quiet periods
// of the core and of its peers toward it are over.
task automatic lost_end_reset(int victim);
  apb_cmd_t cmd;
  apb_res_t res;
  @(negedge clk_i);
  core_rst_no[victim] = 1'b0;
  sb_core_reset(victim);
  fabric_tally_clear(victim);
  apb_cmd_q[victim].delete();
  wait_slots(4);

  cmd.write = 1;
  cmd.addr  = RegCrdAllow;
  cmd.data  = '0;
  apb_cmd_q[victim].push_back(cmd);
  cmd.addr = RegCommit;
  apb_cmd_q[victim].push_back(cmd);
  release_at_safe_cycle(8'(1 << victim));
  for (int k = 0; k < 2; k++) begin
    apb_wait(victim, res);
    check(!res.slverr, $sformatf("core %0d: write held through reset", victim));
  end
  while (slot_i < sync_base[victim] + StartQuietSlots) next_slot();
endtask

// Drops the rest of a packet of the given flow toward port 1 of OM 5 once
// keep of its cells have reached the egress buffer. The check runs in
// every cycle, because the next cell of the flow on its static link is a
// slot behind.
task automatic lost_tail_arm(int src, int cls, longint base, int keep, int total, int limit_slots);
  int flow;
  flow = crd_index(src, EgrLostPort, cls);
  for (int n = 0; n < limit_slots * CyclesPerSlot; n++) begin
    if (om_arrived[EgrLostOm][flow] >= base + keep) break;
    @(posedge clk_i);
  end
  if (om_arrived[EgrLostOm][flow] < base + keep) return;
  lost_tail_cut[src]                = int'(base + total - om_arrived[EgrLostOm][flow]);
  lost_tail_slot[src]               = slot_i;
  fe_flow_drop_port[src][EgrLostOm] = EgrLostPort;
  fe_flow_drop_cls[src][EgrLostOm]  = cls;
  fe_flow_drop[src][EgrLostOm]      = lost_tail_cut[src];
endtask

// Core 2 sends OM 5 no DATA cell after the chassis starts, or after its own
// reset in the running chassis, before 64 single-cell packets of flow
// 2.1.2, which the fabric drops whole and which are its last DATA cells
// toward OM 5. Its static link then carries IDLE cells with their reports.
// In the restart case core 2 first has one packet delivered, which must not
// count after its reset. The skip, the release of the reservations and of
// the charge of port 1 (cap 64), and the ordinary grant of a one-cell
// packet of core 6 are checked as in crd_lost_end. A later packet of core
// 2 for port 4 then lets the resequencer skip whatever is still missing, so
// that the end-of-test accounting runs on a drained chassis.
task automatic test_crd_lost_end_first(bit restart);
  int          bound;
  int          report_slot;
  longint      value;
  longint      grants_before;
  longint      grants_after;
  longint      lent_before;
  longint      lent_after;
  logic [31:0] free;
  int unsigned first;
  int unsigned later;
  int unsigned again;
  string       stream;
  bound  = LostEndTimeout + LostEndSlack;
  stream = restart ? "after its reset" : "after the chassis reset";
  if (restart) rst_lone_begin(EgrLostSrc);
  set_sinks(100, 100);
  apb_write_all(RegEgrPortCap, 32'(EgrLostCap));
  apb_write(EgrLostOm, RegLossTimeout, 32'(LostEndTimeout));
  commit_all();
  first_slot = slot_i;

  // One packet of core 2, then its reset
  if (restart) begin
    first = sb_offer(EgrLostSrc, 0, EgrLostOm, EgrLostOther, EgrLostCls, 100);
    egr_wait_delivered(first, LostEndSlots);
    check(!pkts.exists(first), $sformatf("packet %0d of core %0d for port %0d not delivered",
                                         first, EgrLostSrc, EgrLostOther));
    lost_end_reset(EgrLostSrc);
    $display("  core %0d reset, synchronised in slot %0d, quiet periods over in slot %0d",
             EgrLostSrc, sync_base[EgrLostSrc], slot_i);
  end

  // Egress space at rest
  apb_read(EgrLostOm, RegCrdFree, free);
  check_eq(free[12:0], lost_end_idle_free(), $sformatf(
           "core %0d: CRD_FREE at rest before the loss", EgrLostOm));

  // Every cell of the stream lost
  lost_end_watch(EgrLostCells, bound, $sformatf(" of its first DATA stream %s", stream),
                 report_slot, value);
  if (rep_on)
    check(report_slot >= 0, $sformatf(
          "core %0d: no report from core %0d heard in the %0d slots after its last DATA cell",
          EgrLostOm, EgrLostSrc, bound));
  check_eq(value, EgrLostCells, $sformatf(
           "core %0d source %0d: RSQ_LOST %0d slots after the last lost cell of its first DATA stream %s",
           EgrLostOm, EgrLostSrc, bound, stream));

  // Reservations and charge released
  wait_slots(4);
  apb_read(EgrLostOm, RegCrdFree, free);
  check_eq(free[12:0], lost_end_idle_free(), $sformatf(
           "core %0d: CRD_FREE %0d slots after the last lost cell of the first DATA stream of core %0d %s",
           EgrLostOm, bound + 4, EgrLostSrc, stream));
  crd_read48(EgrLostOm, RegEcsGrants + 12'(32 * EgrLostPort), grants_before);
  crd_read48(EgrLostOm, RegEcsLent + 12'(32 * EgrLostPort), lent_before);
  later = sb_offer(EgrLostLater, 0, EgrLostOm, EgrLostPort, EgrLostCls, 100);
  egr_wait_delivered(later, LostEndSlots);
  crd_read48(EgrLostOm, RegEcsGrants + 12'(32 * EgrLostPort), grants_after);
  crd_read48(EgrLostOm, RegEcsLent + 12'(32 * EgrLostPort), lent_after);
  $display("  core %0d port %0d: cap %0d, %0d cells granted after the loss, %0d of them lent",
           EgrLostOm, EgrLostPort, EgrLostCap, grants_after - grants_before,
           lent_after - lent_before);
  check(grants_after - lent_after > grants_before - lent_before, $sformatf(
        "core %0d port %0d: no ordinary grant after the loss of the first DATA stream of core %0d %s",
        EgrLostOm, EgrLostPort, EgrLostSrc, stream));
  check_eq(lent_after - lent_before, 0, $sformatf(
           "core %0d port %0d: grants lent after the loss of the first DATA stream of core %0d %s",
           EgrLostOm, EgrLostPort, EgrLostSrc, stream));
  check(!pkts.exists(later), $sformatf(
        "packet %0d of core %0d for port %0d not delivered within %0d slots after the loss of the first DATA stream of core %0d %s",
        later, EgrLostLater, EgrLostPort, LostEndSlots, EgrLostSrc, stream));

  // A later cell of core 2 ends the wait
  again = sb_offer(EgrLostSrc, 0, EgrLostOm, EgrLostOther, EgrLostCls, 100);
  egr_wait_delivered(again, LostEndSlots);
  egr_wait_delivered(later, LostEndSlots);
  crd_read48(EgrLostOm, rsq_addr(EgrLostSrc, RsqLost), value);
  $display("  core %0d source %0d: RSQ_LOST %0d after a later packet of core %0d, slot %0d",
           EgrLostOm, EgrLostSrc, value, EgrLostSrc, slot_i);
  check(!pkts.exists(again), $sformatf("packet %0d of core %0d for port %0d not delivered",
                                       again, EgrLostSrc, EgrLostOther));
  check(!pkts.exists(later), $sformatf(
        "packet %0d of core %0d for port %0d not delivered after a later packet of core %0d",
        later, EgrLostLater, EgrLostPort, EgrLostSrc));

  // Port at rest again
  egr_check_rest(EgrLostOm, EgrLostPort, "after the loss of a whole first stream");
  apb_read(EgrLostOm, RegCrdFree, free);
  check_eq(free[12:0], lost_end_idle_free(), $sformatf(
           "core %0d: CRD_FREE at rest at the end", EgrLostOm));
  drain(4_000, 500);
  crd_expect_built();
  if (restart) rst_final();
  else finish_checks(1);
endtask

// Cores 2 and 6 each send one 40-cell packet for port 1 of OM 5, flows
// 2.1.2 and 6.1.1, under a cap of 64 cells, so that one of the packets
// completes on loans. The fabric drops the eop cell of the packet of core 2
// and the last three cells of that of core 6, and neither core sends OM 5
// anything more, so their static links carry IDLE cells with their
// reports. Each tail must be skipped within LOSS_TIMEOUT + 10 slots of its
// last cell, as in crd_lost_end. Each open packet must then be dropped by
// the reassembly timeout, no earlier than REASM_TIMEOUT - 64 slots after
// the last stored cell of the first and no later than REASM_TIMEOUT + 64
// slots after the second skip, with 10 slots for the counter reads. Port 1
// then holds nothing, so CRD_FREE must read N again within 64 slots, which
// leaves reassembly time to free the stored cells, and a packet of 1 to 5
// cells of core 3 must be granted. Later packets of both cores for port 4 then
// start the timeout in any case, so that the end-of-test accounting runs
// on a drained chassis.
task automatic test_crd_lost_end_open();
  int          cells;
  int          limit;
  int          deadline;
  int          first_drop;
  int          drop_count;
  int          earliest;
  int          srcs          [2];
  int          classes       [2];
  int          keep          [2];
  int          tail_slot     [2];
  int          skip_slot     [2];
  int          skip_deadline [2];
  longint      seen_lost     [2];
  longint      base          [2];
  longint      timeout_base;
  longint      gap_base;
  longint      value;
  logic [31:0] free;
  int unsigned later;
  int unsigned again           [2];
  cells      = cells_of(MaxPktBytes);
  srcs[0]    = EgrLostSrc;
  srcs[1]    = EgrLostLater;
  classes[0] = EgrLostCls;
  classes[1] = LostOtherCls;
  set_sinks(100, 100);
  apb_write_all(RegEgrPortCap, 32'(EgrLostCap));
  apb_write(EgrLostOm, RegLossTimeout, 32'(LostEndTimeout));
  apb_write(EgrLostOm, RegReasmTimeout, 32'(LostEndReasm));
  commit_all();
  first_slot = slot_i;

  // Egress space at rest
  apb_read(EgrLostOm, RegCrdFree, free);
  check_eq(free[12:0], lost_end_idle_free(), $sformatf(
           "core %0d: CRD_FREE at rest before the packets", EgrLostOm));
  crd_read48(EgrLostOm, ebm_addr(EgrLostPort, EbmDropTimeout), timeout_base);
  crd_read48(EgrLostOm, ebm_addr(EgrLostPort, EbmDropGap), gap_base);

  // Two packets whose tails are lost
  for (int k = 0; k < 2; k++) begin
    base[k]           = om_arrived[EgrLostOm][crd_index(srcs[k], EgrLostPort, classes[k])];
    tail_slot[k]      = -1;
    skip_slot[k]      = -1;
    skip_deadline[k]  = -1;
    seen_lost[k]      = 0;
    lost_tail_cut[srcs[k]]  = 0;
    lost_tail_slot[srcs[k]] = -1;
    void'(sb_offer(srcs[k], 0, EgrLostOm, EgrLostPort, classes[k], MaxPktBytes));
  end
  keep[0] = cells - 1;
  keep[1] = cells - LostEndTailMax;
  fork
    lost_tail_arm(srcs[0], classes[0], base[0], keep[0], cells, LostEndOpenSlots);
    lost_tail_arm(srcs[1], classes[1], base[1], keep[1], cells, LostEndOpenSlots);
  join_none

  // Tails skipped, then the packets dropped
  limit      = slot_i + LostEndOpenSlots;
  deadline   = -1;
  first_drop = -1;
  drop_count = 0;
  while (slot_i < limit && (deadline < 0 || slot_i < deadline) && drop_count < 2) begin
    next_slot();
    for (int k = 0; k < 2; k++) begin
      if (tail_slot[k] < 0 && lost_tail_slot[srcs[k]] >= 0 &&
          fe_flow_drop[srcs[k]][EgrLostOm] == 0) begin
        tail_slot[k]     = slot_i;
        skip_deadline[k] = slot_i + LostEndTimeout + LostEndSlack;
      end
      if (tail_slot[k] >= 0 && skip_slot[k] < 0) begin
        crd_read48(EgrLostOm, rsq_addr(srcs[k], RsqLost), value);
        if (slot_i <= skip_deadline[k]) seen_lost[k] = value;
        if (value == lost_tail_cut[srcs[k]]) skip_slot[k] = slot_i;
      end
    end
    crd_read48(EgrLostOm, ebm_addr(EgrLostPort, EbmDropTimeout), value);
    drop_count = int'(value - timeout_base);
    if (first_drop < 0 && drop_count > 0) first_drop = slot_i;
    // The window runs from the second skip, or from its bound if it is late
    if (deadline < 0) begin
      int last_skip;
      bit ready;
      last_skip = 0;
      ready     = 1;
      for (int k = 0; k < 2; k++) begin
        if (skip_slot[k] >= 0) begin
          if (skip_slot[k] > last_skip) last_skip = skip_slot[k];
        end else if (tail_slot[k] >= 0 && slot_i > skip_deadline[k]) begin
          if (skip_deadline[k] > last_skip) last_skip = skip_deadline[k];
        end else ready = 0;
      end
      if (ready) deadline = last_skip + LostEndReasm + LostEndReasmSpan + LostEndSlack;
    end
  end

  // Skips and drops against their bounds
  for (int k = 0; k < 2; k++) begin
    $display("  core %0d source %0d: %0d cells of flow %0d.%0d.%0d lost, drop armed in slot %0d, last lost cell by slot %0d, RSQ_LOST %0d in slot %0d",
             EgrLostOm, srcs[k], lost_tail_cut[srcs[k]], srcs[k], EgrLostPort, classes[k],
             lost_tail_slot[srcs[k]], tail_slot[k], lost_tail_cut[srcs[k]], skip_slot[k]);
    check(tail_slot[k] >= 0 && lost_tail_cut[srcs[k]] >= 1, $sformatf(
          "fabric: tail of the packet of flow %0d.%0d.%0d not dropped within %0d slots", srcs[k],
          EgrLostPort, classes[k], LostEndOpenSlots));
    if (tail_slot[k] >= 0)
      check_eq(seen_lost[k], lost_tail_cut[srcs[k]], $sformatf(
               "core %0d source %0d: RSQ_LOST %0d slots after the lost tail of its 40-cell packet",
               EgrLostOm, srcs[k], LostEndTimeout + LostEndSlack));
  end
  crd_read48(EgrLostOm, ebm_addr(EgrLostPort, EbmDropGap), value);
  $display("  core %0d port %0d: EBM_DROP_TIMEOUT up by %0d, first in slot %0d, EBM_DROP_GAP up by %0d, slot %0d",
           EgrLostOm, EgrLostPort, drop_count, first_drop, value - gap_base, slot_i);
  if (tail_slot[0] >= 0 && tail_slot[1] >= 0) begin
    check_eq(drop_count, 2, $sformatf(
             "core %0d port %0d: EBM_DROP_TIMEOUT %0d slots after the skip of the second lost tail",
             EgrLostOm, EgrLostPort, LostEndReasm + LostEndReasmSpan + LostEndSlack));
    earliest = (lost_tail_slot[srcs[0]] < lost_tail_slot[srcs[1]]) ? lost_tail_slot[srcs[0]] :
        lost_tail_slot[srcs[1]];
    if (first_drop >= 0)
      check(first_drop >= earliest + LostEndReasm - LostEndReasmSpan, $sformatf(
            "core %0d port %0d: open packet dropped in slot %0d, before REASM_TIMEOUT - %0d slots after the earlier last stored cell of the two packets, in slot %0d",
            EgrLostOm, EgrLostPort, first_drop, LostEndReasmSpan, earliest));
  end

  // Egress space and port 1 after the drops
  for (int n = 0; n < LostEndFreeSlots; n++) begin
    next_slot();
    apb_read(EgrLostOm, RegCrdFree, free);
    if (free[12:0] == lost_end_idle_free()) break;
  end
  check_eq(free[12:0], lost_end_idle_free(), $sformatf(
           "core %0d: CRD_FREE once the open packets of cores %0d and %0d are past their reassembly timeout",
           EgrLostOm, srcs[0], srcs[1]));
  later = sb_offer(LostEndThird, 0, EgrLostOm, EgrLostPort, 0,
                   $urandom_range(LostEndLateMax * PayloadBytes, 1));
  egr_wait_delivered(later, LostEndSlots);
  check(!pkts.exists(later), $sformatf(
        "packet %0d of core %0d for port %0d not delivered within %0d slots after the lost tails of cores %0d and %0d",
        later, LostEndThird, EgrLostPort, LostEndSlots, srcs[0], srcs[1]));

  // Later cells of both cores start the timeout
  for (int k = 0; k < 2; k++)
    again[k] = sb_offer(srcs[k], 0, EgrLostOm, EgrLostOther, classes[k], 100);
  for (int k = 0; k < 2; k++) egr_wait_delivered(again[k], LostEndSlots);
  egr_wait_delivered(later, LostEndSlots);
  crd_read48(EgrLostOm, ebm_addr(EgrLostPort, EbmDropTimeout), value);
  $display("  core %0d port %0d: EBM_DROP_TIMEOUT up by %0d after later packets of cores %0d and %0d, slot %0d",
           EgrLostOm, EgrLostPort, value - timeout_base, srcs[0], srcs[1], slot_i);
  for (int k = 0; k < 2; k++)
    check(!pkts.exists(again[k]), $sformatf("packet %0d of core %0d for port %0d not delivered",
                                            again[k], srcs[k], EgrLostOther));
  check(!pkts.exists(later), $sformatf(
        "packet %0d of core %0d for port %0d not delivered after later packets of cores %0d and %0d",
        later, LostEndThird, EgrLostPort, srcs[0], srcs[1]));

  // Port at rest again
  egr_check_rest(EgrLostOm, EgrLostPort, "after the lost tails of two open packets");
  apb_read(EgrLostOm, RegCrdFree, free);
  check_eq(free[12:0], lost_end_idle_free(), $sformatf(
           "core %0d: CRD_FREE at rest at the end", EgrLostOm));
  drain(4_000, 500);
  crd_expect_built();
  finish_checks(1);
endtask

// ============================================================================
// Selection
// ============================================================================

task automatic lost_select(string name);
  case (name)
    "crd_lost_tail_allow": test_crd_lost_tail_allow();
    "crd_lost_owner":      test_crd_lost_owner();
    "crd_lost_crc":        test_crd_lost_crc();
    "crd_lost_64_allow":   test_crd_lost_64_allow();
    "crd_lost_busy_pair":  test_crd_lost_busy_pair();
    "crd_lost_end", "crd_lost_end_allow": test_crd_lost_end(name == "crd_lost_end_allow");
    "crd_lost_end_first", "crd_lost_end_restart":
    test_crd_lost_end_first(name == "crd_lost_end_restart");
    "crd_lost_end_open":   test_crd_lost_end_open();
    default:               fail($sformatf("no test named %s", name));
  endcase
endtask
