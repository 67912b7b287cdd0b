// ============================================================================
// mqv_tb_report_tests.sv : sequence report of IDLE and SLEEP cells
// ============================================================================

// verilog_format: off
localparam int RptSrc          = 2;
localparam int RptOm           = 5;
localparam int RptLink         = (RptOm - RptSrc + NumCores) % NumCores;
localparam int RptFiller       = 6;
localparam int RptLostPort     = 1;
localparam int RptRoom         = 64;
localparam int RptFillSlots    = 800;
localparam int RptWaitSlots    = 2000;
localparam int RptBusyPort     = 2;
localparam int RptBusyCls      = 0;
localparam int RptBusyCells    = 800;
localparam int RptBusyWindow   = 2;
localparam int RptBusyLostCls  = 3;
localparam int RptBusyLost     = 24;
localparam int RptBusyRoom     = 32;
localparam int RptBusyBound    = 200;
localparam int RptOwnerLost    = 64;
localparam int RptSettleCls    = 0;
localparam int RptSettlePort   = 2;
localparam int RptSettleOther  = 3;
localparam int RptSettleLost   = 8;
localparam int RptSettleCells  = 16;
localparam int RptSettleTrials = 8;
localparam int RptSettleCap    = 64;
localparam int RptFlushOneWay  = 8;
localparam int RptFlushLoss    = 255;
localparam int RptFlushBase    = 40;
localparam int RptFlushCells   = 8;
localparam int RptFlushLost    = 110;
localparam int RptFlushCls     = 2;
localparam int RptFlushOther   = 4;
localparam int RptFlushDown    = 8;
localparam int RptFlushAfter   = 8;
// verilog_format: on

// ============================================================================
// Report snoop
// ============================================================================

// Reports that core 2 sends on its static link toward core 5, read at its TX
// port. rpt_post holds the first report after the newest DATA cell of the
// link, and stays -1 until that report is sent.
int rpt_count = 0;
int rpt_last = -1;
int rpt_post = -1;

always @(posedge clk_i) begin
  mqv_hdr_t hdr;
  if (tb_mqv_chassis.tx_valid[RptSrc][RptLink] && tb_mqv_chassis.tx_sof[RptSrc][RptLink]) begin
    hdr = mqv_hdr_t'(tb_mqv_chassis.tx_data[RptSrc][RptLink][95:0]);
    if (int'(hdr.dst) == RptOm && hdr.ctype == CellData) rpt_post = -1;
    if (int'(hdr.dst) == RptOm && (hdr.ctype == CellIdle || hdr.ctype == CellSleep) && hdr.eop)
    begin
      rpt_count++;
      rpt_last = int'({hdr.port, hdr.cls});
      if (rpt_post < 0) rpt_post = rpt_last;
    end
  end
end

// ============================================================================
// Helpers
// ============================================================================

// Cells that the standing allowances of one source hold at one port
function automatic int rpt_allow_sum();
  int total;
  total = 0;
  for (int c = 0; c < NumCls; c++) total += crd_allow[c];
  return total;
endfunction

// Holds tready of the port low and lets core 6 offer twice the cap in
// single-cell packets of every class. The cells that reach the port show
// its charge U_p: the cap less the cells charged for anything else, plus up
// to four cells that the master has read, three ahead of the stalled beat
// and the cell of that beat (interface section 7.3).
task automatic rpt_fill_check(int om, int port, int cap, int held, string when);
  longint arrived;
  longint grants_before;
  longint grants_after;
  apb_write(om, RegEgrPortCap, 32'(cap));
  commit_all();
  sink_ready_pct[om][port] = 0;
  wait_slots(4);
  arrived = crd_port_arrived(om, port);
  crd_read48(om, RegEcsGrants + 12'(32 * port), grants_before);
  for (int k = 0; k < 2 * cap; k++)
    void'(sb_offer(RptFiller, k % NumChans, om, port, k % NumCls, $urandom_range(PayloadBytes, 1)));
  wait_slots(RptFillSlots);
  arrived = crd_port_arrived(om, port) - arrived;
  crd_read48(om, RegEcsGrants + 12'(32 * port), grants_after);
  $display("  core %0d port %0d %s: %0d cells reached the stalled port, %0d granted, cap %0d, %0d held as allowances",
           om, port, when, arrived, grants_after - grants_before, cap, held);
  check_range(arrived, cap - held, cap - held + 4, $sformatf(
              "core %0d port %0d: cells reaching the stalled port %s", om, port, when));
  sink_ready_pct[om][port] = 100;
endtask

task automatic rpt_wait_all(int om, int port, longint cells, int limit_slots);
  for (int n = 0; n < limit_slots && crd_port_arrived(om, port) < cells; n++) next_slot();
endtask

// ============================================================================
// Restart while the window holds a lost tail
// ============================================================================

// Every link at 8 slots and LOSS_TIMEOUT 255 at core 5. Pair 2 to 5 first
// takes pair_seq past 320, then sends 110 cells of flow 2.1.2, all lost,
// beside 110 present cells of flow 2.4.2, so that the window of source 2
// holds about 220 alternating entries across the pair_seq wrap. RX link 3 of
// core 5 then goes down for 8 slots, and the flush of the window outlasts
// the quiet period. Packets of flow 2.1.2 offered once core 2 has heard
// RESTART must all be delivered, and port 1 of core 5 must then take its
// cap less the allowances of other flows when stalled. The checks of
// interface section 15.5 run at the end.
task automatic test_rpt_restart_flush();
  int          j;
  int          x;
  int          r;
  int          down_at;
  longint      value;
  int unsigned ids      [RptFlushAfter];
  x = RptSrc;
  j = RptOm;
  r = (j - x + NumCores) % NumCores;
  rst_begin();
  rst_refabric(RptFlushOneWay);
  set_sinks(100, 100);
  apb_write_all(RegReasmTimeout, 32'd300);
  apb_write_all(RegQuiet, 32'(RstQuietLow));
  apb_write(j, RegLossTimeout, 32'(RptFlushLoss));
  commit_all();
  rst_quiet_all(RstQuietLow);
  first_slot = slot_i;

  // Pair_seq toward the wrap
  for (int k = 0; k < RptFlushBase; k++)
    void'(sb_offer(x, k % NumChans, j, (k % 3 == 0) ? 0 : 3 + k % 3, 0,
                   RptFlushCells * PayloadBytes));
  drain(4_000, 500);

  // Lost tail beside present cells
  fe_flow_drop_port[x][j] = RptLostPort;
  fe_flow_drop_cls[x][j]  = RptFlushCls;
  fe_flow_drop[x][j]      = RptFlushLost;
  for (int k = 0; k < RptFlushLost; k++) begin
    void'(sb_offer(x, k % NumChans, j, RptLostPort, RptFlushCls, $urandom_range(PayloadBytes, 1)));
    void'(sb_offer(x, (k + 4) % NumChans, j, RptFlushOther, RptFlushCls,
                   $urandom_range(PayloadBytes, 1)));
  end
  egr_wait_dropped(x, j, RptWaitSlots);
  crd_read48(j, rsq_addr(x, RsqLost), value);
  $display("  core %0d source %0d: RSQ_LOST %0d before the outage, slot %0d", j, x, value, slot_i);

  // Outage of the pair's RX link
  down_at            = slot_i + 1;
  fe_down_from[r][j] = down_at;
  fe_down_to[r][j]   = down_at + RptFlushDown;
  rst_link_up(j, r);
  wait_slots(RptFlushDown + 4 * RptFlushOneWay + 16);

  // Flow 2.1.2 again in the new pair state
  for (int k = 0; k < RptFlushAfter; k++)
    ids[k] = sb_offer(x, k % NumChans, j, RptLostPort, RptFlushCls, $urandom_range(PayloadBytes, 1));
  for (int k = 0; k < RptFlushAfter; k++) egr_wait_delivered(ids[k], RptWaitSlots);
  for (int k = 0; k < RptFlushAfter; k++)
    check(!pkts.exists(ids[k]), $sformatf(
          "packet %0d of flow %0d.%0d.%0d offered after the restart not delivered", ids[k], x,
          RptLostPort, RptFlushCls));
  $display("  core %0d: packets of flow %0d.%0d.%0d after the restart handled by slot %0d, %0d slots after the outage",
           j, x, RptLostPort, RptFlushCls, slot_i, slot_i - down_at);

  // Charge of the port
  wait_slots(200);
  rpt_fill_check(j, RptLostPort, NumCores * rpt_allow_sum() + RptRoom,
                 (NumCores - 1) * rpt_allow_sum(), "after the restart");
  apb_write(j, RegEgrPortCap, 32'(EbufCells / 4));
  apb_write(j, RegLossTimeout, 32'd48);
  commit_all();
  drain(10_000, 2_000);
  rst_final();
  $display("  core %0d source %0d: RSQ_QUIET_DROP %0d, RSQ_LOST %0d", j, x,
           rst_ctr[j][x][RstQuietDrop], ctr_rsq[j][x][RsqLost]);
endtask

// ============================================================================
// Lost tail beside a credit-bound VOQ
// ============================================================================

// CRD_WINDOW 2 on every core, and core 2 keeps a backlog of 800 cells on VOQ
// 5.2.0, so that pair 2 to 5 sends IDLE cells between its DATA cells and
// that VOQ's request changes at every grant. Port 1 of core 5 is stalled and
// first filled by core 6 to its cap less every allowance and 24 cells. The
// 24 cells of flow 2.1.3, entry 7 just before the busy entry 8, are then
// all lost and core 6 offers more. Within 200 slots of the skip the report
// of VOQ 5.1.3 must release the 24 cells, and the port must reach its cap.
task automatic test_rpt_busy_voq();
  int          x;
  int          j;
  int          cap;
  int          held;
  int          first_fill;
  int          skip_slot;
  int          n;
  int          busy_voq;
  longint      value;
  longint      arrived;
  longint      waiting;
  x          = RptSrc;
  j          = RptOm;
  held       = (NumCores - 1) * rpt_allow_sum();
  cap        = NumCores * rpt_allow_sum() + RptBusyRoom;
  first_fill = cap - NumCores * rpt_allow_sum() - RptBusyLost;
  busy_voq   = crd_index(j, RptBusyPort, RptBusyCls);
  set_sinks(100, 100);
  apb_write_all(RegCrdWindow, 32'(RptBusyWindow));
  apb_write(j, RegEgrPortCap, 32'(cap));
  commit_all();
  first_slot = slot_i;

  // Busy VOQ and the first fill
  sink_ready_pct[j][RptLostPort] = 0;
  for (int k = 0; k < RptBusyCells; k++)
    void'(sb_offer(x, k % NumChans, j, RptBusyPort, RptBusyCls, $urandom_range(PayloadBytes, 1)));
  for (int k = 0; k < first_fill; k++)
    void'(sb_offer(RptFiller, k % NumChans, j, RptLostPort, k % NumCls,
                   $urandom_range(PayloadBytes, 1)));
  rpt_wait_all(j, RptLostPort, first_fill, RptWaitSlots);
  check(crd_port_arrived(j, RptLostPort) >= first_fill, $sformatf(
        "core %0d port %0d: first fill of %0d cells not arrived", j, RptLostPort, first_fill));

  // Lost tail, then more cells of core 6
  fe_flow_drop_port[x][j] = RptLostPort;
  fe_flow_drop_cls[x][j]  = RptBusyLostCls;
  fe_flow_drop[x][j]      = RptBusyLost;
  for (int k = 0; k < RptBusyLost; k++)
    void'(sb_offer(x, k % NumChans, j, RptLostPort, RptBusyLostCls, $urandom_range(PayloadBytes, 1)));
  egr_wait_dropped(x, j, RptWaitSlots);
  for (int k = 0; k < 2 * RptBusyLost; k++)
    void'(sb_offer(RptFiller, k % NumChans, j, RptLostPort, k % NumCls,
                   $urandom_range(PayloadBytes, 1)));

  // Skip, then the report
  value = 0;
  for (n = 0; n < RptWaitSlots && value < RptBusyLost; n += 4) begin
    wait_slots(4);
    crd_read48(j, rsq_addr(x, RsqLost), value);
  end
  check_eq(value, RptBusyLost, $sformatf("core %0d source %0d: RSQ_LOST after the lost tail", j, x));
  skip_slot = slot_i;
  arrived   = crd_port_arrived(j, RptLostPort);
  for (n = 0; n < RptBusyBound && arrived < cap - held; n++) begin
    next_slot();
    arrived = crd_port_arrived(j, RptLostPort);
  end
  wait_slots(8);
  arrived = crd_port_arrived(j, RptLostPort);
  waiting = im_appended[x][busy_voq] - im_picked[x][busy_voq];
  $display("  core %0d port %0d: %0d cells arrived %0d slots after the skip, cap %0d, %0d held, %0d cells of VOQ %0d.%0d.%0d waiting, %0d reports seen",
           j, RptLostPort, arrived, n, cap, held, waiting, j, RptBusyPort, RptBusyCls, rpt_count);
  check(waiting > 0, $sformatf(
        "core %0d: VOQ %0d.%0d.%0d drained before the check, the pair was not busy", x, j,
        RptBusyPort, RptBusyCls));
  check_range(arrived, cap - held, cap - held + 3, $sformatf(
              "core %0d port %0d: cells reaching the stalled port within %0d slots of the skip beside a credit-bound VOQ",
              j, RptLostPort, RptBusyBound));

  // Release
  apb_write_all(RegCrdWindow, 32'd48);
  apb_write(j, RegEgrPortCap, 32'(EbufCells / 4));
  commit_all();
  sink_ready_pct[j][RptLostPort] = 100;
  drain(8_000, 1_000);
  crd_expect_built();
  finish_checks(1);
endtask

// ============================================================================
// Report of 64 lost cells of a loan owner
// ============================================================================

// 64 single-cell packets of flow 2.1.2 to core 5 are all lost, so the first
// cell of its next packet shows no gap and e_f stays 64 short. Then as in
// crd_lost_owner: port 1 holds tready low at a quarter of line rate, 40-cell
// packets of flows 2.1.2 and 6.1.1 open, and a cap just above the allowances
// makes 2.1.2 the loan owner. Its report resolves with n = 64 while its
// packet is open, and the packet must still complete at the stalled port.
task automatic test_rpt_owner_64();
  int          om;
  int          owner_flow;
  int          other_flow;
  int          cells;
  int          n;
  longint      value;
  om         = RptOm;
  owner_flow = crd_index(RptSrc, RptLostPort, EgrLostCls);
  other_flow = crd_index(EgrLostLater, RptLostPort, LostOtherCls);
  cells      = cells_of(MaxPktBytes);
  set_sinks(100, 100);
  commit_all();
  first_slot = slot_i;

  // 64 cells lost at once
  fe_flow_drop_port[RptSrc][om] = RptLostPort;
  fe_flow_drop_cls[RptSrc][om]  = EgrLostCls;
  fe_flow_drop[RptSrc][om]      = RptOwnerLost;
  for (int k = 0; k < RptOwnerLost; k++)
    void'(sb_offer(RptSrc, k % NumChans, om, RptLostPort, EgrLostCls,
                   $urandom_range(PayloadBytes, 1)));
  egr_wait_dropped(RptSrc, om, RptWaitSlots);

  // Both packets open
  apb_write(om, RegEgrRate + 12'(4 * RptLostPort), 32'(LostOwnerRate));
  commit_all();
  sink_ready_pct[om][RptLostPort] = 0;
  void'(sb_offer(RptSrc, 0, om, RptLostPort, EgrLostCls, MaxPktBytes));
  void'(sb_offer(EgrLostLater, 0, om, RptLostPort, LostOtherCls, MaxPktBytes));
  for (n = 0; n < LostOpenSlots; n++) begin
    if (om_arrived[om][owner_flow] > 0 && om_arrived[om][other_flow] > 0) break;
    next_slot();
  end
  check(om_arrived[om][owner_flow] > 0 && om_arrived[om][other_flow] > 0, $sformatf(
        "core %0d port %0d: first cells of flows %0d.%0d.%0d and %0d.%0d.%0d not arrived after %0d slots",
        om, RptLostPort, RptSrc, RptLostPort, EgrLostCls, EgrLostLater, RptLostPort,
        LostOtherCls, LostOpenSlots));

  // Port at its cap, the owner completes on loans
  apb_write(om, RegEgrPortCap, 32'(NumCores * rpt_allow_sum() + 1));
  commit_all();
  for (n = 0; n < LostLoanSlots && om_arrived[om][owner_flow] < cells; n++) next_slot();
  crd_read48(om, rsq_addr(RptSrc, RsqLost), value);
  $display("  core %0d port %0d: flow %0d.%0d.%0d has %0d of %0d cells after %0d slots at the cap, %0d lent to it, %0d lent to flow %0d.%0d.%0d, RSQ_LOST %0d",
           om, RptLostPort, RptSrc, RptLostPort, EgrLostCls, om_arrived[om][owner_flow], cells, n,
           om_lent[om][owner_flow], om_lent[om][other_flow], EgrLostLater, RptLostPort,
           LostOtherCls, value);
  check_eq(value, RptOwnerLost, $sformatf("core %0d source %0d: RSQ_LOST after 64 lost cells", om,
                                          RptSrc));
  check(om_lent[om][owner_flow] > 0, $sformatf(
        "core %0d port %0d: no grant lent to flow %0d.%0d.%0d at the cap", om, RptLostPort,
        RptSrc, RptLostPort, EgrLostCls));
  check_eq(om_arrived[om][owner_flow], cells, $sformatf(
           "core %0d port %0d: cells of the owner's open packet at the stalled port within %0d slots of the cap",
           om, RptLostPort, LostLoanSlots));

  // Release
  apb_write(om, RegEgrPortCap, 32'(EbufCells / 4));
  apb_write(om, RegEgrRate + 12'(4 * RptLostPort), 32'd2083);
  commit_all();
  sink_ready_pct[om][RptLostPort] = 100;
  drain(6_000, 1_500);
  crd_expect_built();
  finish_checks(1);
endtask

// ============================================================================
// Report resolved beside a settle
// ============================================================================

// 512-cell build, no standing allowance, port cap 64 at core 5. Each trial
// sends an 8-cell packet of flow 2.1.0, all lost, together with a 16-cell
// packet of flow 2.2.3, whose lower class makes it depart last. Core 2 then
// settles once the last cell is released, and the first report after the
// stream is held for the same cycle. The offer is timed from the reports
// seen at the TX port so that this report names VOQ 5.1.0, and at least one
// trial must hit it. After the trials port 1 must take exactly its cap when
// stalled, so no lost cell was taken back twice and U_p did not wrap.
task automatic test_rpt_settle_same();
  int          x;
  int          j;
  int          lost_index;
  int          delta;
  int          target;
  int          at_offer;
  int          hits;
  int          n;
  int unsigned other;
  longint      value;
  x          = RptSrc;
  j          = RptOm;
  lost_index = RptLostPort * NumCls + RptSettleCls;
  check_eq(EbufCells, 512, "egress buffer of the small chassis build");
  check_eq(rpt_allow_sum(), 0, "standing allowance of the small chassis build");
  set_sinks(100, 100);
  apb_write(j, RegEgrPortCap, 32'(RptSettleCap));
  commit_all();
  first_slot = slot_i;
  wait_slots(64);

  delta = 0;
  hits  = 0;
  for (int trial = 0; trial < RptSettleTrials; trial++) begin
    // Offer when the report pointer gives the lost VOQ next
    target = (lost_index - delta + 2 * FlowsPerPair) % FlowsPerPair;
    for (n = 0; n < 4 * FlowsPerPair && rpt_last != target; n++) next_slot();
    at_offer = rpt_last;

    fe_flow_drop_port[x][j] = RptLostPort;
    fe_flow_drop_cls[x][j]  = RptSettleCls;
    fe_flow_drop[x][j]      = RptSettleLost;
    void'(sb_offer(x, 0, j, RptLostPort, RptSettleCls, RptSettleLost * PayloadBytes));
    other = sb_offer(x, 1, j, RptSettlePort, RptSettleOther, RptSettleCells * PayloadBytes);
    egr_wait_dropped(x, j, RptWaitSlots);
    egr_wait_delivered(other, RptWaitSlots);
    wait_slots(32);

    if (rpt_post == lost_index) hits++;
    if (rpt_post >= 0 && at_offer >= 0) delta = (rpt_post - at_offer + FlowsPerPair) % FlowsPerPair;
    $display("  trial %0d: report %0d at the offer, first report after the stream %0d, target %0d",
             trial, at_offer, rpt_post, lost_index);
    check(!pkts.exists(other), $sformatf("trial %0d: packet %0d of flow %0d.%0d.%0d not delivered",
                                         trial, other, x, RptSettlePort, RptSettleOther));
  end
  crd_read48(j, rsq_addr(x, RsqLost), value);
  $display("  core %0d source %0d: %0d of %0d trials held the report of VOQ %0d.%0d.%0d at the settle, RSQ_LOST %0d, %0d reports seen",
           j, x, hits, RptSettleTrials, j, RptLostPort, RptSettleCls, value, rpt_count);
  check_eq(value, RptSettleTrials * RptSettleLost, $sformatf(
           "core %0d source %0d: RSQ_LOST after the trials", j, x));
  check(hits > 0, $sformatf(
        "no trial held the report of VOQ %0d.%0d.%0d when core %0d settled", j, RptLostPort,
        RptSettleCls, x));

  // Charge of the port
  rpt_fill_check(j, RptLostPort, RptSettleCap, 0, "after the settles");
  apb_write(j, RegEgrPortCap, 32'(EbufCells / 4));
  commit_all();
  drain(6_000, 1_000);
  crd_expect_built();
  finish_checks(1);
endtask

// ============================================================================
// Selection
// ============================================================================

task automatic report_select(string name);
  case (name)
    "rpt_restart_flush": test_rpt_restart_flush();
    "rpt_busy_voq":      test_rpt_busy_voq();
    "rpt_owner_64":      test_rpt_owner_64();
    "rpt_settle_same":   test_rpt_settle_same();
    default:             fail($sformatf("no test named %s", name));
  endcase
endtask
