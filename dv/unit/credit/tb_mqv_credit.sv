// ============================================================================
// tb_mqv_credit.sv : credit accounting unit test against a count model
// ============================================================================

module tb_mqv_credit;
  import mqv_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int NumGroups = 8;
  localparam int Entries = 32;
  localparam int NumV = 256;
  localparam int HalfPeriod = 5;
  localparam int WatchdogCycles = 400000;
  localparam core_id_t CoreId = 3'd5;

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic                                 clk;
  logic                                 rst_n;
  mqv_credit_cfg_t                      ccfg;
  logic            [             1:0]   phase;
  logic                                 synced;
  logic                                 slot_start;
  logic            [             1:0]   enq_valid;
  mqv_enq_ev_t     [             1:0]   enq;
  logic            [   NumGroups-1:0]   pick_valid;
  mqv_voq_t        [   NumGroups-1:0]   pick;
  logic            [   NumGroups-1:0]   rx_hdr_valid;
  mqv_hdr_t        [   NumGroups-1:0]   rx_hdr;
  mqv_credit_msg_t                      int_gnt;
  logic            [   NumGroups-1:0]   peer_restart;
  logic            [   NumGroups-1:0]   peer_quiet;
  mqv_credit_msg_t [   NumGroups-1:0]   req;
  logic            [   NumGroups-1:0]   tx_sent;
  logic            [   NumGroups-1:0]   wake;
  logic            [        NumV-1:0][13:0] balance;
  mqv_credit_ev_t                       ev;

  mqv_credit #(
      .Cfg(MqvDefaultCfg)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .ccfg_i        (ccfg),
      .core_id_i     (CoreId),
      .slot_start_i  (slot_start),
      .enq_valid_i   (enq_valid),
      .enq_i         (enq),
      .pick_valid_i  (pick_valid),
      .pick_i        (pick),
      .rx_hdr_valid_i(rx_hdr_valid),
      .rx_hdr_i      (rx_hdr),
      .int_gnt_i     (int_gnt),
      .peer_restart_i(peer_restart),
      .peer_quiet_i  (peer_quiet),
      .req_o         (req),
      .tx_sent_i     (tx_sent),
      .wake_o        (wake),
      .balance_o     (balance),
      .ev_o          (ev)
  );

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = ~clk;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= '0;
    end else begin
      phase <= phase + 2'd1;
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
        $display("FAIL @%0d: %s", cycle, what);
      end
    end
  endtask

  // ==========================================================================
  // Reference model of section 14 (input module side)
  // ==========================================================================

  longint E           [NumV];
  longint S           [NumV];
  longint G           [NumV];
  int     sent_count  [NumV];
  bit     mark        [NumV];
  bit     snap_mark   [NumV];
  int     pointer     [NumGroups];
  int     wait_count  [NumGroups];
  bit     wake_model  [NumGroups];
  bit     seen        [NumGroups];
  mqv_credit_msg_t field_now  [NumGroups];
  mqv_credit_msg_t field_next [NumGroups];
  int     cnt_grant   [NumGroups];
  int     cnt_stale   [NumGroups];
  int     cnt_wake    [NumGroups];
  int     dut_grant   [NumGroups];
  int     dut_stale   [NumGroups];
  int     dut_wake    [NumGroups];

  // Restart toward one OM: pulse in a phase 2, then a quiet period
  bit     peer_held   [NumGroups];
  int     restart_om;
  bit     restart_due;
  int     quiet_slots;
  longint restart_cycle;
  longint quiet_end;

  int     grant_hist  [4][NumGroups];
  int     stale_hist  [4][NumGroups];

  // Balance and waiting as the DUT shows them, by cycle mod 4
  longint bal_hist    [4][NumV];
  longint wait_hist   [4][NumV];
  bit     picked_at   [4][NumV];

  function automatic int vidx(int g, int e);
    return g * Entries + e;
  endfunction

  function automatic int mod128(longint value);
    return int'(((value % 128) + 128) % 128);
  endfunction

  function automatic int request_of(int v);
    longint q;
    q = E[v];
    if (G[v] + ccfg.window < q) q = G[v] + ccfg.window;
    return mod128(q);
  endfunction

  function automatic void model_reset();
    foreach (E[v]) begin
      E[v] = 0;
      S[v] = 0;
      G[v] = 0;
      sent_count[v] = 0;
      mark[v] = 0;
      snap_mark[v] = 0;
    end
    foreach (pointer[g]) begin
      pointer[g]    = 0;
      wait_count[g] = 0;
      wake_model[g] = 0;
      seen[g]       = 0;
      field_now[g]  = '0;
      field_next[g] = '0;
    end
    foreach (grant_hist[k, g]) begin
      grant_hist[k][g] = 0;
      stale_hist[k][g] = 0;
    end
    foreach (bal_hist[k, v]) begin
      bal_hist[k][v]  = 0;
      wait_hist[k][v] = 0;
      picked_at[k][v] = 0;
    end
  endfunction

  // A grant field presented in this cycle for group g
  function automatic void model_grant(int g, int e, int count);
    int v;
    int d;
    if (peer_held[g]) return;
    v = vidx(g, e);
    d = (count - mod128(G[v]) + 128) % 128;
    if (d >= 1 && d <= 63) begin
      G[v] += d;
      seen[g] = 1;
      cnt_grant[g]++;
    end else if (d >= 64) begin
      cnt_stale[g]++;
    end
  endfunction

  // Sent reports of phase 0 for the fields shown now
  function automatic void model_sent(int g, bit sent);
    int v;
    if (!field_now[g].valid || !sent || peer_held[g]) return;
    v = vidx(g, int'(field_now[g].entry));
    sent_count[v] = int'(field_now[g].count);
    if (snap_mark[v]) mark[v] = 0;
    pointer[g] = (int'(field_now[g].entry) + 1) % Entries;
    wake_model[g] = 0;
  endfunction

  // Phase 1 step on the counts after the previous slot, then the choice
  function automatic void model_choose();
    for (int g = 0; g < NumGroups; g++) begin
      bit any_blocked;
      any_blocked = 0;
      for (int e = 0; e < Entries; e++) begin
        int v;
        v = vidx(g, e);
        if (E[v] - S[v] > 0 && G[v] - S[v] == 0) any_blocked = 1;
      end
      if (g == int'(CoreId) || ccfg.ctrl_wait == 0 || !any_blocked || seen[g]) begin
        wait_count[g] = 0;
      end else if (wait_count[g] + 1 == int'(ccfg.ctrl_wait)) begin
        wait_count[g] = 0;
        wake_model[g] = 1;
        cnt_wake[g]++;
        for (int e = 0; e < Entries; e++) begin
          int v;
          v = vidx(g, e);
          if (E[v] - S[v] > 0 && G[v] - S[v] == 0) mark[v] = 1;
        end
      end else begin
        wait_count[g]++;
      end
      seen[g] = 0;
    end
    for (int g = 0; g < NumGroups; g++) begin
      int chosen;
      chosen = pointer[g];
      for (int k = Entries - 1; k >= 0; k--) begin
        int v;
        v = vidx(g, (pointer[g] + k) % Entries);
        if (mark[v] || request_of(v) != sent_count[v]) chosen = (pointer[g] + k) % Entries;
      end
      field_next[g].valid = 1'b1;
      field_next[g].entry = 5'(chosen);
      field_next[g].count = 7'(request_of(vidx(g, chosen)));
      for (int e = 0; e < Entries; e++) snap_mark[vidx(g, e)] = mark[vidx(g, e)];
    end
  endfunction

  // ==========================================================================
  // Output modules of the environment
  // ==========================================================================

  // Each OM hears the requests that were sent, grants within R + A and sends
  // one grant message per slot, which may be lost, stale or replaced by a copy
  // on a foreign path.
  longint om_R        [NumV];
  longint om_G        [NumV];
  int     om_sent     [NumV];
  bit     om_echo     [NumV];
  int     om_pointer  [NumGroups];
  int     om_allow;
  int     om_rate;
  int     drop_percent;
  int     stale_percent;
  int     foreign_percent;
  int     sent_percent;
  bit     om_hold     [NumGroups];
  bit     om_mute     [NumGroups];
  int     om_stale_rx;
  int     om_repeats;
  mqv_hdr_t link_hdr  [NumGroups];
  bit     link_due    [NumGroups];
  int     link_offset [NumGroups];
  mqv_credit_msg_t int_next;

  function automatic void om_reset();
    foreach (om_R[v]) begin
      om_R[v]    = 0;
      om_G[v]    = 0;
      om_sent[v] = 0;
      om_echo[v] = 0;
    end
    foreach (om_pointer[g]) begin
      om_pointer[g] = 0;
      link_due[g]   = 0;
    end
    int_next = '0;
  endfunction

  function automatic void om_hear(int g, mqv_credit_msg_t field);
    int v;
    int d;
    v = vidx(g, int'(field.entry));
    d = (int'(field.count) - mod128(om_R[v]) + 128) % 128;
    if (d >= 1 && d <= 63) om_R[v] += d;
    else if (d == 0) begin
      om_echo[v] = 1;
      om_repeats++;
    end else om_stale_rx++;
  endfunction

  function automatic mqv_credit_msg_t om_message(int g);
    mqv_credit_msg_t msg;
    int chosen;
    int v;
    chosen = om_pointer[g];
    for (int k = Entries - 1; k >= 0; k--) begin
      v = vidx(g, (om_pointer[g] + k) % Entries);
      if (om_echo[v] || mod128(om_G[v]) != om_sent[v]) chosen = (om_pointer[g] + k) % Entries;
    end
    v = vidx(g, chosen);
    om_sent[v] = mod128(om_G[v]);
    om_echo[v] = 0;
    om_pointer[g] = (chosen + 1) % Entries;
    msg.valid = 1'b1;
    msg.entry = 5'(chosen);
    msg.count = 7'(mod128(om_G[v]));
    if ($urandom_range(99) < stale_percent) begin
      msg.count = 7'(mod128(G[v] - $urandom_range(64, 1)));
    end
    return msg;
  endfunction

  function automatic void om_grant(int g);
    for (int k = 0; k < om_rate; k++) begin
      int e;
      int v;
      e = $urandom_range(Entries - 1);
      for (int t = 0; t < Entries; t++) begin
        v = vidx(g, (e + t) % Entries);
        if (om_R[v] + om_allow - om_G[v] > 0) begin
          om_G[v]++;
          break;
        end
      end
    end
  endfunction

  // Credits toward the OM are void: S and G become 0, E the cells held, and
  // the pair's request entries are marked. The OM side does the same.
  function automatic void model_restart(int g);
    for (int e = 0; e < Entries; e++) begin
      int v;
      v       = vidx(g, e);
      E[v]    = E[v] - S[v];
      S[v]    = 0;
      G[v]    = 0;
      mark[v] = 1;
      om_R[v]    = 0;
      om_G[v]    = 0;
      om_sent[v] = 0;
      om_echo[v] = 0;
    end
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  int enq_percent;
  int pick_percent;
  int long_percent;
  int hot_voq;
  int hot_percent;
  bit traffic_on;
  bit picks_on;
  bit grants_on;

  task automatic slot_boundary();
    mqv_credit_msg_t msg;
    for (int g = 0; g < NumGroups; g++) field_now[g] = field_next[g];

    // Sent reports for the fields shown in this phase 0
    for (int g = 0; g < NumGroups; g++) begin
      bit sent;
      sent = (g == int'(CoreId)) || ($urandom_range(99) < sent_percent);
      tx_sent[g] = sent;
      model_sent(g, sent);
      if (sent && field_now[g].valid && !peer_held[g]) om_hear(g, field_now[g]);
    end

    model_choose();

    // Grants of the environment and their messages for this slot
    for (int g = 0; g < NumGroups; g++) begin
      int link;
      if (!grants_on || om_hold[g] || peer_held[g]) continue;
      om_grant(g);
      msg  = om_message(g);
      link = (int'(CoreId) - g + NumGroups) % NumGroups;
      if (g == int'(CoreId)) begin
        int_next = msg;
      end else if (om_mute[g] || $urandom_range(99) < drop_percent) begin
        if ($urandom_range(99) < foreign_percent) begin
          link_hdr[link]     = '0;
          link_hdr[link].src = core_id_t'((g + 1 + $urandom_range(6)) % NumGroups);
          link_hdr[link].dst = CoreId;
          link_hdr[link].gnt_valid = 1'b1;
          link_hdr[link].gnt_flow  = 5'($urandom);
          link_hdr[link].gnt_count = 7'($urandom);
          link_due[link] = 1;
        end
      end else begin
        link_hdr[link]           = '0;
        link_hdr[link].ctype     = ($urandom_range(1) == 0) ? CellIdle : CellData;
        link_hdr[link].src       = core_id_t'(g);
        link_hdr[link].dst       = CoreId;
        link_hdr[link].gnt_valid = 1'b1;
        link_hdr[link].gnt_flow  = msg.entry;
        link_hdr[link].gnt_count = msg.count;
        link_due[link]           = 1;
      end
    end

    // RX link 0 carries the internal pair through the fabric and is ignored
    if ($urandom_range(99) < foreign_percent) begin
      link_hdr[0]           = '0;
      link_hdr[0].src       = CoreId;
      link_hdr[0].dst       = CoreId;
      link_hdr[0].gnt_valid = 1'b1;
      link_hdr[0].gnt_flow  = 5'($urandom);
      link_hdr[0].gnt_count = 7'($urandom);
      link_due[0]           = 1;
    end

    // The internal field shows in phase 0 and counts in this cycle
    int_gnt = grants_on ? int_next : '0;
    if (int_gnt.valid) model_grant(int'(CoreId), int'(int_gnt.entry), int'(int_gnt.count));
    int_next = '0;
  endtask

  task automatic drive_headers();
    for (int r = 0; r < NumGroups; r++) begin
      if (link_due[r] && int'(phase) == link_offset[r]) begin
        rx_hdr_valid[r] = 1'b1;
        rx_hdr[r]       = link_hdr[r];
        link_due[r]     = 0;
        if (r != 0 && int'(link_hdr[r].src) == (int'(CoreId) - r + NumGroups) % NumGroups
            && link_hdr[r].gnt_valid) begin
          model_grant(int'(link_hdr[r].src), int'(link_hdr[r].gnt_flow),
                      int'(link_hdr[r].gnt_count));
        end
      end
    end
  endtask

  task automatic drive_appends();
    for (int l = 0; l < 2; l++) begin
      int v;
      int cells;
      if (!traffic_on || $urandom_range(99) >= enq_percent) continue;
      v     = ($urandom_range(99) < hot_percent) ? hot_voq : $urandom_range(NumV - 1);
      cells = ($urandom_range(99) < long_percent) ? 40 : $urandom_range(1, 6);
      enq_valid[l]     = 1'b1;
      enq[l]           = '0;
      enq[l].voq.om    = core_id_t'(v / Entries);
      enq[l].voq.port  = port_id_t'((v % Entries) / 4);
      enq[l].voq.cls   = cls_t'(v % 4);
      enq[l].cells     = 6'(cells);
      enq[l].chan      = port_id_t'(l);
      E[v] += cells;
    end
  endtask

  // A pick needs the shown balance above the picks of the cycle before
  task automatic drive_picks();
    int now;
    int prev;
    int shown;
    now   = int'(cycle % 4);
    prev  = int'((cycle + 3) % 4);
    shown = int'((cycle + 2) % 4);
    for (int v = 0; v < NumV; v++) picked_at[now][v] = 0;
    for (int g = 0; g < NumGroups; g++) begin
      int start;
      if (!picks_on || $urandom_range(99) >= pick_percent) continue;
      // Only a pick made before the pulse completes after it
      if (peer_quiet[g] && cycle != restart_cycle + 1) continue;
      start = $urandom_range(Entries - 1);
      for (int t = 0; t < Entries; t++) begin
        int v;
        v = vidx(g, (start + t) % Entries);
        if (bal_hist[shown][v] - picked_at[prev][v] > 0
            && wait_hist[shown][v] - picked_at[prev][v] > 0) begin
          pick_valid[g]   = 1'b1;
          pick[g].om      = core_id_t'(g);
          pick[g].port    = port_id_t'((v % Entries) / 4);
          pick[g].cls     = cls_t'(v % 4);
          picked_at[now][v] = 1;
          if (peer_quiet[g]) E[v]--;
          else S[v]++;
          break;
        end
      end
    end
  endtask

  // ==========================================================================
  // Cycle loop
  // ==========================================================================

  longint max_lead;
  longint max_depth;

  // One process drives every cycle and one checks it, so that the cycle body
  // is built once; the sequence below only moves knobs between cycles
  bit driving;

  task automatic drive_cycle();
    int now;
    enq_valid    = '0;
    pick_valid   = '0;
    rx_hdr_valid = '0;
    tx_sent      = '0;
    peer_restart = '0;
    peer_quiet   = '0;
    if (restart_due && phase == 2'd2) begin
      peer_restart[restart_om] = 1'b1;
      restart_due   = 0;
      restart_cycle = cycle;
      quiet_end     = cycle + 4 * quiet_slots;
    end else if (restart_om >= 0 && cycle > restart_cycle && cycle < quiet_end) begin
      peer_quiet[restart_om] = 1'b1;
    end
    foreach (peer_held[g]) peer_held[g] = peer_restart[g] || peer_quiet[g];
    if (slot_start) slot_boundary();
    drive_appends();
    drive_picks();
    drive_headers();
    for (int g = 0; g < NumGroups; g++) begin
      if (peer_restart[g]) model_restart(g);
    end
    now = int'(cycle % 4);
    for (int g = 0; g < NumGroups; g++) begin
      grant_hist[now][g] = cnt_grant[g];
      stale_hist[now][g] = cnt_stale[g];
    end
    for (int v = 0; v < NumV; v++) begin
      bal_hist[now][v]  = G[v] - S[v];
      wait_hist[now][v] = E[v] - S[v];
      check(S[v] <= G[v] && S[v] <= E[v], $sformatf("voq %0d picked without credit", v));
      if (om_G[v] - G[v] > max_lead) max_lead = om_G[v] - G[v];
      if (E[v] - S[v] > max_depth) max_depth = E[v] - S[v];
    end
  endtask

  always @(posedge clk) begin
    #1;
    if (driving) drive_cycle();
  end

  always @(negedge clk) begin
    if (driving) check_outputs();
  end

  task automatic run_cycles(input int cycles);
    repeat (cycles) @(negedge clk);
    #1;
  endtask

  task automatic check_outputs();
    int shown;
    shown = int'((cycle + 2) % 4);
    for (int g = 0; g < NumGroups; g++) begin
      dut_grant[g] += int'(ev.grant_rx[g]);
      dut_stale[g] += int'(ev.stale_rx[g]);
      dut_wake[g]  += int'(ev.wake[g]);
    end
    if (!rst_n) return;
    for (int v = 0; v < NumV; v++) begin
      if (longint'(balance[v]) != bal_hist[shown][v]) begin
        check(0, $sformatf("voq %0d balance %0d, model %0d", v, balance[v], bal_hist[shown][v]));
      end
    end
    if (slot_start) begin
      for (int g = 0; g < NumGroups; g++) begin
        check(req[g] == field_now[g], $sformatf(
              "request to %0d: %0d/%0d/%0d, model %0d/%0d/%0d",
              g, req[g].valid, req[g].entry, req[g].count,
              field_now[g].valid, field_now[g].entry, field_now[g].count));
      end
    end
    if (synced && phase == 2'd2) begin
      for (int g = 0; g < NumGroups; g++) begin
        check(wake[g] == wake_model[g], $sformatf("wake toward %0d", g));
      end
    end
  endtask

  // Compared in phase 3; a grant field shows its event one cycle after it is
  // presented, so the model's counts of the cycle before are used
  task automatic check_counters(input string when);
    while (phase != 2'd3) run_cycles(1);
    for (int g = 0; g < NumGroups; g++) begin
      check(dut_grant[g] == grant_hist[(cycle+3)%4][g]
            && dut_stale[g] == stale_hist[(cycle+3)%4][g] && dut_wake[g] == cnt_wake[g],
            $sformatf("%s: counter events of %0d: %0d/%0d/%0d, model %0d/%0d/%0d", when, g,
                      dut_grant[g], dut_stale[g], dut_wake[g], grant_hist[(cycle+3)%4][g],
                      stale_hist[(cycle+3)%4][g], cnt_wake[g]));
    end
  endtask

  function automatic longint model_waiting();
    longint total = 0;
    foreach (E[v]) total += E[v] - S[v];
    return total;
  endfunction

  task automatic drain(input string when);
    $display("@%0d drain after %s", cycle, when);
    traffic_on = 0;
    picks_on   = 1;
    grants_on  = 1;
    pick_percent = 100;
    foreach (om_hold[g]) begin
      om_hold[g] = 0;
      om_mute[g] = 0;
    end
    for (int k = 0; k < 400 && model_waiting() > 0; k++) run_cycles(4 * 10);
    check(model_waiting() == 0, $sformatf("%s: %0d cells left", when, model_waiting()));
    run_cycles(4 * 40);
    for (int v = 0; v < NumV; v++) begin
      check(E[v] == S[v], $sformatf("%s: voq %0d drained", when, v));
    end
    check_counters(when);
  endtask

  // Grant field of OM om for entry e with the given count, on the OM's static
  // link in the next cycle of the link's phase
  task automatic send_grant(int om, int e, int count);
    int link;
    link                     = (int'(CoreId) - om + NumGroups) % NumGroups;
    link_hdr[link]           = '0;
    link_hdr[link].ctype     = CellIdle;
    link_hdr[link].src       = core_id_t'(om);
    link_hdr[link].dst       = CoreId;
    link_hdr[link].gnt_valid = 1'b1;
    link_hdr[link].gnt_flow  = 5'(e);
    link_hdr[link].gnt_count = 7'(count);
    link_due[link]           = 1;
  endtask

  // Restart toward OM om with its own messages held, then a field of the
  // given count in the last held cycle and again in the first free cycle of
  // the link's phase
  task automatic quiet_edge_grant(int om, int e, int count);
    int v;
    int link;
    v           = vidx(om, e);
    link        = (int'(CoreId) - om + NumGroups) % NumGroups;
    traffic_on  = 0;
    picks_on    = 0;
    om_hold[om] = 1;
    run_cycles(4 * 4);
    restart_om  = om;
    quiet_slots = 12;
    restart_due = 1;
    while (restart_due) run_cycles(1);

    // Presented in cycle quiet_end - 1, the last one held, which falls in
    // phase 1 because the pulse came in phase 2
    while (longint'(cycle) < quiet_end - 4) run_cycles(1);
    send_grant(om, e, count);
    while (longint'(cycle) < quiet_end - 1) run_cycles(1);
    check(peer_quiet[om] && !link_due[link] && int'(phase) == link_offset[link],
          "quiet edge: field presented in the last held cycle");
    run_cycles(3);
    check(balance[v] == '0 && G[v] == 0, $sformatf(
          "quiet edge: field in the quiet period applied, balance %0d", balance[v]));

    // The OM makes its allowance after its own quiet period, one slot later
    om_G[v]    = count;
    om_sent[v] = count;
    send_grant(om, e, count);
    while (link_due[link]) run_cycles(1);
    check(!peer_quiet[om], "quiet edge: second field after the quiet period");
    run_cycles(3);
    check(balance[v] == 14'(count) && G[v] == count, $sformatf(
          "quiet edge: field after the quiet period, balance %0d, expected %0d", balance[v],
          count));
    om_hold[om] = 0;
    restart_om  = -1;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  int deep_target[3] = '{130, 260, 1010};

  initial begin
    void'($urandom(32'd7));
    rst_n           = 1'b0;
    synced          = 1'b0;
    ccfg            = MqvCreditCfgReset;
    enq_valid       = '0;
    enq             = '0;
    pick_valid      = '0;
    pick            = '0;
    rx_hdr_valid    = '0;
    rx_hdr          = '0;
    int_gnt         = '0;
    int_next        = '0;
    tx_sent         = '0;
    peer_restart    = '0;
    peer_quiet      = '0;
    restart_om      = -1;
    restart_due     = 0;
    quiet_slots     = 0;
    restart_cycle   = 0;
    quiet_end       = 0;
    foreach (peer_held[g]) peer_held[g] = 0;
    traffic_on      = 0;
    picks_on        = 0;
    grants_on       = 0;
    enq_percent     = 30;
    pick_percent    = 60;
    long_percent    = 5;
    hot_percent     = 0;
    hot_voq         = 0;
    om_allow        = 4;
    om_rate         = 2;
    drop_percent    = 0;
    stale_percent   = 0;
    foreign_percent = 0;
    sent_percent    = 100;
    om_stale_rx     = 0;
    om_repeats      = 0;
    max_lead        = 0;
    max_depth       = 0;
    driving         = 0;
    foreach (link_offset[r]) link_offset[r] = r % 4;
    foreach (cnt_grant[g]) begin
      cnt_grant[g] = 0;
      cnt_stale[g] = 0;
      cnt_wake[g]  = 0;
      dut_grant[g] = 0;
      dut_stale[g] = 0;
      dut_wake[g]  = 0;
      om_hold[g]   = 0;
      om_mute[g]   = 0;
    end
    model_reset();
    om_reset();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // An append and a grant in the first cycle after reset both count
    enq_valid[0]        = 1'b1;
    enq[0].voq          = '{om: 3'd2, port: 3'd1, cls: 2'd3};
    enq[0].cells        = 6'd9;
    E[vidx(2, 7)]      += 9;
    rx_hdr_valid[3]     = 1'b1;
    rx_hdr[3]           = '0;
    rx_hdr[3].src       = 3'd2;
    rx_hdr[3].dst       = CoreId;
    rx_hdr[3].gnt_valid = 1'b1;
    rx_hdr[3].gnt_flow  = 5'd7;
    rx_hdr[3].gnt_count = 7'd5;
    model_grant(2, 7, 5);
    om_R[vidx(2, 7)] = 1;
    om_G[vidx(2, 7)] = 5;
    om_sent[vidx(2, 7)] = 5;
    for (int v = 0; v < NumV; v++) begin
      bal_hist[cycle%4][v]  = G[v] - S[v];
      wait_hist[cycle%4][v] = E[v] - S[v];
    end
    @(negedge clk);
    #1;
    driving = 1;
    run_cycles(3);
    check(balance[vidx(2, 7)] == 14'd5, "grant of the first cycle after reset");
    synced = 1'b1;

    // Random traffic on every VOQ with lossless messages
    traffic_on = 1;
    picks_on   = 1;
    grants_on  = 1;
    run_cycles(4 * 400);

    // Lost, stale and foreign grant messages, and requests not sent
    drop_percent    = 15;
    stale_percent   = 5;
    foreign_percent = 40;
    sent_percent    = 80;
    run_cycles(4 * 600);
    drain("random");

    // Deep VOQs past 128, 256 and 1000 cells, then drained (R3)
    for (int k = 0; k < 3; k++) begin
      hot_voq      = vidx((k + 3) % NumGroups, 9 + k);
      hot_percent  = 100;
      long_percent = 100;
      enq_percent  = 100;
      traffic_on   = 1;
      picks_on     = 0;
      while (E[hot_voq] - S[hot_voq] < deep_target[k]) run_cycles(1);
      traffic_on = 0;
      run_cycles(4 * 60);
      check(om_G[hot_voq] - G[hot_voq] <= 63 && om_R[hot_voq] + om_allow - G[hot_voq] <= 63,
            $sformatf("deep voq %0d: counts within 63", hot_voq));
      drain($sformatf("deep %0d", deep_target[k]));
    end
    hot_percent  = 0;
    long_percent = 5;
    enq_percent  = 30;

    $display("@%0d control wake", cycle);
    // Blocked VOQs while their OM is silent wake the pair and repeat their
    // requests (S1); CTRL_WAIT of 3, then disabled
    ccfg.ctrl_wait = 8'd3;
    traffic_on     = 1;
    run_cycles(4 * 100);
    om_hold[1]     = 1;
    om_mute[6]     = 1;
    run_cycles(4 * 200);
    check(cnt_wake[1] > 3 && cnt_wake[6] > 3, $sformatf(
          "control wakes toward silent OMs: %0d, %0d", cnt_wake[1], cnt_wake[6]));
    ccfg.ctrl_wait = 8'd0;
    run_cycles(4 * 50);
    ccfg.ctrl_wait = 8'd16;
    run_cycles(4 * 100);
    drain("control wake");
    check(om_repeats > 0, "repeated requests heard");

    $display("@%0d restart", cycle);
    // Restart toward OM 2 under traffic with a second pulse in its quiet
    // period, then toward OM 6 with a backlog past the window
    traffic_on  = 1;
    run_cycles(4 * 100);
    restart_om  = 2;
    quiet_slots = 40;
    restart_due = 1;
    run_cycles(4 * 12);
    check(!restart_due, "first restart pulse");
    for (int e = 0; e < Entries; e++) begin
      check(balance[vidx(2, e)] == '0, $sformatf("voq %0d void in the quiet period", vidx(2, e)));
    end
    restart_due = 1;
    run_cycles(4 * 60);
    hot_voq      = vidx(6, 13);
    hot_percent  = 50;
    long_percent = 20;
    run_cycles(4 * 20);
    restart_om  = 6;
    quiet_slots = 30;
    restart_due = 1;
    run_cycles(4 * 200);
    hot_percent  = 0;
    long_percent = 5;
    drain("restart");
    restart_om = -1;

    $display("@%0d grant fields at the end of a quiet period", cycle);
    // A field from before the peer's restart that arrives in the last cycle
    // of the quiet period is ignored, and the same count one slot later is
    // applied (14.10)
    quiet_edge_grant(4, 21, 4);
    drain("quiet edge");

    $display("@%0d reset", cycle);
    // Reset in mid-traffic, then traffic from the first cycle after it
    traffic_on = 1;
    run_cycles(4 * 150 + 1);
    rst_n  = 1'b0;
    synced = 1'b0;
    #1;
    check(req == '0 && wake == '0 && balance == '0, "outputs clear in reset");
    driving = 0;
    run_cycles(3);
    model_reset();
    om_reset();
    foreach (cnt_grant[g]) begin
      cnt_grant[g] = 0;
      cnt_stale[g] = 0;
      cnt_wake[g]  = 0;
      dut_grant[g] = 0;
      dut_stale[g] = 0;
      dut_wake[g]  = 0;
    end
    // Inputs driven during reset must not reach the first edge after it
    enq_valid    = '0;
    pick_valid   = '0;
    rx_hdr_valid = '0;
    tx_sent      = '0;
    int_gnt      = '0;
    @(negedge clk);
    rst_n   = 1'b1;
    driving = 1;
    run_cycles(6);
    synced = 1'b1;
    run_cycles(4 * 500);
    drain("after reset");

    check(om_stale_rx == 0, $sformatf("requests the OMs found stale: %0d", om_stale_rx));
    check(max_lead <= 63, $sformatf("grant lead over the IM: %0d", max_lead));
    $display("deepest VOQ %0d cells, largest grant lead %0d, repeats heard %0d", max_depth,
             max_lead, om_repeats);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "credit test failed");
    end
    $finish;
  end

endmodule
