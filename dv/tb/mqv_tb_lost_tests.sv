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
// verilog_format: on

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

// ============================================================================
// Lost tail under the standing allowance
// ============================================================================

// As crd_lost_tail, with CRD_ALLOW left at its reset value. The 32 flows of
// port 1 hold 8 sum(A) cells as allowances, so the cap is set 64 above
// that, and the 64 lost cells take all the room left. After the skip, port 1
// holds tready low while core 6 offers one-cell packets of every class. The
// 28 flows of the other cores keep their allowances in flight, so the port
// must store the cap less those, and up to three cells more that its master
// reads ahead.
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
  check_range(arrived, cap - held, cap - held + 3, $sformatf(
              "core %0d port %0d: cells reaching the stalled port after 64 lost cells were skipped",
              EgrLostOm, EgrLostPort));

  sink_ready_pct[EgrLostOm][EgrLostPort] = 100;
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
// Selection
// ============================================================================

task automatic lost_select(string name);
  case (name)
    "crd_lost_tail_allow": test_crd_lost_tail_allow();
    "crd_lost_owner":      test_crd_lost_owner();
    "crd_lost_crc":        test_crd_lost_crc();
    default:               fail($sformatf("no test named %s", name));
  endcase
endtask
