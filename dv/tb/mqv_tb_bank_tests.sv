// ============================================================================
// mqv_tb_bank_tests.sv : bank sleep growth and channel bound tests
// ============================================================================

// verilog_format: off
localparam int          BankSharedMax    = 7872;
localparam int          BankVoqReset     = 1024;
localparam int          BankWakeReset    = 16;
localparam int          BankBoundExtra   = 16;
localparam int          BankReadySlack   = 2;
localparam int          BankHeldShow     = 4;
localparam int          BankRefuseShow   = 5;
localparam int          BankMixedCore    = 2;
localparam int          BankMixedSlots   = 2400;
localparam int          BankMixedQueued  = 2;
localparam int          BankMinBytes     = 256;
localparam int          BankArriveSlots  = 1000;
localparam int          BankRandomMax    = 1500;
localparam int          BankIdleSlots    = 600;
localparam int          BankIdleWait     = 2000;
localparam int          BankBurstPkts    = 24;
localparam int          BankBurstMax     = 1756;
localparam int          BankHeldCells    = 3;
localparam int          BankChanHeld     = 5;
localparam int          BankAgeCells     = 9;
localparam int          BankReadEarly    = 3;
localparam int          BankReadLate     = 6;
localparam logic [7:0]  BankMixedIdle    = 8'b1010_1010;
// verilog_format: on

// Reset SHARED_THRESH of classes 0 to 3
localparam int BankSharedReset[NumCls] = '{7872, 7488, 6912, 6144};

int     bank_bound;
bit     bank_mon_on = 0;
bit     bank_log_on = 0;
int     bank_shared     [NumCls];
int     bank_voq_thresh [NumCls];
longint bank_held_cnt   [NumCores][NumChans];
longint bank_held_worst [NumCores][NumChans];
int     bank_held_slot  [NumCores][NumChans];

// Beats of every host channel, for the admission replay
longint      bank_log_cycle[$];
int          bank_log_key  [$];
int          bank_log_bytes[$];
int unsigned bank_first_id;

// Data cells sent by each core, sampled at every slot start of the log
longint bank_dep      [NumCores][$];
int     bank_dep_first;

// ============================================================================
// Host channel monitor
// ============================================================================

// A channel lowers tready only while it holds three cells and two beats that
// the buffer has not taken. When the beats accepted since the last beat of a
// packet fill fewer than three cells besides the two newest, a low tready
// proves that the packet's last cell is still unwritten. The slack covers a
// registered tready that rises a cycle after the write.
for (genvar c = 0; c < NumCores; c++) begin : g_bank_mon
  for (genvar ch = 0; ch < NumChans; ch++) begin : g_chan
    mqv_axis_req_t req;
    mqv_axis_rsp_t rsp;
    longint        end_cycle;
    bit            ended;
    int            pkt_bytes;
    int            post_cells;
    int            newest_cells;
    int            second_cells;

    assign req = tb_mqv_chassis.in_req[c][ch];
    assign rsp = tb_mqv_chassis.in_rsp[c][ch];

    always @(posedge clk_i) begin
      int prior;
      int added;
      if (!core_rst_no[c]) begin
        ended        = 0;
        pkt_bytes    = 0;
        post_cells   = 0;
        newest_cells = 0;
        second_cells = 0;
      end else if (req.tvalid && rsp.tready) begin
        prior = pkt_bytes;
        pkt_bytes += $countones(req.tkeep);
        added        = cells_of(pkt_bytes) - cells_of(prior);
        post_cells += added;
        second_cells = newest_cells;
        newest_cells = added;
        if (bank_log_on) begin
          bank_log_cycle.push_back(cycle_i);
          bank_log_key.push_back(c * NumChans + ch + (prior == 0 ? 256 : 0) + (req.tlast ? 512 : 0));
          bank_log_bytes.push_back(pkt_bytes);
        end
        if (req.tlast) begin
          end_cycle    = cycle_i;
          ended        = 1;
          pkt_bytes    = 0;
          post_cells   = 0;
          newest_cells = 0;
          second_cells = 0;
        end
      end else if (req.tvalid && !rsp.tready && bank_mon_on && ended &&
                   post_cells - newest_cells - second_cells < BankHeldCells &&
                   cycle_i - end_cycle > longint'(bank_bound + BankReadySlack)) begin
        bank_held_cnt[c][ch]++;
        if (cycle_i - end_cycle > bank_held_worst[c][ch]) begin
          bank_held_worst[c][ch] = cycle_i - end_cycle;
          bank_held_slot[c][ch]  = slot_i;
        end
      end
    end
  end
end

// ============================================================================
// Helpers
// ============================================================================

function automatic logic [31:0] bank_sleep_word(int wake, int fill, int min, int hold);
  return {8'(hold), 4'd0, 4'(min), 2'd0, 6'(fill), 2'd0, 6'(wake)};
endfunction

// Floor of the active set for a BANK_MIN value
function automatic int bank_floor(int min);
  if (min == 0) return 1;
  if (min > 8) return 8;
  return min;
endfunction

task automatic bank_configure(int wake, int fill, int min, int hold);
  apb_write_all(RegPwrCtrl, PwrCtrlBanks);
  apb_write_all(RegBankSleep, bank_sleep_word(wake, fill, min, hold));
  for (int c = 0; c < NumCls; c++) begin
    bank_shared[c]     = BankSharedReset[c];
    bank_voq_thresh[c] = BankVoqReset;
  end
  bank_bound = wake + BankBoundExtra;
  $display("  BANK_WAKE %0d, BANK_FILL %0d, BANK_MIN %0d, BANK_HOLD %0d, bound %0d cycles", wake,
           fill, min, hold, bank_bound);
endtask

task automatic bank_watch_start();
  for (int c = 0; c < NumCores; c++) begin
    for (int ch = 0; ch < NumChans; ch++) begin
      src_stall_run[c][ch]     = 0;
      src_stall_longest[c][ch] = 0;
      bank_held_cnt[c][ch]     = 0;
      bank_held_worst[c][ch]   = 0;
      bank_held_slot[c][ch]    = 0;
    end
  end
  bank_mon_on = 1;
endtask

// Logging starts with every source idle, so the n-th packet that starts on a
// channel is the n-th packet offered on it from bank_first_id
task automatic bank_log_start();
  bank_first_id  = next_id;
  bank_dep_first = slot_i;
  bank_log_on    = 1;
  fork
    while (bank_log_on) begin
      for (int c = 0; c < NumCores; c++) begin
        longint sent;
        sent = 0;
        for (int l = 0; l < NumLinks; l++) sent += tx_data_cnt[c][l];
        bank_dep[c].push_back(sent);
      end
      next_slot();
    end
  join_none
endtask

// Longest tready low under an offered beat, and cycles that prove a last
// cell held past the bound, against BANK_WAKE + 16 on every channel
function automatic void bank_check_channels(string what, bit [NumCores-1:0] cores);
  int     longest;
  int     worst_core;
  int     worst_chan;
  longint held;
  int     shown;
  longest    = 0;
  worst_core = 0;
  worst_chan = 0;
  held       = 0;
  shown      = 0;
  for (int c = 0; c < NumCores; c++) begin
    if (!cores[c]) continue;
    for (int ch = 0; ch < NumChans; ch++) begin
      if (src_stall_longest[c][ch] > longest) begin
        longest    = src_stall_longest[c][ch];
        worst_core = c;
        worst_chan = ch;
      end
      held += bank_held_cnt[c][ch];
      if (bank_held_cnt[c][ch] != 0 && shown < BankHeldShow) begin
        shown++;
        $display("    core %0d channel %0d: a last cell unwritten %0d cycles after its beat, slot %0d",
                 c, ch, bank_held_worst[c][ch], bank_held_slot[c][ch]);
      end
    end
    $display("  %s: core %0d, longest tready low per channel %0d %0d %0d %0d %0d %0d %0d %0d", what,
             c, src_stall_longest[c][0], src_stall_longest[c][1], src_stall_longest[c][2],
             src_stall_longest[c][3], src_stall_longest[c][4], src_stall_longest[c][5],
             src_stall_longest[c][6], src_stall_longest[c][7]);
  end
  $display("  %s: longest tready low %0d cycles (core %0d channel %0d, slot %0d), bound %0d", what,
           longest, worst_core, worst_chan, src_stall_longest_slot[worst_core][worst_chan],
           bank_bound);
  check(longest <= bank_bound, $sformatf(
        "%s: core %0d channel %0d: tready low for %0d cycles with a beat offered, bound BANK_WAKE + 16 = %0d",
        what, worst_core, worst_chan, longest, bank_bound));
  check_eq(held, 0, $sformatf(
           "%s: cycles with a last cell unwritten more than BANK_WAKE + 16 + %0d cycles after its beat",
           what, BankReadySlack));
endfunction

// Until every offered packet has had its last beat accepted
task automatic bank_wait_arrived(int limit_slots);
  for (int n = 0; n < limit_slots && n_arrived < n_offered; n++) next_slot();
  check_eq(n_arrived, n_offered, "packets with their last beat accepted at the end of the offer");
endtask

function automatic longint bank_departed(int core, int slot);
  int index;
  if (bank_dep[core].size() == 0) return 0;
  index = slot - bank_dep_first;
  if (index < 0) return bank_dep[core][0];
  if (index >= bank_dep[core].size()) return bank_dep[core][bank_dep[core].size()-1];
  return bank_dep[core][index];
endfunction

// ============================================================================
// Admission replay
// ============================================================================

// Replays the logged beats once every packet has left or been refused. At
// the first beat of each packet the cells of the admitted packets accepted so
// far, less the cells the core has sent, bound the counts of section 4.2
// from above. Reads precede departures, so cells sent up to three slots
// before the first beat were read more than four cycles before it. A refusal
// with both bounds under their thresholds is an error. From below, the
// channels may hold five cells each, the counts may be nine cells old and a
// cell is read at most six slots before it departs, and a packet admitted
// with that lower bound at its shared threshold is an error as well.
function automatic void bank_admission_replay(output longint refused, output longint bad_refused,
                                              output longint bad_admitted);
  int unsigned ids       [NumCores][NumChans][$];
  int          next_pkt  [NumCores][NumChans];
  int          arr_index [int unsigned];
  longint      done_cells[NumCores];
  int          open_cells[NumCores][NumChans];
  int unsigned open_id   [NumCores][NumChans];
  bit          open_admit[NumCores][NumChans];
  int          open_voq  [NumCores][NumChans];
  longint      voq_cells [NumCores][NumVoqs];
  int          decide_key[$];
  int          decide_own[$];
  int          i;
  int          j;
  int          shown;

  refused      = 0;
  bad_refused  = 0;
  bad_admitted = 0;
  shown        = 0;
  foreach (arrival_list[k]) begin
    if (arrival_list[k].id < bank_first_id) continue;
    ids[arrival_list[k].pkt.src][arrival_list[k].pkt.chan].push_back(arrival_list[k].id);
    arr_index[arrival_list[k].id] = k;
  end
  for (int c = 0; c < NumCores; c++) begin
    done_cells[c] = 0;
    for (int ch = 0; ch < NumChans; ch++) begin
      next_pkt[c][ch]   = 0;
      open_cells[c][ch] = 0;
      open_admit[c][ch] = 0;
    end
    for (int v = 0; v < NumVoqs; v++) voq_cells[c][v] = 0;
  end

  i = 0;
  while (i < bank_log_cycle.size()) begin
    j = i;
    while (j < bank_log_cycle.size() && bank_log_cycle[j] == bank_log_cycle[i]) j++;

    // Beats of the cycle
    decide_key.delete();
    decide_own.delete();
    for (int k = i; k < j; k++) begin
      int c;
      int ch;
      int now;
      c  = (bank_log_key[k] & 255) / NumChans;
      ch = (bank_log_key[k] & 255) % NumChans;
      if (bank_log_key[k] & 256) begin
        if (next_pkt[c][ch] >= ids[c][ch].size()) begin
          fail($sformatf("admission replay: core %0d channel %0d started more packets than arrived",
                         c, ch));
          return;
        end
        open_id[c][ch]    = ids[c][ch][next_pkt[c][ch]++];
        open_admit[c][ch] = admitted.exists(open_id[c][ch]);
        open_voq[c][ch]   = voq_flat(arrival_list[arr_index[open_id[c][ch]]].pkt.om,
                                     arrival_list[arr_index[open_id[c][ch]]].pkt.port,
                                     arrival_list[arr_index[open_id[c][ch]]].pkt.cls);
        open_cells[c][ch] = 0;
        decide_key.push_back(c * NumChans + ch);
      end
      now = open_admit[c][ch] ? cells_of(bank_log_bytes[k]) : 0;
      voq_cells[c][open_voq[c][ch]] += now - open_cells[c][ch];
      open_cells[c][ch] = now;
      if (bank_log_key[k] & 256) decide_own.push_back(now);
      if (bank_log_key[k] & 512) begin
        done_cells[c] += open_cells[c][ch];
        open_cells[c][ch] = 0;
      end
    end

    // Decisions of the cycle, each packet's own cells left out
    foreach (decide_key[n]) begin
      int          c;
      int          ch;
      int          slot;
      int          cls;
      int          own;
      int unsigned id;
      longint      total;
      longint      upper;
      longint      lower;
      longint      voq_upper;
      c     = decide_key[n] / NumChans;
      ch    = decide_key[n] % NumChans;
      id    = open_id[c][ch];
      cls   = arrival_list[arr_index[id]].pkt.cls;
      slot  = int'(bank_log_cycle[i] / CyclesPerSlot);
      own   = decide_own[n];
      total = done_cells[c] - own;
      for (int other = 0; other < NumChans; other++) total += open_cells[c][other];
      voq_upper = voq_cells[c][open_voq[c][ch]] - own;
      upper     = total - bank_departed(c, slot - BankReadEarly);
      lower     = total - BankChanHeld * NumChans - BankAgeCells - bank_departed(c, slot + BankReadLate);
      if (!open_admit[c][ch]) begin
        refused++;
        if (upper < bank_shared[cls] && voq_upper < bank_voq_thresh[cls]) begin
          bad_refused++;
          if (shown++ < BankRefuseShow)
            $display("    packet %0d of core %0d channel %0d class %0d refused in slot %0d with at most %0d cells held (SHARED_THRESH %0d) and %0d in its VOQ (VOQ_THRESH %0d)",
                     id, c, ch, cls, slot, upper, bank_shared[cls], voq_upper, bank_voq_thresh[cls]);
        end
      end else if (lower >= bank_shared[cls]) begin
        bad_admitted++;
        if (shown++ < BankRefuseShow)
          $display("    packet %0d of core %0d channel %0d class %0d admitted in slot %0d with at least %0d cells held (SHARED_THRESH %0d)",
                   id, c, ch, cls, slot, lower, bank_shared[cls]);
      end
    end
    i = j;
  end
endfunction

task automatic bank_check_admission(string what);
  longint refused;
  longint bad_refused;
  longint bad_admitted;
  bank_log_on = 0;
  sb_final_accounting(0);
  bank_admission_replay(refused, bad_refused, bad_admitted);
  $display("  %s: %0d packets refused at admission, %0d of them below both thresholds, %0d admitted above the shared threshold",
           what, refused, bad_refused, bad_admitted);
  check_eq(bad_refused, 0, $sformatf("%s: packets refused below both admission thresholds", what));
  check_eq(bad_admitted, 0, $sformatf("%s: packets admitted above the shared threshold", what));
endtask

// Waits until every core's active set is at its floor
task automatic bank_wait_floor(int floor, int limit_slots, string when);
  logic [31:0] status;
  int          at_floor;
  int          waited;
  at_floor = 0;
  waited   = 0;
  while (at_floor < cores_n && waited < limit_slots) begin
    at_floor = 0;
    for (int c = 0; c < cores_n; c++) begin
      apb_read(c, RegPwrStatus, status);
      if (status[30:28] + 1 == floor) at_floor++;
    end
    wait_slots(8);
    waited += 8;
  end
  for (int c = 0; c < cores_n; c++) begin
    apb_read(c, RegPwrStatus, status);
    check_eq(status[30:28] + 1, floor, $sformatf("core %0d %s: active set size", c, when));
  end
endtask

// ============================================================================
// Half of the OMs without grants
// ============================================================================

// Bank sleep on at its reset settings and every SHARED_THRESH at 7872. OMs
// 1, 3, 5 and 7 grant nothing (port cap 0, no standing allowance, host ports
// stalled) and OMs 0, 2, 4 and 6 grant. All eight channels of core 2 offer
// packets of 256 to 9,600 bytes for every OM at the full beat rate. The
// cells for the silent half fill the buffer until admission refuses, while
// the granting half is read at the static rate.
task automatic test_pwr_banks_mixed();
  set_sinks(100, 100);
  crd_set_allow(0);
  bank_configure(BankWakeReset, 12, 1, 16);
  for (int c = 0; c < NumCls; c++) begin
    apb_write_all(RegSharedThresh + 12'(4 * c), 32'(BankSharedMax));
    bank_shared[c] = BankSharedMax;
  end
  for (int x = 0; x < cores_n; x++) if (BankMixedIdle[x]) apb_write(x, RegEgrPortCap, 32'd0);
  commit_all();
  for (int x = 0; x < cores_n; x++)
    if (BankMixedIdle[x]) for (int p = 0; p < ports_n; p++) sink_ready_pct[x][p] = 0;
  wait_slots(8 * (16 + 2));
  first_slot  = slot_i;
  src_gap_pct = 0;
  bank_watch_start();
  bank_log_start();

  for (int n = 0; n < BankMixedSlots; n++) begin
    next_slot();
    for (int ch = 0; ch < ports_n; ch++)
      while (src_q[BankMixedCore][ch].size() < BankMixedQueued)
        void'(sb_offer(BankMixedCore, ch, $urandom_range(NumCores - 1, 0),
                       $urandom_range(NumChans - 1, 0), $urandom_range(NumCls - 1, 0),
                       $urandom_range(MaxPktBytes, BankMinBytes)));
  end
  bank_wait_arrived(BankArriveSlots);
  bank_mon_on = 0;
  bank_check_channels("offer", NumCores'(1) << BankMixedCore);

  // Grants return
  for (int x = 0; x < cores_n; x++) if (BankMixedIdle[x]) apb_write(x, RegEgrPortCap, 32'd1024);
  commit_all();
  set_sinks(100, 100);
  drain(40_000, 3_000);
  bank_check_admission("mixed");
  finish_checks(0, 7'h60, 7'h00, 0);
endtask

// ============================================================================
// Random bank settings under bursty traffic
// ============================================================================

// BANK_WAKE, BANK_FILL and BANK_HOLD drawn over their whole fields from the
// run's seed, BANK_MIN from 0 to 8, and bursty traffic at a load of 0.3 to 0.9
// on every core. BANK_MIN 9 to 15 give the floor of 8 that BANK_MIN 8 gives,
// with every bank awake, so they are not drawn. Sources send at the full beat rate within a packet. A cell that misses
// slot p + 4 stops the run through the TX links' own assertion.
task automatic test_pwr_banks_random();
  int     wake;
  int     fill;
  int     min;
  int     hold;
  real    load;
  longint late;
  longint over;
  int     worst;
  wake = $urandom_range(63, 0);
  fill = $urandom_range(63, 0);
  min  = $urandom_range(8, 0);
  hold = $urandom_range(255, 0);
  load = 0.3 + 0.6 * real'($urandom_range(1000, 0)) / 1000.0;
  set_sinks(100, 100);
  bank_configure(wake, fill, min, hold);
  commit_all();
  wait_slots(8 * (16 + 2));
  $display("  bursty load %0.3f, packets of %0d to %0d bytes", load, BankMinBytes, BankRandomMax);

  first_slot  = slot_i;
  src_gap_pct = 0;
  bank_watch_start();
  bank_log_start();
  traffic_setup(PatBursty, load, BankMinBytes, BankRandomMax);
  traffic_run(run_slots);
  bank_wait_arrived(BankArriveSlots);
  bank_mon_on = 0;
  bank_check_channels("random", '1);

  drain(20_000, 3_000);
  sb_late_cells(quantum, first_slot, slot_i, pwr_late_bound(wake), late, over, worst);
  $display("  random: %0d cells late, %0d beyond the bound of %0d slots, at most %0d slots", late,
           over, pwr_late_bound(wake), worst);
  bank_check_admission("random");
  finish_checks(0, 7'h60, 7'h00, 0);
endtask

// ============================================================================
// Bursts into the idle set
// ============================================================================

// Each round idles the chassis until every active set is at its floor, then
// every channel of every core starts 24 packets of 256 to 1,756 bytes at
// once, at the full beat rate. No packet may be refused, and every one must
// be delivered.
task automatic test_pwr_banks_idle_burst();
  localparam int Rounds = 3;
  localparam int RoundWake[Rounds] = '{16, 63, 41};
  localparam int RoundFill[Rounds] = '{12, 12, 22};
  localparam int RoundMin [Rounds] = '{1, 2, 0};
  localparam int RoundHold[Rounds] = '{16, 16, 13};
  longint refused;
  set_sinks(100, 100);
  src_gap_pct = 0;
  first_slot  = slot_i;
  for (int round = 0; round < Rounds; round++) begin
    bank_configure(RoundWake[round], RoundFill[round], RoundMin[round], RoundHold[round]);
    commit_all();
    wait_slots(BankIdleSlots);
    bank_wait_floor(bank_floor(RoundMin[round]), BankIdleWait, "after the idle time");

    bank_watch_start();
    if (round == 0) bank_log_start();
    next_slot();
    for (int c = 0; c < cores_n; c++)
      for (int ch = 0; ch < ports_n; ch++)
        for (int k = 0; k < BankBurstPkts; k++)
          void'(sb_offer(c, ch, $urandom_range(NumCores - 1, 0), $urandom_range(ports_n - 1, 0),
                         $urandom_range(NumCls - 1, 0), $urandom_range(BankBurstMax, BankMinBytes)));
    bank_wait_arrived(BankArriveSlots);
    bank_mon_on = 0;
    bank_check_channels($sformatf("round %0d", round), '1);
    drain(20_000, 3_000);
  end

  bank_check_admission("bursts");
  refused = 0;
  for (int c = 0; c < cores_n; c++) for (int ch = 0; ch < ports_n; ch++) refused += acc_no_tx[c][ch];
  check_eq(refused, 0, "bursts: packets refused at admission");
  finish_checks(0, 7'h40, 7'h00, 0);
endtask

// ============================================================================
// Six packets into the idle set
// ============================================================================

// verilog_format: off
localparam int          BankSixCore      = 2;
localparam int          BankSixPkts      = 6;
localparam int          BankSixBytes     = 3840;
localparam int          BankSixFill      = 12;
localparam int          BankSixMin       = 1;
localparam int          BankSixHold      = 16;
localparam int          BankSixWake      = 57;
localparam int          BankHeldWake     = 48;
localparam int          BankIdleRun      = 100;
localparam int          BankShrinkWait   = 2000;
localparam int          BankLoneDelay    = 7;
localparam int          BankDeferRun     = 2;
localparam int          BankSweepRounds  = 5;
localparam int          BankSweepWake[BankSweepRounds] = '{40, 45, 52, 57, 63};
// verilog_format: on

int bank_phase;
int bank_hop;

// Packet k goes from channel k to port k of OM BankSixCore + 1 + k, so no
// packet takes the internal pair
function automatic int bank_six_om(int k);
  return (BankSixCore + 1 + k) % NumCores;
endfunction

function automatic longint bank_six_sent();
  longint sent;
  sent = 0;
  for (int l = 0; l < NumLinks; l++) sent += tx_data_cnt[BankSixCore][l];
  return sent;
endfunction

// Cycles from the slot start to the burst and the hop latency of the even
// fabric, from the plusargs
task automatic bank_six_settings();
  if (!$value$plusargs("bank_phase=%d", bank_phase)) bank_phase = 0;
  if (!$value$plusargs("bank_hop=%d", bank_hop)) bank_hop = 4;
endtask

// A standing allowance for class 0 alone, with W + A(0) kept at most 63
task automatic bank_six_allow();
  int allow;
  if ($value$plusargs("bank_allow=%d", allow)) begin
    if (CrdFreeWindow + allow > 63) apb_write_all(RegCrdWindow, 32'(63 - allow));
    apb_write_all(RegCrdAllow, 32'(allow));
    crd_allow[0] = allow;
    for (int c = 1; c < NumCls; c++) crd_allow[c] = 0;
    if (allow > crd_allow_max[0]) crd_allow_max[0] = allow;
    $display("  CRD_ALLOW %0d for class 0, 0 for the others", allow);
  end
endtask

// Bank sleep on with the given wake, then at least 100 idle slots and
// every core back at bank 0 alone
task automatic bank_six_idle(int wake);
  bank_configure(wake, BankSixFill, BankSixMin, BankSixHold);
  commit_all();
  wait_slots(BankIdleRun);
  bank_wait_floor(BankSixMin, BankIdleWait, "after the idle time");
  pwr_check_idle_set("before the burst");
endtask

// Six channels start their packets in one cycle, at the full beat rate
task automatic bank_six_burst();
  src_gap_pct = 0;
  bank_watch_start();
  next_slot();
  wait_cycles(bank_phase);
  for (int k = 0; k < BankSixPkts; k++)
    void'(sb_offer(BankSixCore, k, bank_six_om(k), k, 0, BankSixBytes));
  bank_wait_arrived(BankArriveSlots);
  bank_mon_on = 0;
endtask

// Departure slots that the model gives each join group (core, VOQ, arrival
// slot), oldest first, with the grants and appends of the run
function automatic void bank_model_slots(ref int pred[longint][$]);
  mqv_dis_model_pkg::mqv_dis_model model;
  mqv_model_pkg::dep_t             d;
  int                              next_arrival;
  int                              next_grant  [NumCores];
  int                              next_append [NumCores];
  model = new(NumCores);
  for (int c = 0; c < NumCores; c++)
  for (int p = 0; p < NumChans; p++) model.set_quantum(c, p, quantum[c][p]);
  dis_model_setup(model);
  model.credit.enabled = crd_built;
  for (int c = 0; c < NumCores; c++) begin
    next_grant[c]  = 0;
    next_append[c] = 0;
  end
  next_arrival = 0;
  for (int slot = first_slot; slot <= slot_i; slot++) begin
    sb_model_feed(model, slot, next_arrival, next_grant, next_append);
    model.step(slot);
    while (model.pop_departure(d)) begin
      int unsigned id;
      id = int'(d.id);
      pred[{16'(d.core), 16'(voq_of.exists(id) ? voq_of[id] : -1),
            32'(arr_slot_of.exists(id) ? arr_slot_of[id] : -1)}].push_back(d.slot);
    end
  end
  foreach (pred[key]) pred[key].sort();
endfunction

// BANK_WAKE of each round from its first slot, for tests that change it
int bank_round_from[$];
int bank_round_wake[$];

function automatic int bank_wake_at(int slot, int wake);
  foreach (bank_round_from[r]) if (slot >= bank_round_from[r]) wake = bank_round_wake[r];
  return wake;
endfunction

// A delayed join moves a whole packet, and from its join on the group picks
// in every slot in which it has an eligible VOQ and the read budget does not
// defer it, at most two slots in a row. The model therefore gets each packet
// at the arrival slot that its first departure shows. Each cell must then
// leave no earlier than the model gives, and at most two slots later than
// the cell before it does against the model. The first cell of a packet
// into an idle group leaves within L + 2 slots of the slot that section 6
// gives it.
function automatic void bank_check_picks(string what, int wake);
  arrival_t    saved    [$];
  arrival_t    moved    [$];
  int          first_dep[int unsigned];
  int          seen     [longint][$];
  int          by_arr   [longint][$];
  int          by_join  [longint][$];
  int unsigned id;
  longint      early;
  longint      gaps;
  longint      first_late;
  int          worst;
  int          shown;

  for (int c = 0; c < NumCores; c++)
  for (int l = 0; l < NumLinks; l++)
  foreach (obs_q[c][l][k]) begin
    seen[{16'(c), 16'(obs_q[c][l][k].voq), 32'(obs_q[c][l][k].arrival)}].push_back(
        obs_q[c][l][k].slot);
    if (obs_q[c][l][k].index != 0) continue;
    id = obs_q[c][l][k].id;
    if (!first_dep.exists(id) || obs_q[c][l][k].slot < first_dep[id])
      first_dep[id] = obs_q[c][l][k].slot;
  end
  bank_model_slots(by_arr);

  // Arrivals moved to their joins, kept in slot order
  saved = arrival_list;
  foreach (saved[k]) begin
    arrival_t entry;
    int       at;
    entry = saved[k];
    if (first_dep.exists(entry.id) &&
        first_dep[entry.id] - BankLoneDelay > entry.pkt.arrival_slot)
      entry.pkt.arrival_slot = first_dep[entry.id] - BankLoneDelay;
    at = moved.size();
    while (at > 0 && moved[at-1].pkt.arrival_slot > entry.pkt.arrival_slot) at--;
    moved.insert(at, entry);
  end
  arrival_list = moved;
  bank_model_slots(by_join);
  arrival_list = saved;

  early      = 0;
  gaps       = 0;
  first_late = 0;
  worst      = 0;
  shown      = 0;
  foreach (seen[key]) begin
    int delay;
    int prior;
    seen[key].sort();
    if (!by_join.exists(key) || !by_arr.exists(key) || by_join[key].size() != seen[key].size() ||
        by_arr[key].size() != seen[key].size()) begin
      fail($sformatf("%s: core %0d voq %0d arrival %0d: %0d cells seen, model %0d", what,
                     key[63:48], 16'(key[47:32]), int'(key[31:0]), seen[key].size(),
                     by_join.exists(key) ? by_join[key].size() : 0));
      continue;
    end
    if (seen[key][0] - by_arr[key][0] >
        pwr_late_bound(bank_wake_at(int'(key[31:0]), wake)) + BankDeferRun)
      first_late++;
    prior = 0;
    foreach (seen[key][n]) begin
      delay = seen[key][n] - by_join[key][n];
      if (delay > worst) worst = delay;
      if (delay < 0) early++;
      if (delay - prior > BankDeferRun) begin
        gaps++;
        if (shown++ < BankRefuseShow)
          $display("    core %0d voq %0d arrival %0d: cell %0d left in slot %0d, %0d slots after the model from the join, %0d for the cell before",
                   key[63:48], 16'(key[47:32]), int'(key[31:0]), n, seen[key][n], delay, prior);
      end
      prior = delay;
    end
  end

  $display("  %s: cells at most %0d slots after the model from their join, %0d earlier, %0d more than %0d slots later than the cell before",
           what, worst, early, gaps, BankDeferRun);
  check_eq(early, 0, $sformatf("%s: cells earlier than picks from their packet's join allow", what));
  check_eq(gaps, 0, $sformatf(
           "%s: cells more than %0d deferred slots later than the cell before", what,
           BankDeferRun));
  check_eq(first_late, 0, $sformatf(
           "%s: first cells of packets more than L + %0d slots after the model", what,
           BankDeferRun));
endfunction

// First and last departure of each link of the source core
function automatic void bank_show_links(string what);
  for (int l = 0; l < NumLinks; l++) begin
    if (obs_q[BankSixCore][l].size() == 0) continue;
    $display("  %s: core %0d link %0d sent %0d cells in slots %0d to %0d", what, BankSixCore, l,
             obs_q[BankSixCore][l].size(), obs_q[BankSixCore][l][0].slot,
             obs_q[BankSixCore][l][obs_q[BankSixCore][l].size()-1].slot);
  end
endfunction

// Every packet delivered and none refused
task automatic bank_check_delivered(string what);
  longint refused;
  sb_final_accounting(0);
  refused = 0;
  for (int c = 0; c < cores_n; c++) for (int ch = 0; ch < ports_n; ch++) refused += acc_no_tx[c][ch];
  check_eq(refused, 0, $sformatf("%s: packets refused at admission", what));
  check_eq(n_delivered, n_offered, $sformatf("%s: packets delivered against packets offered", what));
endtask

// Six 16-cell packets burst into bank 0 alone with BANK_WAKE 57, so the set
// grows to three banks while two of them wake. With +bank_allow=16 every OM
// has granted each packet in full before it arrives, and +bank_hop puts the
// run on the even fabric.
task automatic test_pwr_banks_six_burst();
  bank_six_settings();
  if ($test$plusargs("bank_hop")) bank_even_fabric(0);
  bank_six_allow();
  set_sinks(100, 100);
  first_slot = slot_i;
  bank_six_idle(BankSixWake);
  bank_six_burst();
  bank_check_channels("burst", NumCores'(1) << BankSixCore);
  drain(20_000, 3_000);
  bank_show_links("burst");
  bank_check_picks("burst", BankSixWake);
  bank_check_delivered("burst");
  finish_checks(0, 7'h40, 7'h00, 0);
endtask

// The burst of test_pwr_banks_six_burst once for each BANK_WAKE of the
// sweep. The first cells are held to the L of the largest wake.
task automatic test_pwr_banks_wake_sweep();
  int widest;
  bank_six_settings();
  bank_six_allow();
  set_sinks(100, 100);
  first_slot = slot_i;
  widest     = 0;
  for (int round = 0; round < BankSweepRounds; round++) begin
    if (BankSweepWake[round] > widest) widest = BankSweepWake[round];
    bank_six_idle(BankSweepWake[round]);
    bank_six_burst();
    bank_check_channels($sformatf("BANK_WAKE %0d", BankSweepWake[round]),
                        NumCores'(1) << BankSixCore);
    drain(20_000, 3_000);
  end
  bank_check_picks("sweep", widest);
  bank_check_delivered("sweep");
  finish_checks(0, 7'h40, 7'h00, 0);
endtask

// Both hops of every link take bank_hop slots, so grants that the OMs make
// in one slot reach the source in one slot. The chassis reset applies the
// fabric, and a standing allowance to be cleared is cleared before the first
// slot start.
task automatic bank_even_fabric(bit no_allow);
  fe_first_hop_slots = bank_hop;
  fabric_skew(bank_hop, 0);
  dis_refabric_reset();
  if (no_allow) begin
    crd_set_allow(0);
    apb_write_all(RegCommit, 32'h0);
  end
  wait_synced();
endtask

// The six OMs grant nothing (port cap 0, no standing allowance) until the
// packets are stored and the set is back at bank 0 alone, and then all six
// take their reset cap in one slot
task automatic test_pwr_banks_six_held();
  logic   [31:0] status;
  longint        sent;
  int            waited;
  bank_six_settings();
  bank_even_fabric(1);
  set_sinks(100, 100);
  for (int k = 0; k < BankSixPkts; k++) apb_write(bank_six_om(k), RegEgrPortCap, 32'd0);
  first_slot = slot_i;
  bank_six_idle(BankHeldWake);
  sent = bank_six_sent();
  bank_six_burst();
  bank_check_channels("held", NumCores'(1) << BankSixCore);

  // Set back at its floor
  waited = 0;
  do begin
    wait_slots(8);
    waited += 8;
    apb_read(BankSixCore, RegPwrStatus, status);
  end while (status[30:28] != 3'd0 && waited < BankShrinkWait);
  $display("  held: PWR_STATUS %08h of core %0d %0d slots after the packets arrived", status,
           BankSixCore, waited);
  check_eq(status[30:28] + 1, BankSixMin, "held: active set size before the grants");
  check_eq(bank_six_sent() - sent, 0, "held: DATA cells sent before the grants");

  // Grants of all six OMs
  for (int k = 0; k < BankSixPkts; k++)
    apb_write(bank_six_om(k), RegEgrPortCap, 32'(EbufCells / 4));
  commit_all();
  drain(20_000, 3_000);
  bank_show_links("held");
  bank_check_picks("held", BankHeldWake);
  bank_check_delivered("held");
  finish_checks(0, 7'h40, 7'h00, 0);
endtask

// ============================================================================
// Cells gathered in bank 0 for credits
// ============================================================================

// verilog_format: off
localparam int          BankStageChan    = 0;
localparam int          BankStageBytes   = 9600;
localparam int          BankStageGapMin  = 10;
localparam int          BankStageGapMax  = 40;
localparam int          BankStageRest    = 120;
localparam int          BankStageLead    = 24;
localparam int          BankStageLoadMin = 8;
localparam int          BankStageLoadMax = 27;
localparam logic [31:0] BankStageLoadOff = 32'h0004_3FFF;
localparam logic [31:0] BankStageLoadOn  = 32'h0004_0008;
localparam int          BankStageRun     = 3;
localparam int          BankStageShow    = 5;
localparam int          BankStageRounds  = 3;
localparam int          BankStageWake[BankStageRounds] = '{16, 40, 63};
// verilog_format: on

// Dequeue handshakes of the source core by VOQ, and the shift of every
// discharge slot that the fabric applied
bit     bank_pick_on = 0;
longint bank_pick_cycle  [int] [$];
bit     bank_pick_stage  [int] [$];
int     bank_route       [int];

always @(posedge clk_i) begin
  if (bank_pick_on) begin
    for (int g = 0; g < NumCores; g++) begin
      if (tb_mqv_chassis.deq_fire[BankSixCore][g]) begin
        bank_pick_cycle[int'(tb_mqv_chassis.deq[BankSixCore][g].voq)].push_back(cycle_i);
        bank_pick_stage[int'(tb_mqv_chassis.deq[BankSixCore][g].voq)].push_back(
            tb_mqv_chassis.deq[BankSixCore][g].discharge);
      end
    end
    if (phase_i == 2 && fe_route_of(0, slot_i) >= 0) bank_route[slot_i] = fe_route_of(0, slot_i);
  end
end

// A failed assertion of the RTL would stop the run before the test's own
// checks. The limit is raised so that the run goes on, and the failures
// that Verilator counted are checked at the end.
function automatic void bank_assert_keep_going();
  $c("Verilated::threadContextp()->errorLimit(1000000);");
endfunction

function automatic int bank_assert_failures();
  return $c32("Verilated::threadContextp()->errorCount()");
endfunction

// Discharge slot toward om that a staging handshake in cycle belongs to, or
// -1. Staging runs from phase 2 of slot T - 6 for eight cycles, so the
// handshake falls in slot T - 6 to T - 4, or in T - 3 where the buffer held
// it.
function automatic int bank_stage_target(longint cycle, int om);
  int shift;
  int slot;
  shift = (om - BankSixCore + NumCores) % NumCores;
  slot  = int'(cycle / CyclesPerSlot);
  for (int ahead = 4; ahead <= 6; ahead++)
  if (bank_route.exists(slot + ahead) && bank_route[slot+ahead] == shift) return slot + ahead;
  if (bank_route.exists(slot + 3) && bank_route[slot+3] == shift) return slot + 3;
  return -1;
endfunction

// Every VOQ picks its oldest cell, so the n-th handshake of a VOQ takes its
// n-th cell. A staged cell must leave in its discharge slot (interface
// section 12.5) and a static pick of slot p in slot p + 4 (section 6.3).
// A static request is presented in phase 3 of its slot, and a handshake
// that the buffer holds into the next slot still counts for that slot.
function automatic void bank_check_departs(string what);
  int          dep_slot   [longint];
  int unsigned ids        [int]          [$];
  int          bytes      [int unsigned];
  int          voq;
  longint      staged;
  longint      statics;
  longint      staged_bad;
  longint      static_bad;
  longint      unsent;
  longint      orphan;
  longint      unpicked;
  longint      extra;
  int          shown;

  for (int l = 0; l < NumLinks; l++)
  foreach (obs_q[BankSixCore][l][k])
  dep_slot[{
    32'(obs_q[BankSixCore][l][k].id), 32'(obs_q[BankSixCore][l][k].index)
  }] = obs_q[BankSixCore][l][k].slot;
  foreach (arrival_list[k]) begin
    if (arrival_list[k].pkt.src != BankSixCore) continue;
    voq = voq_flat(arrival_list[k].pkt.om, arrival_list[k].pkt.port, arrival_list[k].pkt.cls);
    ids[voq].push_back(arrival_list[k].id);
    bytes[arrival_list[k].id] = arrival_list[k].pkt.bytes;
  end

  staged     = 0;
  statics    = 0;
  staged_bad = 0;
  static_bad = 0;
  unsent     = 0;
  orphan     = 0;
  unpicked   = 0;
  extra      = 0;
  shown      = 0;
  foreach (ids[v]) begin
    int n;
    n = 0;
    foreach (ids[v][k]) begin
      for (int index = 0; index < cells_of(bytes[ids[v][k]]); index++) begin
        longint cycle;
        int     pick;
        int     target;
        longint key;
        if (!bank_pick_cycle.exists(v) || n >= bank_pick_cycle[v].size()) begin
          unpicked++;
          continue;
        end
        cycle = bank_pick_cycle[v][n];
        key   = {32'(ids[v][k]), 32'(index)};
        if (!dep_slot.exists(key)) begin
          unsent++;
          if (shown++ < BankStageShow)
            $display(
                "    VOQ %0d.%0d.%0d cell %0d of packet %0d: %s pick in cycle %0d, never sent",
                v / 32,
                (v % 32) / 4,
                v % 4,
                index,
                ids[v][k],
                bank_pick_stage[v][n] ? "staging" : "static",
                cycle
            );
        end else if (bank_pick_stage[v][n]) begin
          staged++;
          target = bank_stage_target(cycle, v / 32);
          if (target < 0) begin
            orphan++;
            if (shown++ < BankStageShow)
              $display(
                  "    VOQ %0d.%0d.%0d cell %0d of packet %0d: staging pick in cycle %0d with no discharge slot toward OM %0d 3 to 6 slots on, sent in slot %0d",
                  v / 32,
                  (v % 32) / 4,
                  v % 4,
                  index,
                  ids[v][k],
                  cycle,
                  v / 32,
                  dep_slot[key]
              );
          end else if (dep_slot[key] != target) begin
            staged_bad++;
            if (shown++ < BankStageShow)
              $display(
                  "    VOQ %0d.%0d.%0d cell %0d of packet %0d: staged in cycle %0d for discharge slot %0d, sent in slot %0d",
                  v / 32,
                  (v % 32) / 4,
                  v % 4,
                  index,
                  ids[v][k],
                  cycle,
                  target,
                  dep_slot[key]
              );
          end
        end else begin
          statics++;
          pick = int'((cycle + 1) / CyclesPerSlot) - 1;
          if (dep_slot[key] != pick + 4) begin
            static_bad++;
            if (shown++ < BankStageShow)
              $display(
                  "    VOQ %0d.%0d.%0d cell %0d of packet %0d: picked in slot %0d (cycle %0d), sent in slot %0d",
                  v / 32,
                  (v % 32) / 4,
                  v % 4,
                  index,
                  ids[v][k],
                  pick,
                  cycle,
                  dep_slot[key]
              );
          end
        end
        n++;
      end
    end
    if (bank_pick_cycle.exists(v) && bank_pick_cycle[v].size() > n)
      extra += bank_pick_cycle[v].size() - n;
  end

  $display(
      "  %s: core %0d made %0d staging and %0d static picks, %0d cells never picked, %0d picks beyond the cells",
      what, BankSixCore, staged, statics, unpicked, extra);
  check_eq(staged_bad, 0, $sformatf(
           "%s: staged cells of core %0d sent outside their discharge slot", what, BankSixCore));
  check_eq(
      orphan, 0, $sformatf(
      "%s: staging picks of core %0d without a discharge slot toward their OM", what, BankSixCore
      ));
  check_eq(static_bad, 0, $sformatf(
           "%s: picked cells of core %0d sent in another slot than p + 4", what, BankSixCore));
  check_eq(unsent, 0, $sformatf("%s: picked cells of core %0d never sent", what, BankSixCore));
  check_eq(unpicked + extra, 0, $sformatf(
           "%s: cells of core %0d never picked or picks without a cell", what, BankSixCore));
endfunction

// Holes in the pair_seq of the source core at its TX ports and its staged
// cells dropped at TX, both 0 with every link enabled throughout
task automatic bank_check_holes(string what);
  longint holes;
  longint dropped;
  read_counters();
  holes   = 0;
  dropped = 0;
  for (int d = 0; d < cores_n; d++) holes += tx_gap_cells[BankSixCore][d];
  for (int l = 0; l < ports_n; l++) dropped += ctr_lnk[BankSixCore][l][LnkStageDrop];
  check_eq(holes, 0, $sformatf("%s: pair_seq holes at the TX ports of core %0d", what, BankSixCore
           ));
  check_eq(dropped, 0, $sformatf("%s: LNK_STAGE_DROP of core %0d", what, BankSixCore));
endtask

// Discharge slots of the fabric from slot from on, with the runs of three
// toward the six OMs that the case needs
task automatic bank_stage_runs(string what, int from);
  int     run;
  int     runs;
  int     last;
  int     shift;
  int     count;
  longint value;
  string  list;
  run   = 0;
  runs  = 0;
  last  = -2;
  count = 0;
  list  = "";
  foreach (bank_route[slot]) begin
    if (slot < from) continue;
    shift = bank_route[slot];
    count++;
    if (count <= 24) list = {list, $sformatf(" %0d/%0d", slot, shift)};
    if (shift >= 1 && shift <= BankSixPkts && slot == last + 1) run++;
    else run = (shift >= 1 && shift <= BankSixPkts) ? 1 : 0;
    if (run == BankStageRun) runs++;
    last = slot;
  end
  $display("  %s: %0d discharge slots from slot %0d (slot/shift):%s", what, count, from, list);
  check(runs > 0, $sformatf("%s: no three discharge slots in a row toward the six OMs", what));
  read_ctr48(BankSixCore, RegDisLate, value);
  check_eq(value, 0, $sformatf("%s: DIS_LATE of core %0d", what, BankSixCore));
endtask

// Step 1 of a round: the six OMs grant nothing, one channel of the source
// core sends one 40-cell packet to each of them, 10 to 40 slots apart, and
// 120 slots after the last one bank 0 alone is awake. Each round uses the
// next class, because the allowance of a round leaves 15 credits in every
// VOQ of its class.
task automatic bank_stage_hold(int round, bit sleep_off);
  logic   [31:0] status;
  longint        sent;
  string         what;
  what = $sformatf("round %0d", round);
  for (int k = 0; k < BankSixPkts; k++) apb_write(bank_six_om(k), RegEgrPortCap, 32'd0);
  crd_set_allow(0);
  bank_six_idle(BankStageWake[round]);
  if (sleep_off) begin
    apb_write_all(RegPwrCtrl, 32'd0);
    commit_all();
  end

  sent        = bank_six_sent();
  src_gap_pct = 0;
  bank_watch_start();
  for (int k = 0; k < BankSixPkts; k++) begin
    void'(sb_offer(BankSixCore, BankStageChan, bank_six_om(k), k, round, BankStageBytes));
    if (k < BankSixPkts - 1) wait_slots($urandom_range(BankStageGapMax, BankStageGapMin));
  end
  bank_wait_arrived(BankArriveSlots);
  bank_mon_on = 0;
  bank_check_channels(what, NumCores'(1) << BankSixCore);

  wait_slots(BankStageRest);
  apb_read(BankSixCore, RegPwrStatus, status);
  $display("  %s: PWR_STATUS %08h of core %0d %0d slots after the packets", what, status,
           BankSixCore, BankStageRest);
  if (!sleep_off)
    check(status[15:8] == 8'h01 && status[30:28] == 3'd0, $sformatf(
          "%s: core %0d banks awake %02h, set size %0d, %0d slots after the packets, expected bank 0 alone",
          what,
          BankSixCore,
          status[15:8],
          status[30:28] + 1,
          BankStageRest
          ));
  check_eq(bank_six_sent() - sent, 0, $sformatf("%s: DATA cells sent before the grants", what));
endtask

// Every core applies its shadows in the slot returned, 24 slots ahead, and
// the task returns in that slot so that a later commit can follow it closely
task automatic bank_commit_at(output int applied);
  apb_cmd_t cmd;
  apb_res_t res;
  applied   = slot_i + 1 + 24;
  cmd.write = 1;
  cmd.addr  = RegCommit;
  for (int c = 0; c < cores_n; c++) begin
    cmd.data = 32'h0001_0000 | 32'((applied - sync_base[c]) & 16'hFFFF);
    apb_cmd_q[c].push_back(cmd);
  end
  for (int c = 0; c < cores_n; c++) apb_wait(c, res);
  while (slot_i < applied) next_slot();
endtask

// Step 2: the six OMs take their reset cap back in one commit, with the
// allowance of +stage_allow (0 if absent) in the round's class. Returns the
// slot of the commit.
task automatic bank_stage_grant(int round, output int applied);
  int allow;
  if (!$value$plusargs("stage_allow=%d", allow)) allow = 0;
  $display("  round %0d: CRD_ALLOW %0d in class %0d with the grants", round, allow, round);
  for (int k = 0; k < BankSixPkts; k++)
    apb_write(bank_six_om(k), RegEgrPortCap, 32'(EbufCells / 4));
  apb_write_all(RegCrdAllow, 32'(allow) << (8 * round));
  for (int c = 0; c < NumCls; c++) crd_allow[c] = (c == round) ? allow : 0;
  if (allow > crd_allow_max[round]) crd_allow_max[round] = allow;
  bank_commit_at(applied);
endtask

// Discharge settings of the staging cases: the lead, the chassis latency,
// LOAD_THRESH 0 in the cores other than the source and LOAD_ON 16383 in the
// source. TX holes are counted once at the end.
task automatic bank_stage_setup();
  int applied;
  tx_gaps_ok = 1;
  apb_write_all(RegArbMaxLat, 32'(2 * bank_hop + 1));
  apb_write_all(RegArbLead, 32'(BankStageLead));
  for (int x = 0; x < cores_n; x++)
    apb_write(x, RegLoadThresh, (x == BankSixCore) ? BankStageLoadOff : 32'd0);
  dis_commit_all(applied);
  cfg_lead_changes.push_back('{slot: applied, lead: BankStageLead});
endtask

// Case of the staging picks. The cores other than the source hold
// LOAD_THRESH 0, so their rows are full on every OM without a discharge
// pending. The source holds a LOAD_ON of 16383, so its row stays 0 until
// its reset thresholds return 8 to 27 slots after the grants, when most of
// the grants have come. The arbiter core then orders in-time discharge
// slots toward the six OMs, in runs of up to three, with a lead of 24 slots
// while the cells are held in bank 0. With +bank_control bank sleep is
// switched off before the packets.
task automatic test_pwr_banks_six_stage();
  int granted;
  int load_at;
  bit control;
  control = $test$plusargs("bank_control");
  bank_six_settings();
  bank_even_fabric(1);
  bank_assert_keep_going();
  set_sinks(100, 100);

  // A staged cell that misses its queue leaves a pair_seq hole behind it.
  // The monitor counts the holes instead of failing on each cell, so that
  // the checks below report them once each.
  bank_stage_setup();
  first_slot   = slot_i;
  bank_pick_on = 1;

  for (int round = 0; round < BankStageRounds; round++) begin
    bank_stage_hold(round, control);
    bank_stage_grant(round, granted);
    load_at = granted + $urandom_range(BankStageLoadMax, BankStageLoadMin);
    apb_write(BankSixCore, RegLoadThresh, BankStageLoadOn);
    apb_write(BankSixCore, RegCommit,
              32'h0001_0000 | 32'((load_at - sync_base[BankSixCore]) & 16'hFFFF));
    $display("  round %0d: grants from slot %0d, row of core %0d from slot %0d", round, granted,
             BankSixCore, load_at);
    drain(20_000, 3_000);
    bank_stage_runs($sformatf("round %0d, BANK_WAKE %0d", round, BankStageWake[round]), granted);
    apb_write(BankSixCore, RegLoadThresh, BankStageLoadOff);
  end

  bank_pick_on = 0;
  bank_show_links("staging");
  bank_check_departs("staging");
  bank_check_delivered("staging");
  bank_check_holes("staging");
  check_eq(bank_assert_failures(), 0, "staging: assertion failures of the RTL");
  finish_checks(0, 7'h40, 7'h00, 1);
endtask

// Case of bank sleep switched off. Steps 1 and 2 without discharge slots,
// with PWR_CTRL 0 committed just before the grants. The departures are held
// to the bound L of the model without the budget plus the deferred slots,
// and exactly to the model that takes the core's deferrals. With
// +bank_control bank sleep stays on.
task automatic test_pwr_banks_six_off();
  int granted;
  bit control;
  control = $test$plusargs("bank_control");
  bank_six_settings();
  bank_even_fabric(1);
  bank_assert_keep_going();
  set_sinks(100, 100);
  first_slot   = slot_i;
  bank_pick_on = 1;

  for (int round = 0; round < BankStageRounds; round++) begin
    bank_round_from.push_back(slot_i);
    bank_round_wake.push_back(BankStageWake[round]);
    bank_stage_hold(round, 0);
    if (!control) begin
      apb_write_all(RegPwrCtrl, 32'd0);
      commit_all();
    end
    bank_stage_grant(round, granted);
    drain(20_000, 3_000);
  end

  bank_pick_on = 0;
  bank_show_links("switched off");
  bank_check_departs("switched off");
  bank_check_picks("switched off", BankStageWake[0]);
  bank_check_delivered("switched off");
  check_eq(bank_assert_failures(), 0, "switched off: assertion failures of the RTL");
  finish_checks(0, 7'h40, 7'h00, 1);
endtask

// ============================================================================
// Cells gathered in one bank with bank sleep off
// ============================================================================

// verilog_format: off
localparam int          GatherHeadBytes   = 240;
localparam int          GatherTailBytes   = 1680;
localparam int          GatherTailClass   = 3;
localparam int          GatherStaticRound = 3;
localparam int          GatherStageRound  = 12;
localparam int          GatherSettle      = 40;
localparam int          GatherGrantWait   = 80;
localparam int          GatherHeadWait    = 60;
localparam int          GatherCommitAhead = 4;
localparam int          GatherOrderWait   = 100;
localparam int          GatherRunWindow   = 40;
localparam int          GatherRunsNeeded  = 2;
localparam logic [7:0]  GatherHoldMask    = 8'b0100_0001;
localparam logic [31:0] GatherClassWeight = 32'h0000_111F;
localparam logic [11:0] RegEgrClassWeight = 12'h0B0;
localparam int          GatherOm[BankSixPkts] = '{3, 4, 5, 6, 7, 1};
// verilog_format: on

function automatic int gather_link(int k);
  return (GatherOm[k] - BankSixCore + NumCores) % NumCores;
endfunction

// PWR_CTRL keeps its reset value of 0 throughout. The six OMs hold their
// grants (EGR_PORT_CAP 0, no standing allowance) and weight class 0 at 15.
// Channel 0 of core 2 then sends, once per round and for each OM k in turn,
// a one-cell class 0 packet and a seven-cell class 3 packet to port k. With
// one channel writing and no read in the buffer, the rotation of interface
// section 15.6 places cell n of the channel in bank (b + n) mod 8, so every
// class 0 cell of the run is held in one bank. OMs 0 and 2 are left out, so
// that link 6 keeps carrying the row of core 2 to the arbiter core.
task automatic gather_fill(int rounds);
  logic   [31:0] value;
  longint        sent;
  for (int c = 0; c < cores_n; c++) begin
    apb_read(c, RegPwrCtrl, value);
    check_eq(value, 0, $sformatf("core %0d: PWR_CTRL before the packets", c));
  end
  for (int k = 0; k < BankSixPkts; k++) begin
    apb_write(GatherOm[k], RegEgrPortCap, 32'd0);
    apb_write(GatherOm[k], RegEgrClassWeight, GatherClassWeight);
  end
  commit_all();

  sent        = bank_six_sent();
  src_gap_pct = 0;
  for (int round = 0; round < rounds; round++) begin
    for (int k = 0; k < BankSixPkts; k++) begin
      void'(sb_offer(BankSixCore, BankStageChan, GatherOm[k], k, 0, GatherHeadBytes));
      void'(sb_offer(BankSixCore, BankStageChan, GatherOm[k], k, GatherTailClass,
                     GatherTailBytes));
    end
  end
  bank_wait_arrived(BankArriveSlots);
  wait_slots(GatherSettle);
  check_eq(bank_six_sent() - sent, 0, "DATA cells sent before the grants");
endtask

// Commits TX_ENABLE of the source core a few slots ahead and returns in the
// slot of the commit
task automatic gather_links(bit [7:0] mask, output int applied);
  applied = slot_i + GatherCommitAhead;
  dis_commit_tx(BankSixCore, applied, mask);
  while (slot_i < applied) next_slot();
endtask

// A cap of one cell per class 0 packet lets each OM grant exactly its class 0
// cells, and the class 3 cells only once those have gone. Each OM sends its
// grant when its message pointer reaches the flow, which differs from pair to
// pair, so the static links of the six groups are disabled first and the
// grants are left 80 slots to arrive.
task automatic gather_grant(int heads);
  int applied;
  gather_links(GatherHoldMask, applied);
  for (int k = 0; k < BankSixPkts; k++) apb_write(GatherOm[k], RegEgrPortCap, 32'(heads));
  bank_commit_at(applied);
  $display("  grants of %0d cells per OM from slot %0d", heads, applied);
  wait_slots(GatherGrantWait);
  check_eq(bank_six_sent(), 0, "DATA cells sent while the static links are disabled");
endtask

task automatic gather_uncap();
  for (int k = 0; k < BankSixPkts; k++)
    apb_write(GatherOm[k], RegEgrPortCap, 32'(EbufCells / 4));
  commit_all();
endtask

// The class 0 cells are the only credited cells of a group until they have
// gone, so they are the first DATA cells of its static link. All six groups
// pick in the slot that enables their links, and a group that the read
// budget defers is deferred in at most two slots in a row, so each cell
// leaves one to three slots after the one before.
function automatic void gather_check_heads(string what, int heads);
  int bad;
  int first;
  int spread;
  bad    = 0;
  spread = 0;
  first  = -1;
  for (int k = 0; k < BankSixPkts; k++) begin
    int    link;
    int    prior;
    bit    ok;
    string list;
    link  = gather_link(k);
    prior = 0;
    ok    = obs_q[BankSixCore][link].size() >= heads;
    list  = "";
    for (int n = 0; n < heads && n < obs_q[BankSixCore][link].size(); n++) begin
      obs_cell_t entry;
      entry = obs_q[BankSixCore][link][n];
      list  = {list, $sformatf(" %0d/%0d", entry.slot, entry.voq % NumCls)};
      if (entry.voq % NumCls != 0) ok = 0;
      if (n > 0 && (entry.slot - prior < 1 || entry.slot - prior > BankDeferRun + 1)) ok = 0;
      if (n == 0 && first < 0) first = entry.slot;
      if (n == 0 && entry.slot != first) spread++;
      prior = entry.slot;
    end
    $display("  %s: link %0d to OM %0d, first %0d DATA cells (slot/class):%s", what, link,
             GatherOm[k], heads, list);
    if (!ok) bad++;
  end
  check_eq(spread, 0, $sformatf("%s: links whose first cell left after that of link %0d", what,
                                gather_link(0)));
  check_eq(bad, 0, $sformatf(
           "%s: links whose first %0d DATA cells are not class 0 one to three slots apart", what,
           heads));
endfunction

// Runs of three discharge slots toward the six OMs from the first one on,
// and the class 0 cells that staging picked
task automatic gather_stage_runs(string what, int from);
  int     run;
  int     runs;
  int     last;
  int     staged;
  longint value;
  string  list;
  run  = 0;
  runs = 0;
  last = -2;
  list = "";
  foreach (bank_route[slot]) begin
    int shift;
    bit toward;
    if (slot < from || slot >= from + GatherRunWindow) continue;
    shift  = bank_route[slot];
    toward = 0;
    for (int k = 0; k < BankSixPkts; k++) if (shift == gather_link(k)) toward = 1;
    list = {list, $sformatf(" %0d/%0d", slot, shift)};
    if (toward && slot == last + 1) run++;
    else run = toward ? 1 : 0;
    if (run == BankStageRun) runs++;
    last = slot;
  end
  staged = 0;
  foreach (bank_pick_stage[voq])
  if (voq % NumCls == 0) foreach (bank_pick_stage[voq][n]) staged += bank_pick_stage[voq][n];
  $display("  %s: discharge slots %0d to %0d (slot/shift):%s", what, from,
           from + GatherRunWindow - 1, list);
  $display("  %s: %0d runs of three toward the six OMs, %0d class 0 cells staged", what, runs,
           staged);
  check(runs >= GatherRunsNeeded, $sformatf(
        "%s: %0d runs of three discharge slots toward the six OMs within %0d slots, need %0d",
        what, runs, GatherRunWindow, GatherRunsNeeded));
  check(staged > 0, $sformatf("%s: no class 0 cell staged", what));
  read_ctr48(BankSixCore, RegDisLate, value);
  check_eq(value, 0, $sformatf("%s: DIS_LATE of core %0d", what, BankSixCore));
endtask

// Case of the static picks. Once every grant has come, one commit enables
// the six static links and strict priority makes the six groups pick their
// class 0 cells in the same three slots, six picks a slot on the one bank
// that holds them.
task automatic test_pwr_banks_gather_static();
  int applied;
  bank_six_settings();
  bank_even_fabric(1);
  bank_assert_keep_going();
  set_sinks(100, 100);
  first_slot   = slot_i;
  bank_pick_on = 1;

  gather_fill(GatherStaticRound);
  gather_grant(GatherStaticRound);
  gather_links(8'hFF, applied);
  $display("  gathered: static links enabled in slot %0d", applied);
  wait_slots(GatherHeadWait);
  gather_uncap();
  drain(20_000, 3_000);
  bank_pick_on = 0;

  bank_show_links("gathered");
  gather_check_heads("gathered", GatherStaticRound);
  bank_check_departs("gathered");
  bank_check_delivered("gathered");
  check_eq(bank_assert_failures(), 0, "gathered: assertion failures of the RTL");
  finish_checks(0, 7'h40, 7'h00, 0);
endtask

// Case of the staging picks, with twelve class 0 cells per OM. The cores
// other than the source hold LOAD_THRESH 0, so their rows are full on every
// OM without a discharge pending, and the source holds a LOAD_ON of 16383
// until every grant has come. Its reset thresholds then turn on its row
// toward the six OMs, and the arbiter core orders in-time discharge slots
// toward them, in runs of three, with a lead of 24 slots. The static links
// are enabled in the staging slot of the first, so the stagings of the runs
// and the static picks between them all take class 0 cells from the one
// bank.
task automatic test_pwr_banks_gather_stage();
  int first;
  int shift;
  bank_six_settings();
  bank_even_fabric(1);
  bank_assert_keep_going();
  set_sinks(100, 100);

  // Holes are counted once at the end, as in the six-packet staging case
  bank_stage_setup();
  first_slot   = slot_i;
  bank_pick_on = 1;

  gather_fill(GatherStageRound);
  gather_grant(GatherStageRound);
  apb_write(BankSixCore, RegLoadThresh, BankStageLoadOn);
  apb_write(BankSixCore, RegCommit,
            32'h0001_0000 | 32'((slot_i + GatherCommitAhead - sync_base[BankSixCore]) & 16'hFFFF));
  $display("  gathered staging: row of core %0d from slot %0d", BankSixCore,
           slot_i + GatherCommitAhead);

  // First discharge slot that the fabric holds
  first = -1;
  for (int n = 0; n < GatherOrderWait && first < 0; n++) begin
    next_slot();
    first = fe_next_discharge(slot_i, slot_i, shift);
  end
  check(first >= slot_i + GatherCommitAhead + 6, $sformatf(
        "gathered staging: first discharge slot %0d, too close to slot %0d", first, slot_i));
  if (first >= slot_i + GatherCommitAhead + 6) begin
    dis_commit_tx(BankSixCore, first - 6, 8'hFF);
    $display("  gathered staging: first discharge slot %0d (shift %0d), static links enabled in slot %0d",
             first, shift, first - 6);
  end
  wait_slots(GatherHeadWait);
  gather_uncap();
  drain(20_000, 3_000);
  bank_pick_on = 0;

  gather_stage_runs("gathered staging", first);
  bank_show_links("gathered staging");
  bank_check_departs("gathered staging");
  bank_check_delivered("gathered staging");
  bank_check_holes("gathered staging");
  check_eq(bank_assert_failures(), 0, "gathered staging: assertion failures of the RTL");
  finish_checks(0, 7'h40, 7'h00, 0);
endtask

// ============================================================================
// Selection
// ============================================================================

// Without a standing allowance from the first slot start, an OM would grant
// every idle flow its allowance before its port cap of 0 applies
task automatic bank_early(string name);
  if (name != "pwr_banks_mixed") return;
  crd_set_allow(0);
  apb_write_all(RegCommit, 32'h0);
endtask

task automatic bank_select(string name);
  case (name)
    "pwr_banks_mixed":      test_pwr_banks_mixed();
    "pwr_banks_random":     test_pwr_banks_random();
    "pwr_banks_idle_burst": test_pwr_banks_idle_burst();
    "pwr_banks_six_burst":  test_pwr_banks_six_burst();
    "pwr_banks_six_held":   test_pwr_banks_six_held();
    "pwr_banks_wake_sweep": test_pwr_banks_wake_sweep();
    "pwr_banks_six_stage":  test_pwr_banks_six_stage();
    "pwr_banks_six_off":    test_pwr_banks_six_off();
    "pwr_banks_gather_static": test_pwr_banks_gather_static();
    "pwr_banks_gather_stage":  test_pwr_banks_gather_stage();
    default:                fail($sformatf("no test named %s", name));
  endcase
endtask
