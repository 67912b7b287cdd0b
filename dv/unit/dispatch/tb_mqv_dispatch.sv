// ============================================================================
// tb_mqv_dispatch.sv : dispatcher unit test against a slot model
// ============================================================================

module tb_mqv_dispatch;
  import mqv_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int NumGroups = 8;
  localparam int NumPorts = 8;
  localparam int NumClasses = 4;
  localparam int Lag = 3;
  localparam int Depth = 4;
  localparam int CellCost = 240;
  localparam int DeficitMax = 16383;
  localparam int DeficitMin = -16384;
  localparam int HalfPeriod = 5;
  localparam int WatchdogCycles = 200000;
  localparam core_id_t CoreId = 3'd5;

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic                               clk;
  logic                               rst_n;
  mqv_rt_cfg_t                        cfg;
  logic                               synced;
  slot_t                              slot;
  logic          [          1:0]      phase;
  logic                               slot_start;
  logic          [          1:0]      enq_valid;
  mqv_enq_ev_t   [          1:0]      enq;
  logic          [NumGroups-1:0]      deq_valid;
  logic          [NumGroups-1:0]      deq_ready;
  mqv_deq_req_t  [NumGroups-1:0]      deq;
  logic          [NumGroups-1:0]      static_depart;
  logic          [NumGroups-1:0]      dis_depart;
  mqv_dec_view_t                      dec_view;
  logic          [NumGroups-1:0]      static_due;
  logic          [NumGroups-1:0][3:0] stage_owed;
  logic          [  NumVoqs-1:0][13:0] balance;
  logic          [NumGroups-1:0]      quiet;
  logic          [NumGroups-1:0]      group_eligible;
  logic          [          6:0]      deq_queued;

  mqv_dispatch #(
      .Cfg(MqvDefaultCfg)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .core_id_i         (CoreId),
      .synced_i          (synced),
      .slot_i            (slot),
      .slot_start_i      (slot_start),
      .enq_valid_i       (enq_valid),
      .enq_i             (enq),
      .deq_valid_o       (deq_valid),
      .deq_ready_i       (deq_ready),
      .deq_o             (deq),
      .deq_queued_i      (deq_queued),
      .tx_static_depart_i(static_depart),
      .tx_static_due_o   (static_due),
      .tx_dis_depart_i   (dis_depart),
      .dec_view_i        (dec_view),
      .pick_hold_i       (1'b0),
      .peer_restart_i    ('0),
      .peer_quiet_i      (quiet),
      .voq_balance_i     (balance),
      .voq_waiting_o     (),
      .voq_credit_o      (),
      .group_eligible_o  (group_eligible),
      .stage_owed_o      (stage_owed)
  );

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = ~clk;
  end

  // Slot timer stand-in; slot numbers run from reset, picks need synced
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= '0;
      slot  <= '0;
    end else begin
      phase <= phase + 2'd1;
      if (phase == 2'd3) begin
        slot <= slot + slot_t'(1);
      end
    end
  end

  assign slot_start = synced && (phase == 2'd0);

  // ==========================================================================
  // Checking
  // ==========================================================================

  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("watchdog expired");
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) begin
        $display("FAIL @%0d slot %0d: %s", cycle, slot, what);
      end
    end
  endtask

  // ==========================================================================
  // Reference model of visibility and picks
  // ==========================================================================

  typedef struct {
    int join_slot;
    int group;
    int port;
    int cls;
    int cells;
  } pending_t;

  typedef struct {
    int port;
    int cls;
    int link;
    int target;
  } staged_t;

  pending_t                 pending       [        $];
  int                       dis_shift     [int];
  int                       dis_from      [int];
  staged_t                  stage_exp     [NumGroups] [         $];
  int                       stage_busy    [NumGroups];
  int                       link_staged   [NumGroups] [         $];
  int                       stage_bursts;
  int                       stage_short;
  int                       stage_full;
  int                       stage_masked;
  int                       stage_seen;
  int                       waiting       [NumGroups] [  NumPorts] [NumClasses];
  int                       pointer       [NumGroups] [NumClasses];
  int                       deficit       [NumGroups] [NumClasses] [  NumPorts];
  int                       quantum       [ NumPorts];
  int                       outstanding   [NumGroups];
  int                       tx_queue      [NumGroups] [         $];
  int                       due_queue     [NumGroups] [         $];
  logic     [NumGroups-1:0] expect_due;
  int                       dues_seen;
  bit                       expect_valid  [NumGroups];
  bit                       expect_elig   [NumGroups];
  int                       elig_seen;
  int                       expect_port   [NumGroups];
  int                       expect_cls    [NumGroups];
  bit                       hold_link     [NumGroups];
  bit                       permit        [NumGroups];
  int                       defer_first;
  int                       defers;
  int                       wants;
  bit                       queued_random;

  // Staging under the read budget: the plan made at the snapshot, the picks
  // made so far and the DRR state after each planned pick
  int                       stage_start   [NumGroups];
  int                       stage_plan    [NumGroups];
  int                       stage_done    [NumGroups];
  bit                       stage_stopped [NumGroups];
  bit                       stage_shown   [NumGroups];
  int                       plan_port     [NumGroups] [         8];
  int                       plan_cls      [NumGroups] [         8];
  int                       snap_pointer  [NumGroups] [         9] [NumClasses];
  int                       snap_deficit  [NumGroups] [         9] [NumClasses] [NumPorts];
  int                       stage_refusals;
  int                       stage_undone;
  int                       stage_prior;

  // Buffer stand-in that reads one request per cycle in age order, as one
  // bank would, with the slot by which each read must be made
  typedef struct {
    int group;
    int deadline;
  } read_t;

  read_t                    bank_queue    [         $];
  bit                       one_bank;
  int                       bank_queue_max;
  int                       reads_checked;
  int                       reads_late;
  int                       abs_slot;
  longint                   cells_in;
  longint                   cells_out;
  int                       picks_renewed;
  int                       picks_kept;

  // Credit: the model holds the credit of each VOQ, the DUT sees the balance
  // of the events presented up to two cycles back
  int                       credit        [NumGroups] [  NumPorts] [NumClasses];
  int                       credit_new    [NumGroups] [  NumPorts] [NumClasses];
  int                       bal_acc       [  NumVoqs];
  int                       bal_late      [  NumVoqs];
  int                       bal_event     [  NumVoqs];
  int                       credit_mode;
  int                       credit_blocked;
  longint                   credit_granted;

  function automatic int clamp(int value);
    if (value > DeficitMax) return DeficitMax;
    if (value < DeficitMin) return DeficitMin;
    return value;
  endfunction

  function automatic void model_reset();
    pending.delete();
    foreach (waiting[g, p, c]) waiting[g][p][c] = 0;
    foreach (pointer[g, c]) pointer[g][c] = 0;
    foreach (deficit[g, c, p]) deficit[g][c][p] = 0;
    dis_shift.delete();
    dis_from.delete();
    foreach (outstanding[g]) begin
      stage_exp[g].delete();
      stage_busy[g] = -1;
      link_staged[g].delete();
      outstanding[g] = 0;
      tx_queue[g].delete();
      due_queue[g].delete();
      expect_valid[g] = 0;
      permit[g] = 1;
      stage_start[g] = -100;
      stage_plan[g] = 0;
      stage_done[g] = 0;
      stage_stopped[g] = 0;
      stage_shown[g] = 0;
    end
    bank_queue.delete();
    defer_first = 0;
    cells_in  = 0;
    cells_out = 0;
    foreach (credit[g, p, c]) begin
      credit[g][p][c]     = 0;
      credit_new[g][p][c] = 0;
    end
    foreach (bal_acc[v]) begin
      bal_acc[v]   = 0;
      bal_late[v]  = 0;
      bal_event[v] = 0;
    end
    credit_granted = 0;
    stage_prior    = 0;
  endfunction

  function automatic int voq_flat(int g, int p, int c);
    return g * NumPorts * NumClasses + p * NumClasses + c;
  endfunction

  // Grants of slot abs_slot, presented in its phase 0, count for the picks of
  // the next slot. Mode 0 keeps every VOQ well supplied, mode 1 gives single
  // credits now and then, mode 2 gives none.
  function automatic void model_grants();
    foreach (credit[g, p, c]) begin
      int amount;
      amount = 0;
      case (credit_mode)
        0: if (credit[g][p][c] + credit_new[g][p][c] < 64) amount = 64 - credit[g][p][c] - credit_new[g][p][c];
        1: if ($urandom_range(99) < 4) amount = $urandom_range(1, 3);
        default: amount = 0;
      endcase
      credit_new[g][p][c] += amount;
      bal_event[voq_flat(g, p, c)] += amount;
      credit_granted += amount;
    end
  endfunction

  function automatic bit has_cells(int g, int p, int c);
    return waiting[g][p][c] > 0;
  endfunction

  // A discharge slot t that the table holds at the start of slot abs_slot
  function automatic bit dis_known(int t);
    return dis_shift.exists(t) && dis_from[t] <= abs_slot;
  endfunction

  function automatic mqv_dec_entry_t dis_entry(int t);
    if (!dis_known(t)) return '0;
    return '{discharge: 1'b1, shift: 3'(dis_shift[t])};
  endfunction

  function automatic bit eligible(int g, int p, int c);
    return waiting[g][p][c] > 0 && credit[g][p][c] > 0;
  endfunction

  // One pick of group g by class priority and DRR; the VOQ must be eligible
  function automatic bit model_choose(int g, output int q, output int c);
    int p;
    bit any;
    c = -1;
    q = -1;
    for (int k = NumClasses - 1; k >= 0; k--) begin
      any = 0;
      for (int port = 0; port < NumPorts; port++) any |= eligible(g, port, k);
      if (any) c = k;
    end
    if (c < 0) return 0;
    p = pointer[g][c];
    if (eligible(g, p, c) && deficit[g][c][p] > 0) begin
      q = p;
      picks_kept++;
    end else begin
      for (int k = 1; k <= NumPorts && q < 0; k++) begin
        if (eligible(g, (p + k) % NumPorts, c)) q = (p + k) % NumPorts;
      end
      deficit[g][c][q] = clamp(deficit[g][c][q] + quantum[q]);
      pointer[g][c] = q;
      picks_renewed++;
    end
    waiting[g][q][c]--;
    credit[g][q][c]--;
    deficit[g][c][q] = clamp(deficit[g][c][q] - CellCost);
    if (!has_cells(g, q, c)) deficit[g][c][q] = 0;
    cells_out++;
    return 1;
  endfunction

  // Group g would pick in slot abs_slot, before the read budget
  function automatic bit model_wants(int g);
    bit any;
    if (quiet[g]) return 0;
    if (outstanding[g] >= Depth) return 0;
    if (!cfg.tx_enable[(g-int'(CoreId)+NumGroups)%NumGroups]) return 0;
    if (dis_known(abs_slot + 4)) return 0;
    if (stage_busy[g] >= abs_slot) return 0;
    any = 0;
    for (int p = 0; p < NumPorts; p++) begin
      for (int c = 0; c < NumClasses; c++) any |= eligible(g, p, c);
    end
    return any;
  endfunction

  // Read budget: the first groups from the one deferred last, as many as
  // eight less the requests ahead
  function automatic void model_budget(int ahead);
    int budget;
    int rank;
    int first;
    budget = 8 - ahead;
    rank   = 0;
    first  = -1;
    for (int k = 0; k < NumGroups; k++) begin
      int g;
      g = (defer_first + k) % NumGroups;
      permit[g] = 1;
      if (model_wants(g)) begin
        wants++;
        if (rank >= budget) begin
          permit[g] = 0;
          defers++;
          if (first < 0) first = g;
        end
        rank++;
      end
    end
    if (first >= 0) defer_first = first;
  endfunction

  // Static pick of one group in slot abs_slot, on the state at the slot start
  function automatic void model_pick(int g);
    int q;
    int c;
    expect_valid[g] = 0;
    if (!permit[g]) return;
    if (!model_wants(g)) return;
    if (!model_choose(g, q, c)) return;
    expect_valid[g] = 1;
    expect_port[g]  = q;
    expect_cls[g]   = c;
    outstanding[g]++;
    tx_queue[g].push_back(abs_slot);
    due_queue[g].push_back(abs_slot);
  endfunction

  // Staging of the in-time discharge slot t = abs_slot + 6: up to eight
  // picks on the cells joined by now, pick k to the k-th enabled link
  function automatic void model_stage(int t);
    int g;
    int links[$];
    int q;
    int c;
    int n;
    g = (int'(CoreId) + dis_shift[t]) % NumGroups;
    for (int l = 0; l < NumGroups; l++) begin
      if (cfg.tx_enable[l]) links.push_back(l);
    end
    n = 0;
    snap_pointer[g][0] = pointer[g];
    snap_deficit[g][0] = deficit[g];
    while (n < 8 && n < links.size() && model_choose(
        g, q, c
    )) begin
      stage_exp[g].push_back('{q, c, links[n], t});
      plan_port[g][n] = q;
      plan_cls[g][n]  = c;
      n++;
      snap_pointer[g][n] = pointer[g];
      snap_deficit[g][n] = deficit[g];
    end
    stage_busy[g]    = abs_slot + 1;
    stage_start[g]   = 4 * abs_slot + 2;
    stage_plan[g]    = n;
    stage_done[g]    = 0;
    stage_stopped[g] = 0;
    stage_bursts++;
    if (n > 0 && n < 8 && n < links.size()) stage_short++;
    if (n == 8) stage_full++;
    if (links.size() < 8 && n > 0) stage_masked++;
  endfunction

  // A staging ended after `done` picks gives back the planned picks after
  // them, and the group's DRR state returns to its value after `done` picks
  function automatic void model_stage_end(int g);
    int done;
    done = stage_done[g];
    for (int k = done; k < stage_plan[g]; k++) begin
      waiting[g][plan_port[g][k]][plan_cls[g][k]]++;
      credit[g][plan_port[g][k]][plan_cls[g][k]]++;
      cells_out--;
      void'(stage_exp[g].pop_back());
      stage_undone++;
    end
    pointer[g] = snap_pointer[g][done];
    deficit[g] = snap_deficit[g][done];
    stage_plan[g] = done;
  endfunction

  // Every cycle: requests ahead, static picks in phase 2, and the staging
  // picks that fit. A staged read must be made by phase 2 of slot T - 2,
  // 15 cycles after the first staging request. The staging limit counts the
  // queued and presented requests of the cycle before beside those presented
  // now.
  function automatic void model_cycle();
    int now;
    int ahead;
    int stage_ahead;
    int staging;
    int shown;
    now     = 4 * abs_slot + int'(phase);
    staging = 0;
    shown   = 0;
    for (int g = 0; g < NumGroups; g++) begin
      if (now >= stage_start[g] && now < stage_start[g] + 8) staging++;
      if (stage_shown[g]) shown++;
      if (phase == 2'd3 && expect_valid[g]) shown++;
    end
    ahead       = int'(deq_queued) + shown + staging;
    stage_ahead = stage_prior + shown + staging;
    stage_prior = int'(deq_queued) + shown;
    if (phase == 2'd2 && synced) begin
      model_budget(ahead);
      for (int g = 0; g < NumGroups; g++) model_pick(g);
    end
    for (int g = 0; g < NumGroups; g++) begin
      int j;
      stage_shown[g] = 0;
      j = now - stage_start[g];
      if (j < 0 || j > 7 || stage_stopped[g]) continue;
      if (stage_ahead + j > 16) begin
        stage_stopped[g] = 1;
        stage_refusals++;
        model_stage_end(g);
      end else if (stage_done[g] < stage_plan[g]) begin
        stage_done[g]++;
        stage_shown[g] = 1;
      end
    end
  endfunction

  // One read per cycle, oldest first, group number breaking ties
  task automatic bank_step();
    int now;
    now = 4 * abs_slot + int'(phase);
    for (int g = 0; g < NumGroups; g++) begin
      if (deq_valid[g] && deq_ready[g]) begin
        read_t r;
        r.group = g;
        if (deq[g].discharge) begin
          int t;
          t = abs_slot + int'(target_t'(deq[g].target - target_t'(abs_slot)));
          r.deadline = 4 * (t - 2) + 2;
        end else begin
          r.deadline = 4 * (abs_slot + 2) + 2;
        end
        bank_queue.push_back(r);
      end
    end
    if (bank_queue.size() > bank_queue_max) bank_queue_max = bank_queue.size();
    if (bank_queue.size() > 0) begin
      read_t r;
      r = bank_queue.pop_front();
      reads_checked++;
      if (now > r.deadline) reads_late++;
      check(now <= r.deadline, $sformatf(
            "group %0d read in cycle %0d of slot %0d, after its deadline in slot %0d", r.group,
            phase, abs_slot, r.deadline / 4));
    end
  endtask

  // Slot start: departures at phase 0 of pick slot + 3, joins, then picks.
  // The release to the link comes at that slot start even if the link holds.
  task automatic model_slot_start();
    for (int g = 0; g < NumGroups; g++) begin
      int link;
      link = (g - int'(CoreId) + NumGroups) % NumGroups;
      static_depart[link] = 1'b0;
      expect_due[link] = 1'b0;
      if (due_queue[g].size() > 0 && due_queue[g][0] == abs_slot - 3) begin
        void'(due_queue[g].pop_front());
        expect_due[link] = 1'b1;
      end
      if (!hold_link[g] && tx_queue[g].size() > 0 && tx_queue[g][0] <= abs_slot - 3) begin
        void'(tx_queue[g].pop_front());
        outstanding[g]--;
        static_depart[link] = 1'b1;
      end
    end
    foreach (credit[g, p, c]) begin
      credit[g][p][c] += credit_new[g][p][c];
      credit_new[g][p][c] = 0;
    end
    for (int g = 0; g < NumGroups; g++) begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int c = 0; c < NumClasses; c++) begin
          if (waiting[g][p][c] > 0 && credit[g][p][c] == 0) credit_blocked++;
        end
      end
    end
    model_grants();
    for (int i = pending.size() - 1; i >= 0; i--) begin
      if (pending[i].join_slot <= abs_slot) begin
        waiting[pending[i].group][pending[i].port][pending[i].cls] += pending[i].cells;
        pending.delete(i);
      end
    end
    for (int l = 0; l < NumGroups; l++) begin
      dis_depart[l] = 1'b0;
      if (link_staged[l].size() > 0 && link_staged[l][0] == abs_slot + 1) begin
        void'(link_staged[l].pop_front());
        dis_depart[l] = 1'b1;
      end
    end
    dec_view.depart      = dis_entry(abs_slot + 1);
    dec_view.depart_late = dis_known(abs_slot + 1) && dis_from[abs_slot+1] > abs_slot - 5;
    dec_view.pick        = dis_entry(abs_slot + 4);
    dec_view.stage       = dis_entry(abs_slot + 6);
    for (int g = 0; g < NumGroups; g++) begin
      expect_elig[g] = 0;
      for (int p = 0; p < NumPorts; p++) begin
        for (int c = 0; c < NumClasses; c++) expect_elig[g] |= eligible(g, p, c);
      end
    end
    if (dis_known(abs_slot + 6)) model_stage(abs_slot + 6);
  endtask

  // A random discharge slot as the arbiter could order it: no shift twice
  // within three slots and no four discharge slots in a row. Late ones are
  // heard one to five slots before their slot.
  task automatic add_discharge(input bit late);
    int t;
    int s;
    int run;
    t = late ? abs_slot + $urandom_range(2, 5) : abs_slot + 7 + $urandom_range(6);
    s = $urandom_range(NumGroups - 1);
    if (dis_shift.exists(t)) return;
    for (int d = -2; d <= 2; d++) begin
      if (dis_shift.exists(t + d) && dis_shift[t+d] == s) return;
    end
    run = 1;
    for (int d = 1; d <= 3 && dis_shift.exists(t - d); d++) run++;
    for (int d = 1; d <= 3 && dis_shift.exists(t + d); d++) run++;
    if (run > 3) return;
    dis_shift[t] = s;
    dis_from[t]  = abs_slot + 1;
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  int enq_percent;
  int hot_percent;
  int long_percent;

  int narrow;
  int late_percent;

  task automatic drive_event(int lane, int g, int p, int c, int cells, int delay);
    enq_valid[lane]    = 1'b1;
    enq[lane].voq.om   = core_id_t'(g);
    enq[lane].voq.port = port_id_t'(p);
    enq[lane].voq.cls  = cls_t'(c);
    enq[lane].chan     = port_id_t'($urandom_range(7));
    enq[lane].cells    = 6'(cells);
    enq[lane].slot     = target_t'(slot - slot_t'(delay));
    // Before sync the cells are visible from the first slot start, and a late
    // append joins at the first slot start after it is presented
    pending.push_back('{synced ? ((delay < Lag) ? abs_slot - delay + Lag : abs_slot + 1) : 0, g, p,
                      c, cells});
    cells_in += cells;
  endtask

  // One random append; a stamp of 0 to 2 slots back is on time in any phase
  task automatic drive_lane(int lane);
    int g;
    int p;
    int c;
    int cells;
    enq_valid[lane] = 1'b0;
    enq[lane]       = '0;
    if ($urandom_range(99) >= enq_percent) return;
    g     = ($urandom_range(99) < hot_percent) ? $urandom_range(1) : $urandom_range(NumGroups - 1);
    p     = narrow ? $urandom_range(1) : $urandom_range(NumPorts - 1);
    c     = (narrow || $urandom_range(9) < 2) ? 0 : $urandom_range(NumClasses - 1);
    cells = ($urandom_range(99) < long_percent) ? 40 : $urandom_range(1, 5);
    if (!synced) begin
      drive_event(lane, g, p, c, cells, 0);
    end else if ($urandom_range(99) < late_percent) begin
      drive_event(lane, g, p, c, cells, $urandom_range(Lag, Lag + 3));
    end else begin
      drive_event(lane, g, p, c, cells, $urandom_range(Lag - 1));
    end
  endtask

  task automatic set_quanta(input bit wide);
    for (int p = 0; p < NumPorts; p++) begin
      case (wide ? $urandom_range(
          5
      ) : 2)
        0: quantum[p] = 0;
        1: quantum[p] = 100;
        2: quantum[p] = 240;
        3: quantum[p] = 500;
        4: quantum[p] = 1300;
        default: quantum[p] = 16383;
      endcase
      cfg_next.drr_quantum[p] = 14'(quantum[p]);
    end
  endtask

  // ==========================================================================
  // Cycle loop
  // ==========================================================================

  int                          dis_percent;
  int                          late_dis_percent;
  bit                          traffic_on;
  bit                          ready_random;
  bit                          quanta_pending;
  bit                          quanta_wide;

  // Inputs change just after the rising edge, outputs are compared at the
  // falling edge of phase 3
  logic        [NumGroups-1:0] valid_phase2;
  mqv_rt_cfg_t                 cfg_next;
  bit                          cfg_due;

  task automatic run_cycles(input int cycles);
    repeat (cycles) begin
      @(posedge clk);
      #1;
      foreach (bal_acc[v]) begin
        bal_acc[v] += bal_late[v];
        bal_late[v]  = bal_event[v];
        bal_event[v] = 0;
        check(bal_acc[v] >= 0, $sformatf("VOQ %0d picked without credit", v));
      end
      abs_slot      = int'(slot);
      static_depart = '0;
      dis_depart    = '0;
      expect_due    = '0;
      // A commit lands at the end of phase 0 and counts for that slot's pick
      if (cfg_due) begin
        cfg     = cfg_next;
        cfg_due = 0;
      end
      if (slot_start) begin
        if (quanta_pending) begin
          set_quanta(quanta_wide);
          quanta_pending = 0;
          cfg_due        = 1;
        end
        if (dis_percent > 0 && $urandom_range(99) < dis_percent) add_discharge(0);
        if (late_dis_percent > 0 && $urandom_range(99) < late_dis_percent) add_discharge(1);
        if (queued_random) deq_queued = 7'($urandom_range(9));
        model_slot_start();
      end
      if (one_bank) deq_queued = 7'(bank_queue.size());
      model_cycle();
      for (int lane = 0; lane < 2; lane++) begin
        if (traffic_on) begin
          drive_lane(lane);
        end else begin
          enq_valid[lane] = 1'b0;
        end
      end
      for (int g = 0; g < NumGroups; g++) begin
        deq_ready[g] = (ready_random && phase == 2'd3) ? 1'($urandom_range(1)) : 1'b1;
      end
      foreach (bal_acc[v]) balance[v] = (bal_acc[v] < 0) ? '0 : 14'(bal_acc[v]);
      @(negedge clk);
      if (one_bank) bank_step();
      for (int g = 0; g < NumGroups; g++) begin
        if (deq_valid[g] && deq_ready[g]) begin
          bal_event[voq_flat(g, int'(deq[g].voq.port), int'(deq[g].voq.cls))]--;
        end
      end
      if (phase == 2'd2) begin
        for (int g = 0; g < NumGroups; g++) valid_phase2[g] = deq_valid[g] && !deq[g].discharge;
      end
      for (int g = 0; g < NumGroups; g++) begin
        if (deq_valid[g] && deq_ready[g] && deq[g].discharge) begin
          stage_seen++;
          if (stage_exp[g].size() == 0) begin
            check(0, $sformatf("group %0d staging pick not expected", g));
          end else begin
            staged_t e;
            e = stage_exp[g].pop_front();
            check(
                deq[g].voq.om == core_id_t'(g) && deq[g].voq.port == port_id_t'(e.port) &&
                  deq[g].voq.cls == cls_t'(e.cls) && deq[g].link == link_id_t'(e.link) &&
                  deq[g].target == target_t'(e.target),
                $sformatf(
                "group %0d staging pick port %0d class %0d link %0d target %0d, expected %0d %0d %0d %0d",
                g,
                deq[g].voq.port,
                deq[g].voq.cls,
                deq[g].link,
                deq[g].target,
                e.port,
                e.cls,
                e.link,
                e.target % 128
                ));
            check(abs_slot >= e.target - 6 && abs_slot <= e.target - 4, $sformatf(
                  "group %0d staging pick for slot %0d made in slot %0d", g, e.target, abs_slot));
            link_staged[e.link].push_back(e.target);
          end
        end
      end
      if (phase == 2'd3) begin
        for (int g = 0; g < NumGroups; g++) begin
          if (stage_exp[g].size() > 0 && stage_exp[g][0].target <= abs_slot + 4) begin
            check(0, $sformatf(
                  "group %0d staging pick for slot %0d missing", g, stage_exp[g][0].target));
            stage_exp[g].delete();
          end
        end
      end
      if (rst_n) begin
        check(static_due == expect_due, $sformatf(
              "releases %02h, expected %02h", static_due, expect_due));
        dues_seen += $countones(static_due);
      end
      // A group's eligible flag follows its snapshot, except while its
      // staging picks run between snapshots
      if (phase == 2'd3 && synced) begin
        for (int g = 0; g < NumGroups; g++) begin
          if (stage_busy[g] < abs_slot - 2) begin
            check(group_eligible[g] == expect_elig[g], $sformatf(
                  "group %0d eligible %0b, expected %0b", g, group_eligible[g], expect_elig[g]));
            elig_seen += int'(expect_elig[g]);
          end
        end
      end
      if (phase == 2'd3 && synced) begin
        for (int g = 0; g < NumGroups; g++) begin
          if (expect_valid[g]) begin
            check(deq_valid[g] && !deq[g].discharge && !valid_phase2[g], $sformatf(
                  "group %0d request in phase 3", g));
            check(
                deq[g].voq.om == core_id_t'(g) && deq[g].voq.port == port_id_t'(expect_port[g])
                  && deq[g].voq.cls == cls_t'(expect_cls[g]),
                $sformatf(
                "group %0d pick port %0d class %0d, expected port %0d class %0d",
                g,
                deq[g].voq.port,
                deq[g].voq.cls,
                expect_port[g],
                expect_cls[g]
                ));
            check(deq[g].link == link_id_t'(g - int'(CoreId)) && !deq[g].discharge, $sformatf(
                  "group %0d static link", g));
          end else begin
            check(!(deq_valid[g] && !deq[g].discharge), $sformatf("group %0d no pick", g));
          end
        end
      end
    end
  endtask

  // TX_ENABLE changes between slots, so it holds for the whole next slot
  task automatic set_enable(input logic [7:0] mask);
    while (phase != 2'd3) run_cycles(1);
    cfg.tx_enable      = mask;
    cfg_next.tx_enable = mask;
  endtask

  // A peer's quiet period likewise starts and ends between slots
  task automatic set_quiet(input logic [7:0] mask);
    while (phase != 2'd3) run_cycles(1);
    quiet = mask;
  endtask

  function automatic longint model_waiting();
    longint total = 0;
    foreach (waiting[g, p, c]) total += waiting[g][p][c];
    foreach (pending[i]) total += pending[i].cells;
    return total;
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    void'($urandom(32'd11));
    rst_n            = 1'b0;
    synced           = 1'b0;
    enq_valid        = '0;
    enq              = '0;
    deq_ready        = '1;
    static_depart    = '0;
    dis_depart       = '0;
    dec_view         = '0;
    dis_percent      = 0;
    late_dis_percent = 0;
    stage_bursts     = 0;
    stage_short      = 0;
    stage_full       = 0;
    stage_masked     = 0;
    stage_seen       = 0;
    cfg              = MqvRtCfgReset;
    cfg_next         = MqvRtCfgReset;
    cfg_due          = 0;
    valid_phase2     = '0;
    balance          = '0;
    quiet            = '0;
    credit_mode      = 0;
    credit_blocked   = 0;
    abs_slot         = 0;
    traffic_on       = 0;
    narrow           = 0;
    late_percent     = 0;
    ready_random     = 0;
    quanta_pending   = 0;
    picks_renewed    = 0;
    picks_kept       = 0;
    expect_due       = '0;
    dues_seen        = 0;
    foreach (hold_link[g]) hold_link[g] = 0;
    deq_queued       = '0;
    queued_random    = 0;
    defers           = 0;
    wants            = 0;
    one_bank         = 0;
    reads_checked    = 0;
    reads_late       = 0;
    bank_queue_max   = 0;
    stage_refusals   = 0;
    stage_undone     = 0;
    model_reset();
    set_quanta(0);
    cfg = cfg_next;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // Credits held before sync, so that a pick before the first slot start
    // would be seen
    model_grants();

    // Appends before sync are visible at the first slot start
    enq_percent = 30;
    hot_percent = 40;
    long_percent = 0;
    traffic_on = 1;
    run_cycles(37);
    traffic_on = 0;
    run_cycles(4);
    while (phase != 2'd3) run_cycles(1);
    synced = 1'b1;

    // Default quanta, moderate load with hot groups
    traffic_on = 1;
    enq_percent = 25;
    long_percent = 2;
    run_cycles(4 * 400);

    // Mixed quanta, including 0 and the largest, under heavy load
    quanta_wide    = 1;
    quanta_pending = 1;
    enq_percent    = 35;
    ready_random   = 1;
    run_cycles(4 * 300);
    check(picks_renewed > 0 && picks_kept > 0, "both DRR steps seen");

    // A TX link that stops taking cells caps its group at the queue depth
    hold_link[3] = 1;
    run_cycles(4 * 40);
    check(outstanding[3] == Depth, "held link reaches the queue depth");
    hold_link[3] = 0;
    quanta_wide    = 1;
    quanta_pending = 1;
    run_cycles(4 * 300);

    // Few VOQs, so appends of one VOQ meet in one cycle with different stamps
    narrow      = 1;
    hot_percent = 90;
    enq_percent = 20;
    run_cycles(4 * 150);
    narrow       = 0;
    hot_percent  = 40;

    // Groups of quiet peers make no picks, and their cells wait
    set_quiet(8'b0010_0100);
    run_cycles(4 * 60);
    set_quiet('0);
    run_cycles(4 * 100);

    // Late appends (stamp three or more slots back)
    late_percent = 20;
    run_cycles(4 * 150);
    late_percent     = 0;

    // Discharge slots in time and late, on the request path without stalls
    ready_random     = 0;
    dis_percent      = 15;
    late_dis_percent = 5;
    run_cycles(4 * 400);

    // Light load, so that stagings find fewer than eight cells
    enq_percent = 6;
    run_cycles(4 * 300);

    // Disabled links take no staged cells, and their groups make no static picks
    enq_percent = 35;
    set_enable(8'b1011_0110);
    run_cycles(4 * 300);
    set_enable(8'hff);
    run_cycles(4 * 100);

    // Scarce credit under discharge slots: picks and stagings stop at the
    // balance, then no credit at all, then plenty again
    credit_mode = 2;
    run_cycles(4 * 150);
    credit_mode = 1;
    run_cycles(4 * 600);
    credit_mode = 0;
    check(credit_blocked > 500, $sformatf("VOQs held by credit: %0d", credit_blocked));
    run_cycles(4 * 100);
    dis_percent      = 0;
    late_dis_percent = 0;
    run_cycles(4 * 20);
    $display("stagings %0d, full %0d, short %0d, with disabled links %0d, picks %0d", stage_bursts,
             stage_full, stage_short, stage_masked, stage_seen);
    check(stage_bursts > 50 && stage_full > 5 && stage_short > 5 && stage_masked > 5,
          "discharge staging cases seen");

    // Every request so far found the buffer queue empty, as spread banks
    // would keep it, so only staging groups and presented requests count
    // ahead of the static picks
    $display("queue empty: %0d of %0d group-slots that would pick deferred", defers, wants);

    // Read budget with the buffer queue drawn each slot
    while (phase != 2'd3) run_cycles(1);
    begin
      int defers_before;
      defers_before = defers;
      queued_random = 1;
      enq_percent   = 15;
      run_cycles(4 * 300);
      $display("picks deferred by the read budget: %0d", defers - defers_before);
      check(defers - defers_before > 100, "picks deferred by the read budget");
    end

    // Discharge slots with the buffer queue drawn each slot
    dis_percent      = 20;
    late_dis_percent = 5;
    run_cycles(4 * 280);
    while (phase != 2'd3) run_cycles(1);
    queued_random = 0;
    deq_queued    = '0;
    run_cycles(4 * 10);

    // Every request read from one bank, one per cycle, so that three
    // stagings in a row ask for more reads than fit before their slots
    begin
      int seen_before;
      int refused_before;
      seen_before    = stage_seen;
      refused_before = stage_refusals;
      one_bank       = 1;
      enq_percent    = 12;
      long_percent   = 10;
      dis_percent    = 35;
      run_cycles(4 * 650);
      $display("one bank: %0d staged picks, %0d stagings ended, %0d picks given back, %0d reads in time",
               stage_seen - seen_before, stage_refusals - refused_before, stage_undone,
               reads_checked);
      check(stage_seen - seen_before > 500, "one bank: staged picks made");
      check(stage_refusals - refused_before > 10, "one bank: stagings ended by the budget");
      check(reads_checked > 1000 && reads_late == 0, "one bank: every read in time");
      check(bank_queue_max <= 64, $sformatf("one bank: %0d requests queued", bank_queue_max));
      dis_percent      = 0;
      late_dis_percent = 0;
      enq_percent      = 15;
      long_percent     = 2;
      run_cycles(4 * 20);
      while (phase != 2'd3) run_cycles(1);
      one_bank   = 0;
      deq_queued = '0;
      bank_queue.delete();
    end
    traffic_on = 0;
    run_cycles(4 * 1000);
    traffic_on = 1;

    // The hot groups carry a backlog here, so it drains before the next phase
    traffic_on = 0;
    run_cycles(4 * 2000);
    traffic_on = 1;

    // Drain. The read budget defers picks of the hot groups in the phases
    // with a queued buffer, so their backlog takes a variable time.
    traffic_on = 0;
    run_cycles(4 * 3000);
    for (int extra = 0; extra < 2000 && model_waiting() != 0; extra++) run_cycles(4);
    run_cycles(4 * 10);
    check(model_waiting() == 0, $sformatf("model drained, %0d cells left", model_waiting()));
    if (model_waiting() != 0) begin
      foreach (waiting[g, p, c]) begin
        if (waiting[g][p][c] != 0) begin
          $display("group %0d port %0d class %0d waiting %0d, outstanding %0d, busy %0d, enable %b",
                   g, p, c, waiting[g][p][c], outstanding[g], stage_busy[g], cfg.tx_enable);
        end
      end
      foreach (pending[i])
      $display("pending join %0d cells %0d", pending[i].join_slot, pending[i].cells);
    end

    // Quantum 0 on one deep VOQ drives its deficit to the floor, then a
    // second port of the class competes
    for (int p = 0; p < NumPorts; p++) begin
      quantum[p] = (p == 0) ? 0 : 240;
      cfg_next.drr_quantum[p] = 14'(quantum[p]);
    end
    cfg_due = 1;
    run_cycles(2);
    for (int k = 0; k < 3; k++) begin
      drive_event(0, 2, 0, 1, 40, 0);
      run_cycles(1);
      enq_valid = '0;
    end
    run_cycles(4 * 90);
    check(deficit[2][1][0] == DeficitMin, $sformatf("deficit floor reached: %0d", deficit[2][1][0]
          ));
    drive_event(0, 2, 1, 1, 20, 0);
    run_cycles(1);
    enq_valid = '0;
    run_cycles(4 * 60);
    check(model_waiting() == 0, $sformatf("model drained, %0d cells left", model_waiting()));
    check(cells_out == cells_in, $sformatf("cells picked %0d of %0d", cells_out, cells_in));
    check(cells_out <= credit_granted, $sformatf("cells picked %0d, credits %0d", cells_out,
                                                 credit_granted));

    // Reset in mid-traffic, then run again from a fresh sync
    traffic_on  = 1;
    enq_percent = 30;
    run_cycles(4 * 100 + 2);
    #2;
    rst_n  = 1'b0;
    synced = 1'b0;
    #1;
    check(deq_valid == '0, "requests drop with reset");
    traffic_on = 0;
    run_cycles(3);
    model_reset();
    #1;
    rst_n = 1'b1;
    traffic_on = 1;
    run_cycles(20);
    traffic_on = 0;
    run_cycles(4);
    while (phase != 2'd3) run_cycles(1);
    synced     = 1'b1;
    traffic_on = 1;
    run_cycles(4 * 200);
    traffic_on = 0;
    run_cycles(4 * 1200);
    check(cells_out == cells_in, $sformatf(
          "after reset: cells picked %0d of %0d", cells_out, cells_in));
    check(dues_seen > 0, "releases seen");
    check(elig_seen > 0, "eligible groups seen");

    $display("picks with pointer kept %0d, renewed %0d, releases %0d, eligible group-slots %0d",
             picks_kept, picks_renewed, dues_seen, elig_seen);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "dispatcher test failed");
    end
    $finish;
  end

endmodule
