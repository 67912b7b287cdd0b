// ============================================================================
// tb_mqv_ecs.sv : egress credit scheduler unit test against a grant model
// ============================================================================

module tb_mqv_ecs;
  import mqv_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int NumCores = 8;
  localparam int NumPorts = 8;
  localparam int Entries = 32;
  localparam int NumF = 256;
  localparam int BufCells = 4096;
  localparam int HalfPeriod = 5;
  localparam int WatchdogCycles = 1200000;
  localparam int LossDelay = 40;
  localparam core_id_t CoreId = 3'd2;

  // Signed copies of the package constants for the model's arithmetic
  localparam longint Charge = PaceCharge;
  localparam longint Cap = PaceCap;
  localparam longint Margin = GrantMargin;
  localparam longint Lend = LendCells;

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic                                   clk;
  logic                                   rst_n;
  mqv_credit_cfg_t                        ccfg;
  logic            [              1:0]    phase;
  logic                                   synced;
  logic                                   slot_start;
  logic            [     NumCores-1:0]    peer_restart;
  logic            [     NumCores-1:0]    peer_quiet;
  logic            [     NumCores-1:0]    rx_hdr_valid;
  mqv_hdr_t        [     NumCores-1:0]    rx_hdr;
  mqv_credit_msg_t                        int_req;
  mqv_credit_msg_t [     NumCores-1:0]    gnt;
  logic            [     NumCores-1:0]    tx_sent;
  logic            [     NumCores-1:0]    wake;
  logic            [     NumCores-1:0]    acc_valid;
  mqv_acc_ev_t     [     NumCores-1:0]    acc;
  logic            [     NumCores-1:0]    lost_valid;
  logic            [     NumCores-1:0][8:0] lost_cells;
  logic            [              1:0]    rel_valid;
  mqv_rel_cell_t   [              1:0]    rel;
  pair_seq_t       [     NumCores-1:0]    rsq_head;
  logic            [     NumCores-1:0]    rsq_drained;
  logic            [     NumCores-1:0]    report_valid;
  mqv_report_t     [     NumCores-1:0]    report;
  logic            [     NumCores-1:0]    restart_wait;
  logic            [     NumPorts-1:0]    out_free;
  logic            [              1:0]    drop_free;
  port_id_t        [              1:0]    drop_port;
  logic                                   timeout_valid;
  mqv_flow_t                              timeout_flow;
  logic            [             12:0]    ebuf_free;
  mqv_grant_t      [     NumPorts-1:0][1:0] grant;
  logic            [     NumCores-1:0][12:0] inflight;
  logic            [     NumPorts-1:0][12:0] port_used;
  logic            [     NumPorts-1:0][5:0] port_lent;
  logic            [             12:0]    free_count;
  mqv_ecs_ev_t                            ev;

  mqv_ecs #(
      .Cfg(MqvDefaultCfg)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .ccfg_i        (ccfg),
      .core_id_i     (CoreId),
      .slot_start_i  (slot_start),
      .peer_restart_i(peer_restart),
      .peer_quiet_i  (peer_quiet),
      .rx_hdr_valid_i(rx_hdr_valid),
      .rx_hdr_i      (rx_hdr),
      .int_req_i     (int_req),
      .gnt_o         (gnt),
      .tx_sent_i     (tx_sent),
      .wake_o        (wake),
      .acc_valid_i   (acc_valid),
      .acc_i         (acc),
      .lost_valid_i  (lost_valid),
      .lost_cells_i  (lost_cells),
      .rel_valid_i   (rel_valid),
      .rel_i         (rel),
      .head_i        (rsq_head),
      .drained_i     (rsq_drained),
      .report_valid_i(report_valid),
      .report_i      (report),
      .restart_wait_i(restart_wait),
      .out_free_i    (out_free),
      .drop_free_i   (drop_free),
      .drop_port_i   (drop_port),
      .timeout_valid_i(timeout_valid),
      .timeout_flow_i (timeout_flow),
      .ebuf_free_i   (ebuf_free),
      .grant_o       (grant),
      .inflight_o    (inflight),
      .port_used_o   (port_used),
      .port_lent_o   (port_lent),
      .free_o        (free_count),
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
      if (failed < 30) begin
        $display("FAIL @%0d: %s", cycle, what);
      end
    end
  endtask

  function automatic int mod128(longint value);
    return int'(((value % 128) + 128) % 128);
  endfunction

  function automatic int mod64(longint value);
    return int'(((value % 64) + 64) % 64);
  endfunction

  // Flow index {source, port, class}, message entry {port, class}, port
  // index {source, class}
  function automatic int fidx(int x, int p, int c);
    return x * 32 + p * 4 + c;
  endfunction

  // ==========================================================================
  // Reference model of section 14 (output module side)
  // ==========================================================================

  int     m_R          [NumF];
  longint m_G          [NumF];
  int     m_sent       [NumF];
  bit     m_mark_old   [NumF];
  bit     m_mark_new   [NumF];
  int     m_expect     [NumF];
  bit     m_open       [NumF];
  int     m_pointer    [NumCores];
  int     m_wait       [NumCores];
  bit     m_wake       [NumCores];
  bit     m_sent_seen  [NumCores];
  longint m_F          [NumCores];
  longint m_U          [NumPorts];
  longint m_L          [NumPorts];
  longint m_B          [NumPorts];
  longint m_refund     [NumPorts];
  int     m_pc         [NumPorts];
  int     m_nc         [NumPorts];
  int     m_ps         [NumPorts][4];
  int     m_ns         [NumPorts][4];
  bit     m_owner_ok   [NumPorts];
  int     m_owner      [NumPorts];
  int     m_lend_ptr   [NumPorts];
  longint m_owed       [NumF];
  longint m_due        [NumPorts];
  longint m_free;
  bit     m_started;
  mqv_credit_msg_t m_field_now  [NumCores];
  mqv_credit_msg_t m_field_next [NumCores];
  mqv_grant_t      m_grant_now  [NumPorts][2];
  mqv_grant_t      m_grant_next [NumPorts][2];
  longint m_U_shown    [NumPorts];
  int     m_expect_shown[NumF];
  bit     m_open_shown [NumF];
  longint m_L_shown    [NumPorts];
  longint m_F_shown    [NumCores];
  int     m_cnt_grants [NumPorts];
  int     m_cnt_lent   [NumPorts];
  int     m_cnt_nospace[NumPorts];
  int     m_cnt_stale  [NumCores];
  int     m_cnt_wake   [NumCores];
  longint m_K          [NumCores][NumPorts];
  longint m_unreleased [NumCores];

  // Sequence reports: the one held per source, the head and drain flag as
  // presented in the cycle before, and the outcomes
  bit     m_rep_valid  [NumCores];
  bit     m_rep_start  [NumCores];
  int     m_rep_f      [NumCores];
  int     m_rep_s      [NumCores];
  int     m_rep_pos    [NumCores];
  int     m_head_seen  [NumCores];
  bit     m_drained_seen[NumCores];
  bit     m_settled_now[NumCores];
  bit     m_res_now    [NumCores];
  int     m_rep_taken;
  int     m_rep_ignored;
  int     m_rep_passed;
  int     m_rep_settle;
  int     m_resolved;
  longint m_res_cells;
  int     m_res_last_n;

  // Restart schedule of each source: pulse cycles and one quiet period
  bit     rs_pulse     [NumCores][longint];
  longint rs_quiet_from[NumCores];
  longint rs_quiet_to  [NumCores];
  longint released_n   [NumCores];
  int     settles;

  function automatic bit quiet_at(int x, longint t);
    return t >= rs_quiet_from[x] && t < rs_quiet_to[x];
  endfunction

  // Events of x are ignored while it is quiet and in the cycle after a pulse
  function automatic bit ignored(int x, longint t);
    return quiet_at(x, t) || rs_pulse[x].exists(t - 1);
  endfunction

  // Losses, releases and reports of x stay ignored through the restart wait
  // that the resequencer drives, from the cycle after a pulse until the
  // quiet period has ended and every release of the flush has been
  // presented
  bit     w_wait       [NumCores];

  function automatic bit ignored_old(int x, longint t);
    return ignored(x, t) || w_wait[x];
  endfunction

  function automatic void model_reset();
    foreach (m_R[f]) begin
      m_R[f] = 0;
      m_G[f] = 0;
      m_sent[f] = 0;
      m_mark_old[f] = 0;
      m_mark_new[f] = 0;
      m_expect[f] = 0;
      m_open[f] = 0;
      m_owed[f] = 0;
    end
    foreach (m_K[x, p]) m_K[x][p] = 0;
    foreach (m_unreleased[x]) m_unreleased[x] = 0;
    foreach (m_rep_valid[x]) begin
      m_rep_valid[x]    = 0;
      m_rep_start[x]    = 0;
      m_head_seen[x]    = 0;
      m_drained_seen[x] = 1;
      m_settled_now[x]  = 0;
      m_res_now[x]      = 0;
    end
    m_rep_taken   = 0;
    m_rep_ignored = 0;
    m_rep_passed  = 0;
    m_rep_settle  = 0;
    m_resolved    = 0;
    m_res_cells   = 0;
    m_res_last_n  = 0;
    foreach (w_wait[x]) begin
      w_wait[x] = 0;
    end
    foreach (m_pointer[x]) begin
      m_pointer[x] = 0;
      m_wait[x] = 0;
      m_wake[x] = 0;
      m_sent_seen[x] = 0;
      m_F[x] = 0;
      m_F_shown[x] = 0;
      m_field_now[x] = '0;
      m_field_next[x] = '0;
      m_cnt_stale[x] = 0;
      m_cnt_wake[x] = 0;
    end
    foreach (m_U[p]) begin
      m_U[p] = 0;
      m_L[p] = 0;
      m_B[p] = Cap;
      m_refund[p] = 0;
      m_pc[p] = 0;
      m_nc[p] = 0;
      for (int c = 0; c < 4; c++) begin
        m_ps[p][c] = 0;
        m_ns[p][c] = 0;
      end
      m_owner_ok[p] = 0;
      m_owner[p] = 0;
      m_lend_ptr[p] = 0;
      m_due[p] = 0;
      m_U_shown[p] = 0;
      m_L_shown[p] = 0;
      m_cnt_grants[p] = 0;
      m_cnt_lent[p] = 0;
      m_cnt_nospace[p] = 0;
      m_grant_now[p][0] = '0;
      m_grant_now[p][1] = '0;
      m_grant_next[p][0] = '0;
      m_grant_next[p][1] = '0;
    end
    m_free = 0;
    m_started = 0;
  endfunction

  // A decrease of the port's count comes off the lent part first
  function automatic void model_release(int p, longint cells);
    m_U[p] -= cells;
    m_L[p] = (m_L[p] > cells) ? m_L[p] - cells : 0;
    if (m_U[p] < 0) $display("model: port %0d count below zero", p);
  endfunction

  function automatic void model_request(int x, int e, int count);
    int f;
    int d;
    f = x * 32 + e;
    if (ignored(x, cycle)) return;
    d = (count - m_R[f] + 128) % 128;
    if (d >= 1 && d <= 63) m_R[f] = count;
    else if (d == 0) m_mark_new[f] = 1;
    else m_cnt_stale[x]++;
  endfunction

  function automatic void model_accept(mqv_acc_ev_t a);
    int x;
    int p;
    x = int'(a.flow.src);
    p = int'(a.flow.port);
    m_F[x]--;
    m_K[x][p]--;
    m_unreleased[x]++;
    if (!a.stored) model_release(p, 1);
    m_refund[p] += 16 * (240 - int'(a.len));
  endfunction

  function automatic void model_lost(int x, int cells);
    m_F[x] -= cells;
  endfunction

  // Restart of source x, after the other events of the cycle
  function automatic void model_restart(int x);
    for (int e = 0; e < Entries; e++) begin
      int f;
      f = x * 32 + e;
      m_R[f] = 0;
      m_G[f] = 0;
      m_sent[f] = 0;
      m_mark_old[f] = 0;
      m_mark_new[f] = 0;
      m_expect[f] = 0;
      m_open[f] = 0;
      m_owed[f] = 0;
    end
    for (int p = 0; p < NumPorts; p++) begin
      if (m_owner[p] / 4 == x) m_due[p] = 0;
    end
    released_n[x] += m_F[x];
    m_F[x] = 0;
    m_unreleased[x] = 0;
    m_rep_valid[x] = 0;
    for (int p = 0; p < NumPorts; p++) begin
      if (m_K[x][p] < 0) $display("model: source %0d port %0d charge below zero", x, p);
      model_release(p, m_K[x][p]);
      m_K[x][p] = 0;
    end
  endfunction

  function automatic void model_free(int p);
    model_release(p, 1);
  endfunction

  function automatic void model_release_cell(mqv_rel_cell_t r);
    int f;
    int gap;
    f = int'({r.flow.src, r.flow.port, r.flow.cls});
    if (ignored_old(int'(r.flow.src), cycle)) return;
    m_unreleased[int'(r.flow.src)]--;
    gap = mod64(int'(r.flow_seq) - m_expect[f]);
    // The release uses the grants of its cell and of the cells skipped
    m_owed[f] = (m_owed[f] > gap + 1) ? m_owed[f] - gap - 1 : 0;
    if (m_owner[int'(r.flow.port)] == int'({r.flow.src, r.flow.cls})) begin
      m_due[int'(r.flow.port)] = (m_due[int'(r.flow.port)] > gap + 1) ?
          m_due[int'(r.flow.port)] - gap - 1 : 0;
    end
    m_K[int'(r.flow.src)][int'(r.flow.port)] -= gap;
    if (gap != 0) model_release(int'(r.flow.port), gap);
    if (r.lost) m_open[f] = 0;
    else if (r.sop) m_open[f] = !r.eop;
    else m_open[f] = m_open[f] && gap == 0 && !r.eop;
    m_expect[f] = mod128(m_expect[f] + gap + 1);
  endfunction

  // A source with nothing in flight and every release in has lost what is
  // still charged to it. Seen after the grants of this cycle and the events
  // of the previous one.
  function automatic void model_settle();
    for (int x = 0; x < NumCores; x++) begin
      bit charged;
      m_settled_now[x] = 0;
      charged = 0;
      for (int p = 0; p < NumPorts; p++) charged |= m_K[x][p] != 0;
      if (m_F[x] != 0 || m_unreleased[x] != 0 || !charged || rs_pulse[x].exists(cycle)) continue;
      for (int p = 0; p < NumPorts; p++) begin
        model_release(p, m_K[x][p]);
        m_K[x][p] = 0;
      end
      for (int e = 0; e < Entries; e++) begin
        int f;
        f = x * 32 + e;
        if (mod128(m_G[f]) % 64 != m_expect[f] % 64) m_open[f] = 0;
        m_expect[f] = mod128(m_G[f]);
        m_owed[f] = 0;
      end
      for (int p = 0; p < NumPorts; p++) begin
        if (m_owner[p] / 4 == x) m_due[p] = 0;
      end
      m_settled_now[x] = 1;
      settles++;
    end
  endfunction

  // A held report resolves when the head and drain flag presented in the
  // cycle before meet its position, one source a cycle, the lowest first.
  // The lost cells of the flow are the stamp count less the expected count.
  function automatic void model_resolve();
    bit picked;
    picked = 0;
    for (int x = 0; x < NumCores; x++) begin
      int offset;
      m_rep_start[x] = m_rep_valid[x];
      m_res_now[x]   = 0;
      if (!m_rep_valid[x]) continue;
      if (rs_pulse[x].exists(cycle) || m_settled_now[x]) begin
        if (m_settled_now[x]) m_rep_settle++;
        m_rep_valid[x] = 0;
        continue;
      end
      offset = (m_rep_pos[x] - m_head_seen[x] + 512) % 512;
      if (offset == 0 && m_drained_seen[x]) begin
        int f;
        int p;
        int n;
        if (picked) continue;
        picked = 1;
        f = m_rep_f[x];
        p = (f % 32) / 4;
        n = mod128(m_rep_s[x] - m_expect[f]);
        if (n > m_K[x][p]) $display("model: report of flow %0d releases %0d of %0d", f, n, m_K[x][p]);
        m_K[x][p] -= n;
        if (n != 0) model_release(p, n);
        m_owed[f] = (m_owed[f] > n) ? m_owed[f] - n : 0;
        if (m_owner[p] == x * 4 + f % 4) m_due[p] = (m_due[p] > n) ? m_due[p] - n : 0;
        m_expect[f] = m_rep_s[x];
        m_res_now[x]   = 1;
        m_rep_valid[x] = 0;
        m_resolved++;
        m_res_cells += n;
        m_res_last_n = n;
      end else if (offset >= 256) begin
        m_rep_valid[x] = 0;
        m_rep_passed++;
      end
    end
  endfunction

  // A report of an IDLE or SLEEP cell on the static path, taken when none
  // was held at the start of the cycle and the source is not held
  function automatic void model_report(int x, mqv_hdr_t h);
    if (m_rep_start[x] || rs_pulse[x].exists(cycle) || ignored(x, cycle) || w_wait[x]
        || m_settled_now[x]) begin
      m_rep_ignored++;
      return;
    end
    m_rep_valid[x] = 1;
    m_rep_f[x]     = x * 32 + int'({h.port, h.cls});
    m_rep_s[x]     = int'({h.sop, h.flow_seq});
    m_rep_pos[x]   = int'(h.pair_seq);
    m_rep_taken++;
  endfunction

  function automatic int room_of(int f);
    return (m_R[f] + int'(ccfg.allow[f%4]) - mod128(m_G[f]) + 256) % 128;
  endfunction

  // Room within the request, without the allowance
  function automatic int asked_of(int f);
    return (m_R[f] - mod128(m_G[f]) + 256) % 128;
  endfunction

  function automatic int weight(int w);
    return (w == 0) ? 1 : w;
  endfunction

  // Weighted choice of section 14.5 over candidates cand[x][c]; returns
  // x * 4 + c or -1, and moves the pointers
  function automatic int weighted(int p, bit cand[8][4]);
    bit   classes[4];
    bit   any;
    int   c;
    int   x;
    any = 0;
    for (int k = 0; k < 4; k++) begin
      classes[k] = 0;
      for (int s = 0; s < 8; s++) classes[k] |= cand[s][k];
      any |= classes[k];
    end
    if (!any) return -1;
    if (classes[m_pc[p]] && m_nc[p] < weight(int'(ccfg.class_weight[m_pc[p]]))) begin
      c = m_pc[p];
      m_nc[p]++;
    end else begin
      c = -1;
      for (int k = 1; k <= 4 && c < 0; k++) if (classes[(m_pc[p] + k) % 4]) c = (m_pc[p] + k) % 4;
      m_pc[p] = c;
      m_nc[p] = 1;
    end
    if (cand[m_ps[p][c]][c] && m_ns[p][c] < weight(int'(ccfg.src_weight[m_ps[p][c]]))) begin
      x = m_ps[p][c];
      m_ns[p][c]++;
    end else begin
      x = -1;
      for (int k = 1; k <= 8 && x < 0; k++) begin
        if (cand[(m_ps[p][c] + k) % 8][c]) x = (m_ps[p][c] + k) % 8;
      end
      m_ps[p][c] = x;
      m_ns[p][c] = 1;
    end
    return x * 4 + c;
  endfunction

  // Grants of the slot just decided, applied after that slot's events
  function automatic void model_apply();
    for (int p = 0; p < NumPorts; p++) begin
      int n;
      n = 0;
      for (int k = 0; k < 2; k++) begin
        mqv_grant_t g;
        g = m_grant_next[p][k];
        if (ignored(int'(g.src), cycle)) g.valid = 1'b0;
        m_grant_now[p][k] = g;
        if (!g.valid) continue;
        n++;
        m_K[int'(g.src)][p]++;
        m_G[fidx(int'(g.src), p, int'(g.cls))]++;
        m_owed[fidx(int'(g.src), p, int'(g.cls))]++;
        m_F[int'(g.src)]++;
        m_U[p]++;
        if (g.lent) m_L[p]++;
        m_cnt_grants[p]++;
        if (g.lent) m_cnt_lent[p]++;
      end
      if (m_grant_now[p][0].valid && m_grant_now[p][0].lent) begin
        m_due[p] = m_owed[fidx(int'(m_grant_now[p][0].src), p, int'(m_grant_now[p][0].cls))];
      end
      begin
        longint refill;
        refill = Cap - m_B[p];
        if (refill < 0) refill = 0;
        if (refill > longint'(ccfg.rate[p])) refill = longint'(ccfg.rate[p]);
        m_B[p] = m_B[p] + refill + m_refund[p] - Charge * n;
        if (m_B[p] > 524287) m_B[p] = 524287;
      end
      m_refund[p] = 0;
    end
  endfunction

  function automatic void model_sent(int x, bit sent);
    int f;
    m_sent_seen[x] = 0;
    if (!m_field_now[x].valid || !sent || ignored(x, cycle)) return;
    f = x * 32 + int'(m_field_now[x].entry);
    m_sent[f] = int'(m_field_now[x].count);
    m_mark_old[f] = 0;
    m_pointer[x] = (int'(m_field_now[x].entry) + 1) % Entries;
    m_wake[x] = 0;
    m_sent_seen[x] = 1;
  endfunction

  function automatic void model_decide(longint free_in);
    bit  pending [NumF];
    longint pool_used;
    longint pool_size;
    bit  pool_ok;
    bit  free_ok;
    longint f_total;

    // Message choice and control wake
    for (int f = 0; f < NumF; f++) begin
      pending[f] = m_mark_old[f] || m_mark_new[f] || mod128(m_G[f]) != m_sent[f];
      m_mark_old[f] = m_mark_old[f] || m_mark_new[f];
      m_mark_new[f] = 0;
    end
    for (int x = 0; x < NumCores; x++) begin
      bit any;
      int chosen;
      any = 0;
      chosen = m_pointer[x];
      for (int k = Entries - 1; k >= 0; k--) begin
        if (pending[x*32+(m_pointer[x]+k)%Entries]) begin
          chosen = (m_pointer[x] + k) % Entries;
          any = 1;
        end
      end
      if (x == int'(CoreId) || ccfg.ctrl_wait == 0 || !any || m_sent_seen[x]) begin
        m_wait[x] = 0;
      end else if (m_wait[x] + 1 == int'(ccfg.ctrl_wait)) begin
        m_wait[x] = 0;
        m_wake[x] = 1;
        m_cnt_wake[x]++;
      end else begin
        m_wait[x]++;
      end
      m_field_next[x].valid = 1'b1;
      m_field_next[x].entry = 5'(chosen);
      m_field_next[x].count = 7'(mod128(m_G[x*32+chosen]));
    end

    // Space shared by every port
    pool_used = 0;
    for (int p = 0; p < NumPorts; p++) begin
      if (m_U[p] - m_L[p] > ccfg.port_min) pool_used += m_U[p] - m_L[p] - ccfg.port_min;
    end
    pool_size = BufCells - NumPorts * (longint'(ccfg.port_min) + Lend);
    pool_ok = pool_used + Margin <= pool_size;
    f_total = 0;
    for (int x = 0; x < NumCores; x++) f_total += m_F[x];
    free_ok = free_in - f_total >= FreeMargin;
    m_free = (free_in > f_total) ? free_in - f_total : 0;

    // Grant decision of every port
    for (int p = 0; p < NumPorts; p++) begin
      bit cand  [8][4];
      bit cand2 [8][4];
      bit lend_cand  [8][4];
      bit lend_cand2 [8][4];
      bit any;
      bit ord1;
      bit ord2;
      longint O;
      int first;
      m_grant_next[p][0] = '0;
      m_grant_next[p][1] = '0;
      any = 0;
      for (int x = 0; x < 8; x++) begin
        for (int c = 0; c < 4; c++) begin
          int room;
          room = room_of(fidx(x, p, c));
          cand[x][c]  = room >= 1 && room <= 63 && !ignored(x, cycle + 1);
          cand2[x][c] = room >= 2 && room <= 63 && !ignored(x, cycle + 1);
          room = asked_of(fidx(x, p, c));
          lend_cand[x][c]  = room >= 1 && room <= 63 && !ignored(x, cycle + 1);
          lend_cand2[x][c] = room >= 2 && room <= 63 && !ignored(x, cycle + 1);
          any |= cand[x][c];
        end
      end
      O = m_U[p] - m_L[p];
      ord1 = (m_U[p] + 1 <= ccfg.port_cap) && (O + 1 <= ccfg.port_min || pool_ok) && free_ok;
      ord2 = (m_U[p] + 2 <= ccfg.port_cap) && (O + 2 <= ccfg.port_min || pool_ok) && free_ok;
      if (!any || m_B[p] <= 0) continue;
      if (ord1) begin
        first = weighted(p, cand);
        m_grant_next[p][0] = '{valid: 1'b1, src: 3'(first / 4), cls: 2'(first % 4), lent: 1'b0};
        cand[first/4][first%4] = cand2[first/4][first%4];
        if (ord2 && m_B[p] > Charge) begin
          int second;
          second = weighted(p, cand);
          if (second >= 0) begin
            m_grant_next[p][1] = '{valid: 1'b1, src: 3'(second / 4), cls: 2'(second % 4),
                                   lent: 1'b0};
          end
        end
      end else begin
        int owner;
        owner = -1;
        if (m_owner_ok[p] && (m_open[fidx(m_owner[p]/4, p, m_owner[p]%4)] || m_due[p] > 0)) begin
          if (lend_cand[m_owner[p]/4][m_owner[p]%4]) owner = m_owner[p];
        end else begin
          for (int k = 0; k < 32 && owner < 0; k++) begin
            int i;
            i = (m_lend_ptr[p] + k) % 32;
            if (m_open[fidx(i/4, p, i%4)] && lend_cand[i/4][i%4]) owner = i;
          end
          m_owner_ok[p] = owner >= 0;
          if (owner >= 0) begin
            m_owner[p] = owner;
            m_lend_ptr[p] = (owner + 1) % 32;
          end
        end
        if (owner >= 0 && m_L[p] + 1 <= Lend && free_ok) begin
          m_grant_next[p][0] = '{valid: 1'b1, src: 3'(owner / 4), cls: 2'(owner % 4), lent: 1'b1};
          if (m_L[p] + 2 <= Lend && m_B[p] > Charge && lend_cand2[owner/4][owner%4]) begin
            m_grant_next[p][1] = m_grant_next[p][0];
          end
        end
      end
      if (!m_grant_next[p][0].valid) m_cnt_nospace[p]++;
    end
  endfunction

  // ==========================================================================
  // Environment: input modules, fabric, resequencer and egress buffer
  // ==========================================================================

  typedef struct {
    int     x;
    int     p;
    int     c;
    int     seq;
    int     len;
    bit     sop;
    bit     eop;
    bit     lose;
    bit     nobuf;
    longint due;
  } cell_t;

  typedef struct {
    cell_t  fcell;
    bit     missing;
    longint declare;
  } entry_t;

  // Input modules: a VOQ per flow holding packets as fcell lengths
  int     im_cells    [NumF][$];
  bit     im_sop      [NumF][$];
  bit     im_eop      [NumF][$];
  longint im_E        [NumF];
  longint im_S        [NumF];
  longint im_G        [NumF];
  int     im_sent     [NumF];
  int     im_pointer  [NumCores];
  int     im_rr       [NumCores];
  int     im_rate;
  int     im_latency  [NumCores];
  longint im_last_due [NumCores];
  bit     im_deaf     [NumCores];
  int     im_repeat_at[NumCores];

  cell_t  fabric      [NumCores][$];
  entry_t window      [NumCores][$];
  mqv_rel_cell_t rel_q [$];
  bit     rel_flush   [$];
  longint rel_at      [$];
  bit     rel_stall;

  // Pair positions: the next pair_seq stamped toward this OM, the
  // resequencer's head, and each sender's report pointer
  int     w_pair      [NumCores];
  int     w_head      [NumCores];
  int     rep_ptr     [NumCores];
  int     report_percent;
  int     force_voq   [NumCores];
  int     flush_lost  [NumCores];
  int     drop_q      [$];
  int     port_pkts   [NumPorts][$];
  int     open_cells  [NumF];
  bit     open_pkt    [NumF];
  int     eb_expect   [NumF];
  bit     eb_seen     [NumF];
  longint allocated;
  bit     host_stall  [NumPorts];
  int     host_period;

  // Counts for the conservation check
  longint issued      [NumCores];
  longint accepted_n  [NumCores];
  longint lost_n      [NumCores];
  longint issued_hist [4][NumCores];
  longint resolved_hist[4][NumCores];
  longint port_bytes  [NumPorts];
  longint pkts_out    [NumPorts];
  longint lent_seen;
  longint overflow_n;

  int     req_drop_percent;
  int     req_stale_percent;
  int     foreign_percent;
  int     sent_percent;
  int     lose_percent;
  int     lose_run    [NumF];
  int     nobuf_percent;
  int     pkt_min;
  int     pkt_max;
  int     short_len;
  int     traffic_percent;
  bit     traffic_on;
  bit     port_only;
  int     only_port;
  int     link_offset [NumCores];
  mqv_hdr_t link_hdr  [NumCores];
  bit     link_due    [NumCores];
  mqv_hdr_t inject_hdr;
  int     inject_link;
  bit     inject_due;

  function automatic void world_reset();
    foreach (im_E[f]) begin
      im_cells[f].delete();
      im_sop[f].delete();
      im_eop[f].delete();
      im_E[f] = 0;
      im_S[f] = 0;
      im_G[f] = 0;
      im_sent[f] = 0;
      open_cells[f] = 0;
      open_pkt[f] = 0;
      eb_expect[f] = 0;
      eb_seen[f] = 0;
      lose_run[f] = 0;
    end
    foreach (im_pointer[x]) begin
      rs_pulse[x].delete();
      rs_quiet_from[x] = -1;
      rs_quiet_to[x] = -1;
      released_n[x] = 0;
      flush_lost[x] = 0;
      im_pointer[x] = 0;
      im_rr[x] = 0;
      im_last_due[x] = 0;
      fabric[x].delete();
      window[x].delete();
      issued[x] = 0;
      accepted_n[x] = 0;
      lost_n[x] = 0;
      link_due[x] = 0;
      im_deaf[x] = 0;
      w_pair[x] = 0;
      w_head[x] = 0;
      rep_ptr[x] = 0;
      force_voq[x] = -1;
      for (int k = 0; k < 4; k++) begin
        issued_hist[k][x] = 0;
        resolved_hist[k][x] = 0;
      end
    end
    foreach (port_pkts[p]) begin
      port_pkts[p].delete();
      port_bytes[p] = 0;
      pkts_out[p] = 0;
    end
    rel_q.delete();
    rel_flush.delete();
    rel_at.delete();
    drop_q.delete();
    allocated = 0;
  endfunction

  function automatic int im_request(int f);
    longint q;
    q = im_E[f];
    if (im_G[f] + ccfg.window < q) q = im_G[f] + ccfg.window;
    return mod128(q);
  endfunction

  function automatic void im_add_packet(int f, int cells, int last_len);
    for (int k = 0; k < cells; k++) begin
      im_cells[f].push_back((k == cells - 1) ? last_len : 240);
      im_sop[f].push_back(k == 0);
      im_eop[f].push_back(k == cells - 1);
    end
    im_E[f] += cells;
  endfunction

  function automatic void im_hear_grant(int x, mqv_credit_msg_t field);
    int f;
    int d;
    if (im_deaf[x] || ignored(x, cycle)) return;
    f = x * 32 + int'(field.entry);
    d = (int'(field.count) - mod128(im_G[f]) + 128) % 128;
    if (d >= 1 && d <= 63) im_G[f] += d;
  endfunction

  // One request message of source x for this slot
  function automatic mqv_credit_msg_t im_message(int x);
    mqv_credit_msg_t msg;
    int chosen;
    chosen = im_pointer[x];
    for (int k = Entries - 1; k >= 0; k--) begin
      int f;
      f = x * 32 + (im_pointer[x] + k) % Entries;
      if (im_request(f) != im_sent[f]) chosen = (im_pointer[x] + k) % Entries;
    end
    // A blocked source repeats one of its requests now and then
    if (im_repeat_at[x] > 0 && cycle % im_repeat_at[x] < 4) chosen = $urandom_range(Entries - 1);
    im_sent[x*32+chosen] = im_request(x * 32 + chosen);
    im_pointer[x] = (chosen + 1) % Entries;
    msg.valid = 1'b1;
    msg.entry = 5'(chosen);
    msg.count = 7'(im_request(x * 32 + chosen));
    return msg;
  endfunction

  // Picks of source x in this slot toward this OM
  function automatic void im_pick(int x);
    for (int n = 0; n < im_rate; n++) begin
      for (int t = 0; t < Entries; t++) begin
        int f;
        f = x * 32 + (im_rr[x] + t) % Entries;
        if (im_G[f] - im_S[f] > 0 && im_cells[f].size() > 0) begin
          cell_t fcell;
          fcell.x     = x;
          fcell.p     = (f % 32) / 4;
          fcell.c     = f % 4;
          fcell.seq   = mod64(im_S[f]);
          fcell.len   = im_cells[f].pop_front();
          fcell.sop   = im_sop[f].pop_front();
          fcell.eop   = im_eop[f].pop_front();
          fcell.lose  = lose_run[f] > 0 || $urandom_range(999) < lose_percent;
          if (lose_run[f] > 0) lose_run[f]--;
          fcell.nobuf = !fcell.lose && $urandom_range(999) < nobuf_percent;
          fcell.due   = cycle + im_latency[x];
          if (fcell.due <= im_last_due[x]) fcell.due = im_last_due[x] + 1;
          im_last_due[x] = fcell.due;
          im_S[f]++;
          w_pair[x] = (w_pair[x] + 1) % 512;
          fabric[x].push_back(fcell);
          im_rr[x] = (im_rr[x] + t + 1) % Entries;
          break;
        end
      end
    end
  endfunction

  // Source x restarts: its input module voids its credits toward this OM,
  // its cells on the way are dropped, its window is flushed (present
  // entries released and freed, missing ones before the last present one
  // reported lost) and its open packets are freed. Its flow_seq toward
  // this OM starts again at 0.
  int owner_restarts;

  function automatic void world_restart(int x);
    int run;
    for (int e = 0; e < Entries; e++) begin
      int f;
      f = x * 32 + e;
      im_E[f] -= im_S[f];
      im_S[f] = 0;
      im_G[f] = 0;
      im_sent[f] = -1;
      for (int k = 0; k < open_cells[f]; k++) drop_q.push_back(e / 4);
      open_cells[f] = 0;
      open_pkt[f] = 0;
      eb_seen[f] = 0;
    end
    fabric[x].delete();
    im_last_due[x] = cycle;
    w_pair[x] = 0;
    w_head[x] = 0;
    // Releases of x still queued go first, flushed, then the window
    begin
      mqv_rel_cell_t keep [$];
      mqv_rel_cell_t own [$];
      longint keep_at [$];
      longint own_at [$];
      foreach (rel_q[k]) begin
        if (int'(rel_q[k].flow.src) == x) begin
          own.push_back(rel_q[k]);
          own_at.push_back(rel_at[k]);
        end else begin
          keep.push_back(rel_q[k]);
          keep_at.push_back(rel_at[k]);
        end
      end
      rel_q.delete();
      rel_flush.delete();
      rel_at.delete();
      foreach (own[k]) begin
        rel_q.push_back(own[k]);
        rel_flush.push_back(1'b1);
        rel_at.push_back(own_at[k]);
      end
      foreach (window[x][k]) begin
        if (!window[x][k].missing) begin
          mqv_rel_cell_t r;
          r = '0;
          r.flow.src = core_id_t'(x);
          r.flow.port = port_id_t'(window[x][k].fcell.p);
          r.flow.cls = cls_t'(window[x][k].fcell.c);
          r.flow_seq = flow_seq_t'(window[x][k].fcell.seq);
          r.sop = window[x][k].fcell.sop;
          r.eop = window[x][k].fcell.eop;
          r.len = 8'(window[x][k].fcell.len);
          r.lost = window[x][k].fcell.nobuf;
          rel_q.push_back(r);
          rel_flush.push_back(1'b1);
          rel_at.push_back(cycle);
        end
      end
      foreach (keep[k]) begin
        rel_q.push_back(keep[k]);
        rel_flush.push_back(1'b0);
        rel_at.push_back(keep_at[k]);
      end
    end
    run = 0;
    foreach (window[x][k]) begin
      if (window[x][k].missing) begin
        run++;
      end else begin
        flush_lost[x] += run;
        run = 0;
      end
    end
    window[x].delete();
  endfunction

  function automatic bit flush_pending(int x);
    foreach (rel_q[k]) if (rel_flush[k] && int'(rel_q[k].flow.src) == x) return 1;
    return flush_lost[x] != 0;
  endfunction

  task automatic restart_source(input int x, input int quiet_slots);
    longint t;
    t = longint'(cycle) + 2 + $urandom_range(3);
    rs_pulse[x][t] = 1;
    rs_pulse[x][t+4*(quiet_slots/2)+$urandom_range(3)] = 1;
    rs_quiet_from[x] = t + $urandom_range(1);
    rs_quiet_to[x] = t + 4 * quiet_slots + $urandom_range(3);
  endtask

  task automatic new_traffic();
    if (!traffic_on) return;
    for (int x = 0; x < NumCores; x++) begin
      for (int e = 0; e < Entries; e++) begin
        int f;
        int cells;
        int bytes;
        f = x * 32 + e;
        if (port_only && e / 4 != only_port) continue;
        if (im_E[f] - im_S[f] > 60 || $urandom_range(999) >= traffic_percent) continue;
        bytes = $urandom_range(pkt_max, pkt_min);
        cells = (bytes + 239) / 240;
        im_add_packet(f, cells, bytes - 240 * (cells - 1));
      end
    end
  endtask

  // ==========================================================================
  // Stimulus per cycle
  // ==========================================================================

  // DATA, IDLE or SLEEP, IDLE when a report is forced
  function automatic mqv_cell_type_e cell_type(int x);
    int pick;
    if (force_voq[x] >= 0) return CellIdle;
    pick = $urandom_range(7);
    return (pick < 4) ? CellData : (pick < 7) ? CellIdle : CellSleep;
  endfunction

  // The sequence report of an IDLE or SLEEP cell, read with the picks of the
  // slot, or the fields of a DATA cell, which carry no report
  function automatic void add_report(inout mqv_hdr_t h, input int x);
    int e;
    int count;
    if (h.ctype == CellData) begin
      h.eop      = 1'($urandom);
      h.sop      = 1'($urandom);
      h.pair_seq = pair_seq_t'($urandom);
      h.flow_seq = flow_seq_t'($urandom);
      return;
    end
    if (force_voq[x] < 0 && $urandom_range(99) >= report_percent) return;
    e = (force_voq[x] >= 0) ? force_voq[x] : rep_ptr[x];
    if (force_voq[x] >= 0) force_voq[x] = -1;
    else rep_ptr[x] = (rep_ptr[x] + 1) % Entries;
    count      = mod128(im_S[x*32+e]);
    h.eop      = 1'b1;
    h.port     = port_id_t'(e / 4);
    h.cls      = cls_t'(e % 4);
    h.pair_seq = pair_seq_t'(w_pair[x]);
    h.flow_seq = flow_seq_t'(count % 64);
    h.sop      = 1'(count / 64);
  endfunction

  task automatic slot_boundary();
    mqv_credit_msg_t msg;

    // Grants decided last slot show now and count after that slot's events
    if (m_started) model_apply();
    m_started = 1;
    for (int p = 0; p < NumPorts; p++) begin
      m_U_shown[p] = m_U[p];
      m_L_shown[p] = m_L[p];
    end
    for (int x = 0; x < NumCores; x++) m_F_shown[x] = m_F[x];
    foreach (m_expect[f]) begin
      m_expect_shown[f] = m_expect[f];
      m_open_shown[f]   = m_open[f];
    end

    // Grant fields shown now, their sent reports and the input modules
    for (int x = 0; x < NumCores; x++) begin
      bit sent;
      m_field_now[x] = m_field_next[x];
      sent = (x == int'(CoreId)) || ($urandom_range(99) < sent_percent);
      tx_sent[x] = sent;
      model_sent(x, sent);
      if (sent && m_field_now[x].valid) im_hear_grant(x, m_field_now[x]);
    end

    ebuf_free = 13'(BufCells - allocated);
    model_decide(BufCells - allocated);

    new_traffic();
    for (int x = 0; x < NumCores; x++) im_pick(x);

    // Request messages of this slot
    for (int x = 0; x < NumCores; x++) begin
      int link;
      msg  = im_message(x);
      link = (int'(CoreId) - x + NumCores) % NumCores;
      if ($urandom_range(99) < req_stale_percent) begin
        msg.count = 7'(mod128(m_R[x*32+int'(msg.entry)] - $urandom_range(64, 1)));
      end
      if (x == int'(CoreId)) begin
        int_req = msg;
        model_request(x, int'(msg.entry), int'(msg.count));
        // The internal pair's cells come back on RX link 0, whose request
        // fields are ignored and whose reports are taken
        if (force_voq[x] >= 0 || $urandom_range(1) == 0) begin
          link_hdr[0]           = '0;
          link_hdr[0].ctype     = cell_type(x);
          link_hdr[0].src       = CoreId;
          link_hdr[0].dst       = CoreId;
          link_hdr[0].req_valid = 1'b1;
          link_hdr[0].req_voq   = 5'($urandom);
          link_hdr[0].req_count = 7'($urandom);
          add_report(link_hdr[0], x);
          link_due[0]           = 1;
        end
      end else if (force_voq[x] < 0 && $urandom_range(99) < req_drop_percent) begin
        if ($urandom_range(99) < foreign_percent) begin
          link_hdr[link]           = '0;
          link_hdr[link].src       = core_id_t'((x + 1 + $urandom_range(6)) % NumCores);
          link_hdr[link].dst       = CoreId;
          link_hdr[link].req_valid = 1'b1;
          link_hdr[link].req_voq   = 5'($urandom);
          link_hdr[link].req_count = 7'($urandom);
          link_due[link]           = 1;
        end
      end else begin
        link_hdr[link]           = '0;
        link_hdr[link].ctype     = cell_type(x);
        link_hdr[link].src       = core_id_t'(x);
        link_hdr[link].dst       = CoreId;
        link_hdr[link].req_valid = 1'b1;
        link_hdr[link].req_voq   = msg.entry;
        link_hdr[link].req_count = msg.count;
        add_report(link_hdr[link], x);
        link_due[link]           = 1;
      end
    end

    // RX link 0 carries the internal pair through the fabric and is ignored
    if ($urandom_range(99) < foreign_percent / 2) begin
      link_hdr[0]           = '0;
      link_hdr[0].src       = CoreId;
      link_hdr[0].dst       = CoreId;
      link_hdr[0].req_valid = 1'b1;
      link_hdr[0].req_voq   = 5'($urandom);
      link_hdr[0].req_count = 7'($urandom);
      link_due[0]           = 1;
    end

    // A directed header takes the link's place in this slot
    if (inject_due) begin
      link_hdr[inject_link] = inject_hdr;
      link_due[inject_link] = 1;
      inject_due            = 0;
    end
  endtask

  task automatic drive_headers();
    for (int r = 0; r < NumCores; r++) begin
      if (link_due[r] && int'(phase) == link_offset[r]) begin
        rx_hdr_valid[r] = 1'b1;
        rx_hdr[r]       = link_hdr[r];
        link_due[r]     = 0;
        if (int'(link_hdr[r].src) == (int'(CoreId) - r + NumCores) % NumCores && link_hdr[r].eop
            && (link_hdr[r].ctype == CellIdle || link_hdr[r].ctype == CellSleep)) begin
          automatic int x = int'(link_hdr[r].src);
          report_valid[x] = !peer_restart[x] && !restart_wait[x];
          report[x].port  = link_hdr[r].port;
          report[x].cls   = link_hdr[r].cls;
          report[x].count = {link_hdr[r].sop, link_hdr[r].flow_seq};
          report[x].pos   = link_hdr[r].pair_seq;
          model_report(x, link_hdr[r]);
        end
        if (r != 0 && int'(link_hdr[r].src) == (int'(CoreId) - r + NumCores) % NumCores
            && link_hdr[r].req_valid) begin
          model_request(int'(link_hdr[r].src), int'(link_hdr[r].req_voq),
                        int'(link_hdr[r].req_count));
        end
      end
    end
  endtask

  // Arrivals in pair order, up to eight accepts a cycle
  task automatic drive_arrivals();
    int lane;
    lane = 0;
    for (int x = 0; x < NumCores; x++) begin
      if (ignored(x, cycle) || w_wait[x]) continue;
      while (lane < NumCores && fabric[x].size() > 0 && fabric[x][0].due <= cycle) begin
        cell_t  fcell;
        entry_t entry;
        fcell          = fabric[x].pop_front();
        entry.fcell    = fcell;
        entry.missing = fcell.lose;
        entry.declare = cycle + LossDelay;
        window[x].push_back(entry);
        if (fcell.lose) continue;
        acc_valid[lane]       = 1'b1;
        acc[lane].flow.src    = core_id_t'(x);
        acc[lane].flow.port   = port_id_t'(fcell.p);
        acc[lane].flow.cls    = cls_t'(fcell.c);
        acc[lane].len         = 8'(fcell.len);
        acc[lane].stored      = !fcell.nobuf;
        model_accept(acc[lane]);
        accepted_n[x]++;
        port_bytes[fcell.p] += fcell.len;
        if (!fcell.nobuf) begin
          allocated++;
          if (allocated > BufCells) overflow_n++;
        end
        lane++;
      end
    end
  endtask

  // In-order releases, loss declarations, reassembly, host and drops
  task automatic drive_egress();
    int taken;
    for (int x = 0; x < NumCores; x++) begin
      int run;
      run = 0;
      while (window[x].size() > 0) begin
        if (window[x][0].missing && window[x][0].declare <= cycle && run < 255) begin
          void'(window[x].pop_front());
          w_head[x] = (w_head[x] + 1) % 512;
          run++;
        end else if (window[x][0].missing || run > 0) begin
          break;
        end else begin
          entry_t        entry;
          mqv_rel_cell_t r;
          entry      = window[x].pop_front();
          w_head[x]  = (w_head[x] + 1) % 512;
          r          = '0;
          r.flow.src = core_id_t'(x);
          r.flow.port = port_id_t'(entry.fcell.p);
          r.flow.cls = cls_t'(entry.fcell.c);
          r.flow_seq = flow_seq_t'(entry.fcell.seq);
          r.sop      = entry.fcell.sop;
          r.eop      = entry.fcell.eop;
          r.len      = 8'(entry.fcell.len);
          r.lost     = entry.fcell.nobuf;
          rel_q.push_back(r);
          rel_flush.push_back(1'b0);
          rel_at.push_back(cycle);
        end
      end
      run += flush_lost[x];
      flush_lost[x] = 0;
      if (run > 0) begin
        lost_valid[x] = 1'b1;
        lost_cells[x] = 9'(run);
        if (!ignored_old(x, cycle)) begin
          model_lost(x, run);
          lost_n[x] += run;
        end
      end
    end

    // A cell leaves the window one cycle or more before its release, as in
    // the resequencer's read pipeline
    taken = 0;
    while (taken < 2 && rel_q.size() > 0 && !rel_stall && rel_at[0] < cycle) begin
      mqv_rel_cell_t r;
      int f;
      int p;
      bit gap;
      bit flushed;
      r = rel_q.pop_front();
      flushed = rel_flush.pop_front();
      void'(rel_at.pop_front());
      rel_valid[taken] = 1'b1;
      rel[taken] = r;
      taken++;
      model_release_cell(r);
      if (flushed) begin
        check(ignored_old(int'(r.flow.src), cycle), "flushed cell released before the source's new cells");
        if (!r.lost) drop_q.push_back(int'(r.flow.port));
        continue;
      end
      f = int'({r.flow.src, r.flow.port, r.flow.cls});
      p = int'(r.flow.port);
      gap = eb_seen[f] && int'(r.flow_seq) != eb_expect[f];
      eb_seen[f] = 1;
      eb_expect[f] = mod64(int'(r.flow_seq) + 1);
      if (r.lost || gap || r.sop) begin
        for (int k = 0; k < open_cells[f]; k++) drop_q.push_back(p);
        open_cells[f] = 0;
        open_pkt[f] = 0;
      end
      if (r.lost) continue;
      if (r.sop || (open_pkt[f] && !gap)) begin
        open_pkt[f] = 1;
        open_cells[f]++;
        if (r.eop) begin
          port_pkts[p].push_back(open_cells[f]);
          open_cells[f] = 0;
          open_pkt[f] = 0;
        end
      end else begin
        drop_q.push_back(p);
      end
    end

    for (int p = 0; p < NumPorts; p++) begin
      if (host_stall[p] || port_pkts[p].size() == 0 || (cycle + p) % host_period != 0) continue;
      out_free[p] = 1'b1;
      model_free(p);
      allocated--;
      port_pkts[p][0]--;
      if (port_pkts[p][0] == 0) begin
        void'(port_pkts[p].pop_front());
        pkts_out[p]++;
      end
    end

    for (int k = 0; k < 2 && drop_q.size() > 0; k++) begin
      drop_free[k] = 1'b1;
      drop_port[k] = port_id_t'(drop_q.pop_front());
      model_free(int'(drop_port[k]));
      allocated--;
    end
  endtask

  // ==========================================================================
  // Cycle loop
  // ==========================================================================

  int dut_grants   [NumPorts];
  int dut_lent     [NumPorts];
  int dut_nospace  [NumPorts];
  int dut_stale    [NumCores];
  int dut_wake     [NumCores];

  // One process drives every cycle and one checks it, so that the cycle body
  // is built once; the sequence below only moves knobs between cycles
  bit driving;

  int     m_stale_hist [4][NumCores];

  // A reassembly timeout drop of the open packet of a flow, driven in the next
  // cycle of phase 1, away from the slot start at which the model shows its
  // state: the flow's open state closes and its stored cells are freed
  int timeout_req = -1;

  task automatic drive_cycle();
    int now;
    rx_hdr_valid = '0;
    for (int x = 0; x < NumCores; x++) begin
      peer_restart[x] = rs_pulse[x].exists(cycle);
      peer_quiet[x]   = quiet_at(x, cycle);
      restart_wait[x] = w_wait[x];
    end
    report_valid = '0;
    report       = '0;
    tx_sent      = '0;
    acc_valid    = '0;
    lost_valid   = '0;
    lost_cells   = '0;
    rel_valid    = '0;
    out_free     = '0;
    drop_free    = '0;
    timeout_valid = 1'b0;
    timeout_flow  = '0;
    if (slot_start) slot_boundary();
    model_settle();
    model_resolve();
    drive_headers();
    drive_arrivals();
    drive_egress();
    if (timeout_req >= 0 && phase == 2'd1) begin
      timeout_valid = 1'b1;
      timeout_flow  = mqv_flow_t'(timeout_req);
      if (!ignored_old(timeout_req / 32, cycle)) m_open[timeout_req] = 0;
      for (int k = 0; k < open_cells[timeout_req]; k++) drop_q.push_back((timeout_req % 32) / 4);
      open_cells[timeout_req] = 0;
      open_pkt[timeout_req]   = 0;
      timeout_req             = -1;
    end
    for (int x = 0; x < NumCores; x++) begin
      if (w_wait[x] && !quiet_at(x, cycle) && !flush_pending(x)) w_wait[x] = 0;
      if (peer_restart[x]) begin
        for (int p = 0; p < NumPorts; p++) begin
          if (m_owner_ok[p] && m_owner[p] / 4 == x && m_L[p] > 0) owner_restarts++;
        end
        model_restart(x);
        world_restart(x);
        w_wait[x] = 1;
      end
    end
    now = int'(cycle % 4);
    for (int x = 0; x < NumCores; x++) begin
      resolved_hist[now][x] = accepted_n[x] + lost_n[x] + released_n[x];
      m_stale_hist[now][x]  = m_cnt_stale[x];
    end

    // Head and drain flag of the cycle: every cell below the head has left
    // the window, and the flag is set when none of them waits for release
    for (int x = 0; x < NumCores; x++) begin
      bit waiting;
      waiting = 0;
      foreach (rel_q[k]) waiting |= int'(rel_q[k].flow.src) == x;
      rsq_head[x]       = pair_seq_t'(w_head[x]);
      rsq_drained[x]    = !waiting;
      m_head_seen[x]    = w_head[x];
      m_drained_seen[x] = !waiting;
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
    int earlier;
    if (!rst_n) return;
    for (int p = 0; p < NumPorts; p++) begin
      dut_grants[p]  += int'(ev.grants[p]);
      dut_lent[p]    += int'(ev.lent[p]);
      dut_nospace[p] += int'(ev.no_space[p]);
    end
    for (int x = 0; x < NumCores; x++) begin
      dut_stale[x] += int'(ev.stale_rx[x]);
      dut_wake[x]  += int'(ev.wake[x]);
    end

    // Grants issued this cycle, and conservation: in flight equals grants
    // less accepts less losses, with the DUT's two-cycle view of events
    earlier = int'((cycle + 3) % 4);
    shown  = int'((cycle + 2) % 4);
    for (int x = 0; x < NumCores; x++) issued_hist[cycle%4][x] = issued[x];
    for (int p = 0; p < NumPorts; p++) begin
      for (int k = 0; k < 2; k++) begin
        if (grant[p][k].valid) begin
          issued[int'(grant[p][k].src)]++;
          if (grant[p][k].lent) lent_seen++;
        end
      end
    end
    for (int x = 0; x < NumCores; x++) begin
      longint world;
      check(longint'(inflight[x]) == issued_hist[cycle%4][x] - resolved_hist[shown][x], $sformatf(
            "source %0d in flight %0d, issued %0d less resolved %0d", x, inflight[x],
            issued_hist[cycle%4][x], resolved_hist[shown][x]));
      // The same identity from the input module and fabric side
      world = 0;
      for (int e = 0; e < Entries; e++) world += im_G[x*32+e] - im_S[x*32+e];
      world += fabric[x].size();
      foreach (window[x][k]) if (window[x][k].missing) world++;
      check(world <= issued[x] - accepted_n[x] - lost_n[x] - released_n[x], $sformatf(
            "source %0d: credits held and cells in flight %0d exceed reservations %0d", x, world,
            issued[x] - accepted_n[x] - lost_n[x] - released_n[x]));
    end
    check(overflow_n == 0, "egress buffer overflow");

    // Reports held and resolved in the same cycles as the model
    for (int x = 0; x < NumCores; x++) begin
      check(dut.report_q[x] == m_rep_start[x] && dut.resolve[x] == m_res_now[x], $sformatf(
            "source %0d report held %0b resolved %0b, model %0b %0b", x, dut.report_q[x],
            dut.resolve[x], m_rep_start[x], m_res_now[x]));
    end

    if (slot_start) begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int k = 0; k < 2; k++) begin
          check(grant[p][k].valid == m_grant_now[p][k].valid && (!grant[p][k].valid
                || grant[p][k] == m_grant_now[p][k]), $sformatf(
                "port %0d grant %0d: %0d src %0d cls %0d lent %0d, model %0d src %0d cls %0d lent %0d",
                p, k, grant[p][k].valid, grant[p][k].src, grant[p][k].cls, grant[p][k].lent,
                m_grant_now[p][k].valid, m_grant_now[p][k].src, m_grant_now[p][k].cls,
                m_grant_now[p][k].lent));
        end
      end
      for (int x = 0; x < NumCores; x++) begin
        // The field toward a source around its restart is not defined
        if (quiet_at(x, cycle) || quiet_at(x, longint'(cycle) - 8)) continue;
        check(gnt[x] == m_field_now[x], $sformatf(
              "grant field to %0d: %0d/%0d/%0d, model %0d/%0d/%0d", x, gnt[x].valid, gnt[x].entry,
              gnt[x].count, m_field_now[x].valid, m_field_now[x].entry, m_field_now[x].count));
      end
    end
    if (synced && phase == 2'd1 && m_started) begin
      // Expected counts and open state of the flows after the events of the
      // slot before
      for (int f = 0; f < NumF; f++) begin
        check(int'(dut.expect_q[f]) == m_expect_shown[f] && dut.open_q[f] == m_open_shown[f],
              $sformatf("flow %0d expected count %0d open %0b, model %0d %0b", f,
                        dut.expect_q[f], dut.open_q[f], m_expect_shown[f], m_open_shown[f]));
      end
    end
    if (synced && phase == 2'd1) begin
      for (int p = 0; p < NumPorts; p++) begin
        check(longint'(port_used[p]) == m_U_shown[p] && longint'(port_lent[p]) == m_L_shown[p],
              $sformatf("port %0d used %0d lent %0d, model %0d %0d", p, port_used[p],
                        port_lent[p], m_U_shown[p], m_L_shown[p]));
      end
    end
    if (synced && phase == 2'd2) begin
      check(longint'(free_count) == m_free, $sformatf("free %0d, model %0d", free_count, m_free));
      for (int x = 0; x < NumCores; x++) begin
        check(wake[x] == m_wake[x], $sformatf("wake toward %0d", x));
      end
    end
  endtask

  // Compared in phase 3, when the pulses of the slot's decision are in; a
  // stale request shows one cycle after it is presented
  task automatic check_counters(input string when);
    while (phase != 2'd3) run_cycles(1);
    for (int p = 0; p < NumPorts; p++) begin
      check(dut_grants[p] == m_cnt_grants[p] && dut_lent[p] == m_cnt_lent[p]
            && dut_nospace[p] == m_cnt_nospace[p], $sformatf(
            "%s: port %0d events %0d/%0d/%0d, model %0d/%0d/%0d", when, p, dut_grants[p],
            dut_lent[p], dut_nospace[p], m_cnt_grants[p], m_cnt_lent[p], m_cnt_nospace[p]));
    end
    for (int x = 0; x < NumCores; x++) begin
      check(dut_stale[x] == m_stale_hist[(cycle+3)%4][x] && dut_wake[x] == m_cnt_wake[x],
            $sformatf("%s: source %0d events %0d/%0d, model %0d/%0d", when, x, dut_stale[x],
                      dut_wake[x], m_stale_hist[(cycle+3)%4][x], m_cnt_wake[x]));
    end
  endtask

  function automatic longint backlog();
    longint total;
    total = rel_q.size() + drop_q.size();
    foreach (im_E[f]) total += im_E[f] - im_S[f];
    foreach (fabric[x]) total += fabric[x].size() + window[x].size();
    foreach (port_pkts[p]) total += port_pkts[p].size();
    return total;
  endfunction

  task automatic drain(input string when);
    $display("@%0d drain after %s", cycle, when);
    traffic_on = 0;
    foreach (host_stall[p]) host_stall[p] = 0;
    foreach (im_deaf[x]) begin
      im_deaf[x] = 0;
      im_repeat_at[x] = 0;
    end
    for (int k = 0; k < 400 && backlog() > 0; k++) run_cycles(4 * 25);
    check(backlog() == 0, $sformatf("%s: %0d cells or packets left", when, backlog()));
    run_cycles(4 * 20);
    check_counters(when);
  endtask

  function automatic void reset_counts();
    foreach (m_stale_hist[k, x]) m_stale_hist[k][x] = 0;
    foreach (dut_grants[p]) begin
      dut_grants[p] = 0;
      dut_lent[p] = 0;
      dut_nospace[p] = 0;
    end
    foreach (dut_stale[x]) begin
      dut_stale[x] = 0;
      dut_wake[x] = 0;
    end
  endfunction

  task automatic measure(input int slots, output longint bytes[NumPorts],
                         output longint grants[NumPorts]);
    longint b0[NumPorts];
    int g0[NumPorts];
    for (int p = 0; p < NumPorts; p++) begin
      b0[p] = port_bytes[p];
      g0[p] = m_cnt_grants[p];
    end
    run_cycles(4 * slots);
    for (int p = 0; p < NumPorts; p++) begin
      bytes[p]  = port_bytes[p] - b0[p];
      grants[p] = m_cnt_grants[p] - g0[p];
    end
  endtask

  // Loans pass from owner to owner while a port at its cap stalls and then
  // drains. A lent grant heard before its owner's eop is released and used
  // after it opens the flow's next packet in the lent part, and the port must
  // still complete every packet.
  task automatic lend_owner_change();
    int  owners;
    int  owner_was;
    bit  at_cap;
    int  rate_was;
    int  period_was;
    $display("@%0d lent grants used after the owner's eop", cycle);
    rate_was        = im_rate;
    period_was      = host_period;
    im_rate         = 2;
    host_period     = 7;
    ccfg.allow      = '0;
    ccfg.port_cap   = 13'd200;
    port_only       = 1;
    only_port       = 0;
    pkt_min         = 1;
    pkt_max         = 9600;
    traffic_percent = 150;
    host_stall[0]   = 1;
    traffic_on      = 1;
    owners          = 0;
    owner_was       = -1;
    at_cap          = 0;
    for (int k = 0; k < 4000; k++) begin
      if (k == 1000) begin
        host_stall[0] = 0;
        traffic_on    = 0;
      end
      run_cycles(4);
      if (m_owner_ok[0] && m_owner[0] != owner_was) begin
        owners++;
        owner_was = m_owner[0];
      end
      at_cap |= m_U[0] - m_L[0] >= 200;
    end
    $display("owners of port 0 %0d, charged %0d, lent %0d", owners, m_U[0], m_L[0]);
    check(owners > 1, "loans pass between owners");
    check(at_cap, "stalled port reaches its cap");
    drain("lent grants used after the owner's eop");
    check(m_U[0] == 0 && m_L[0] == 0, $sformatf("port 0 left with %0d cells charged, %0d lent",
                                                 m_U[0], m_L[0]));
    port_only     = 0;
    im_rate       = rate_was;
    host_period   = period_was;
    ccfg.allow    = MqvCreditCfgReset.allow;
    ccfg.port_cap = MqvCreditCfgReset.port_cap;
  endtask

  // ==========================================================================
  // Lost cells that no gap shows
  // ==========================================================================

  // Every credit held is used on single cells and the standing allowance is
  // withdrawn, so that a source can come to rest with nothing in flight
  task automatic use_credits(input string when);
    ccfg.allow = '0;
    report_percent = 0;
    traffic_on = 0;
    run_cycles(4 * 100);
    foreach (m_G[f]) begin
      for (longint k = im_E[f]; k < m_G[f]; k++) im_add_packet(f, 1, 64);
    end
    drain(when);
    for (int p = 0; p < NumPorts; p++) begin
      check(port_used[p] == '0, $sformatf("%s: port %0d charged %0d", when, p, port_used[p]));
    end
    for (int x = 0; x < NumCores; x++) begin
      check(inflight[x] == '0, $sformatf("%s: source %0d reservations %0d", when, x, inflight[x]));
    end
  endtask

  // With no credit held, a port is charged only for the cells of packets
  // left open by a lost tail, which reassembly holds
  task automatic check_uncharged(input string when);
    run_cycles(4 * 50);
    for (int p = 0; p < NumPorts; p++) begin
      int stored;
      stored = 0;
      for (int x = 0; x < NumCores; x++) begin
        for (int c = 0; c < 4; c++) stored += open_cells[fidx(x, p, c)];
      end
      check(longint'(port_used[p]) == stored, $sformatf(
            "%s: port %0d charged %0d with no credit held and %0d cells stored", when, p,
            port_used[p], stored));
    end
  endtask

  // A lost tail at the cap: 64 single cells of one flow are all lost, the
  // source then sends to another port, and another source's packet for the
  // port must be granted
  task automatic case_lost_tail();
    int tail;
    int other;
    int late;
    longint tail_base;
    longint late_base;
    use_credits("credits used before the lost tail");
    ccfg.port_cap = 13'd64;
    tail  = fidx(5, 1, 0);
    other = fidx(5, 2, 0);
    late  = fidx(6, 1, 0);
    tail_base = im_S[tail];
    late_base = im_S[late];
    lose_run[tail] = 64;
    for (int k = 0; k < 64; k++) im_add_packet(tail, 1, 64);
    for (int k = 0; k < 400 && im_S[tail] - tail_base < 64; k++) run_cycles(4);
    check(im_S[tail] - tail_base == 64, $sformatf("lost tail: %0d of 64 cells granted",
                                                  im_S[tail] - tail_base));
    im_add_packet(other, 1, 100);
    run_cycles(4 * 150);
    im_add_packet(late, 3, 200);
    for (int k = 0; k < 400 && im_S[late] - late_base < 3; k++) run_cycles(4);
    check(im_S[late] - late_base == 3, $sformatf(
          "lost tail: %0d of 3 cells of source 6 granted on port 1", im_S[late] - late_base));
    drain("lost tail");
    check_uncharged("lost tail");
    ccfg.port_cap = MqvCreditCfgReset.port_cap;
  endtask

  // Exactly 64 cells of a flow lost and then more of the flow, which show a
  // gap of 0; then a short loss of the same flow, which is released once
  task automatic case_lost_lap();
    int flow;
    use_credits("credits used before the lost lap");
    flow = fidx(4, 2, 1);
    lose_run[flow] = 64;
    for (int k = 0; k < 70; k++) im_add_packet(flow, 1, 120);
    drain("lost lap");
    check_uncharged("lost lap");
    lose_run[flow] = 3;
    im_add_packet(flow, 5, 90);
    drain("short loss after the lost lap");
    check_uncharged("short loss after the lost lap");
    check(settles >= 2, $sformatf("sources settled %0d times", settles));
  endtask

  // Random losses, cells without a buffer and restarts with no standing
  // allowance, so that sources settle between bursts and under restarts
  task automatic case_lost_random();
    int settled_before;
    use_credits("credits used before random losses");
    settled_before  = settles;
    traffic_percent = 2;
    pkt_min         = 64;
    pkt_max         = 3000;
    lose_percent    = 30;
    nobuf_percent   = 5;
    traffic_on      = 1;
    run_cycles(4 * 600);
    for (int n = 0; n < 6; n++) begin
      restart_source((int'(CoreId) + 1 + 2 * n) % NumCores, 30);
      run_cycles(4 * (20 + $urandom_range(60)));
    end
    run_cycles(4 * 300);
    drain("random losses");
    lose_percent  = 0;
    nobuf_percent = 0;
    check_uncharged("random losses");
    check(settles - settled_before >= 5, $sformatf("sources settled %0d times under random losses",
                                           settles - settled_before));
  endtask

  // The loan owner loses its lent cells at the tail of its flow while the
  // port sits at its cap. Once the owner's source settles, another flow's
  // open packet must get the loan that completes it.
  task automatic case_owner_settles();
    int     waiting;
    int     owner;
    longint waiting_base;
    longint owner_base;
    int     settled_before;
    int     rate_was;
    foreach (open_pkt[f]) if (open_pkt[f]) im_add_packet(f, 1, 64);
    use_credits("credits used before the owner settles");
    // One pick a slot, so that the tail is lost from the fifth cell on
    rate_was      = im_rate;
    im_rate       = 1;
    ccfg.port_cap = 13'd8;
    host_stall[1] = 1;
    waiting       = fidx(4, 1, 0);
    owner         = fidx(3, 1, 0);
    waiting_base  = im_S[waiting];
    owner_base    = im_S[owner];

    // Four cells of an open packet
    for (int k = 0; k < 4; k++) begin
      im_cells[waiting].push_back(240);
      im_sop[waiting].push_back(k == 0);
      im_eop[waiting].push_back(1'b0);
    end
    im_E[waiting] += 4;
    for (int k = 0; k < 200 && !m_open[waiting]; k++) run_cycles(4);
    check(m_open[waiting] && m_U[1] == 4, $sformatf(
          "owner settles: waiting packet open %0d with %0d cells charged", m_open[waiting], m_U[1]));

    // Four ordinary grants reach the cap and the last six cells are lent
    settled_before = settles;
    im_add_packet(owner, 10, 200);
    for (int k = 0; k < 200 && im_S[owner] - owner_base < 4; k++) run_cycles(4);
    check(im_S[owner] - owner_base == 4, $sformatf("owner settles: %0d ordinary grants",
                                                   im_S[owner] - owner_base));
    lose_run[owner] = 6;
    for (int k = 0; k < 400 && (im_S[owner] - owner_base < 10 || settles == settled_before); k++) begin
      run_cycles(4);
    end
    check(m_cnt_lent[1] >= 6 && settles > settled_before, $sformatf(
          "owner settles: %0d lent grants, source settled %0d times", m_cnt_lent[1],
          settles - settled_before));

    // The rest of the waiting packet needs a loan
    for (int k = 0; k < 3; k++) begin
      im_cells[waiting].push_back((k == 2) ? 100 : 240);
      im_sop[waiting].push_back(1'b0);
      im_eop[waiting].push_back(k == 2);
    end
    im_E[waiting] += 3;
    for (int k = 0; k < 200 && port_pkts[1].size() == 0; k++) run_cycles(4);
    check(im_S[waiting] - waiting_base == 7 && port_pkts[1].size() == 1, $sformatf(
          "owner settles: %0d of 7 cells of the waiting packet granted, %0d packets complete",
          im_S[waiting] - waiting_base, port_pkts[1].size()));

    // A new packet of the owner's flow drops its open cells
    host_stall[1] = 0;
    im_add_packet(owner, 1, 64);
    drain("owner settles");
    check_uncharged("owner settles");
    ccfg.port_cap = MqvCreditCfgReset.port_cap;
    im_rate       = rate_was;
  endtask

  // ==========================================================================
  // Sequence reports
  // ==========================================================================

  // With credits held, a port is charged for them, for the cells of packets
  // left open and for nothing else
  task automatic check_charged(input string when);
    run_cycles(4 * 50);
    for (int p = 0; p < NumPorts; p++) begin
      longint expected;
      expected = 0;
      for (int x = 0; x < NumCores; x++) begin
        for (int c = 0; c < 4; c++) begin
          expected += open_cells[fidx(x, p, c)] + m_G[fidx(x, p, c)] - im_S[fidx(x, p, c)];
        end
      end
      check(longint'(port_used[p]) == expected, $sformatf(
            "%s: port %0d charged %0d, credits held and cells stored %0d", when, p,
            port_used[p], expected));
    end
  endtask

  // The next IDLE cell of source x carries the report of entry e
  task automatic force_report(input int x, input int e);
    force_voq[x] = e;
    for (int k = 0; k < 8 && force_voq[x] >= 0; k++) run_cycles(4);
    run_cycles(8);
  endtask

  // Picks of source x toward this OM are done and every cell that arrived
  // is released or skipped
  task automatic settle_world(input int x);
    for (int k = 0; k < 400; k++) begin
      bit waiting;
      waiting = fabric[x].size() != 0 || window[x].size() != 0;
      foreach (rel_q[j]) waiting |= int'(rel_q[j].flow.src) == x;
      if (!waiting) break;
      run_cycles(4);
    end
    run_cycles(4 * 4);
  endtask

  // Credits used, no report but the ones forced, and a standing allowance
  // of 4 for every class unless told otherwise
  task automatic report_setup(input string when);
    foreach (open_pkt[f]) if (open_pkt[f]) im_add_packet(f, 1, 64);
    use_credits(when);
    report_percent = 0;
    ccfg.allow     = MqvCreditCfgReset.allow;
    run_cycles(4 * 100);
  endtask

  // A lost tail under the standing allowance: the source never settles, so
  // only a report of the flow's VOQ takes the cells back
  task automatic case_report_tail();
    int     tail;
    int     other;
    int     res_before;
    int     settles_before;
    longint base;
    longint held;
    report_setup("credits used before a lost tail under the allowance");
    settles_before = settles;
    tail   = fidx(5, 1, 0);
    other  = fidx(5, 2, 1);
    base   = im_S[tail];
    res_before = m_resolved;
    lose_run[tail] = 5;
    for (int k = 0; k < 5; k++) im_add_packet(tail, 1, 64);
    for (int k = 0; k < 200 && im_S[tail] - base < 5; k++) run_cycles(4);
    im_add_packet(other, 2, 100);
    settle_world(5);
    held = 0;
    for (int c = 0; c < 4; c++) held += m_G[fidx(5, 1, c)] - im_S[fidx(5, 1, c)];
    check(settles == settles_before && m_U[1] >= held + 5, $sformatf(
          "lost tail under the allowance: port 1 charged %0d with %0d credits held, %0d settles",
          m_U[1], held, settles - settles_before));
    force_report(5, 1 * 4 + 0);
    check(m_resolved == res_before + 1 && m_res_last_n == 5, $sformatf(
          "lost tail under the allowance: %0d reports resolved, last of %0d cells",
          m_resolved - res_before, m_res_last_n));
    drain("lost tail released by a report");
    check_charged("lost tail released by a report");
  endtask

  // Exactly 64 cells of a flow lost, then an open packet of the flow, whose
  // first cells show no gap. The report takes the 64 cells back and leaves
  // the packet open, so its last cell completes it.
  task automatic case_report_lap();
    int flow;
    int res_before;
    int pkts;
    longint base;
    report_setup("credits used before a lost lap under the allowance");
    flow   = fidx(4, 2, 1);
    base   = im_S[flow];
    res_before = m_resolved;
    lose_run[flow] = 64;
    for (int k = 0; k < 64; k++) im_add_packet(flow, 1, 120);
    for (int k = 0; k < 2; k++) begin
      im_cells[flow].push_back(240);
      im_sop[flow].push_back(k == 0);
      im_eop[flow].push_back(1'b0);
    end
    im_E[flow] += 2;
    for (int k = 0; k < 400 && im_S[flow] - base < 66; k++) run_cycles(4);
    settle_world(4);
    check(m_open[flow] && m_U[2] >= 64, $sformatf(
          "lost lap: flow open %0b, port 2 charged %0d", m_open[flow], m_U[2]));
    force_report(4, 2 * 4 + 1);
    check(m_resolved == res_before + 1 && m_res_last_n == 64 && m_open[flow], $sformatf(
          "lost lap: %0d reports resolved, last of %0d cells, flow open %0b",
          m_resolved - res_before, m_res_last_n, m_open[flow]));
    pkts = port_pkts[2].size() + int'(pkts_out[2]);
    im_cells[flow].push_back(100);
    im_sop[flow].push_back(1'b0);
    im_eop[flow].push_back(1'b1);
    im_E[flow] += 1;
    drain("lost lap released by a report");
    check(int'(pkts_out[2]) == pkts + 1, "lost lap: the open packet completes after the report");
    check_charged("lost lap released by a report");
  endtask

  // The head is at the report's position while releases of the source wait
  // in the output queue, so the report waits for them
  task automatic case_report_wait();
    int flow;
    int other;
    int res_before;
    int pair_base;
    longint base;
    report_setup("credits used before a report that waits");
    flow   = fidx(6, 3, 2);
    other  = fidx(6, 4, 0);
    base   = im_S[flow];
    res_before = m_resolved;
    lose_run[flow] = 3;
    for (int k = 0; k < 3; k++) im_add_packet(flow, 1, 64);
    for (int k = 0; k < 200 && im_S[flow] - base < 3; k++) run_cycles(4);
    im_add_packet(other, 1, 64);
    settle_world(6);
    rel_stall = 1;
    pair_base = w_pair[6];
    im_add_packet(other, 2, 200);
    for (int k = 0; k < 400 && (w_pair[6] != (pair_base + 2) % 512 || w_head[6] != w_pair[6]
                                || fabric[6].size() != 0); k++) begin
      run_cycles(4);
    end
    force_report(6, 3 * 4 + 2);
    run_cycles(4 * 10);
    check(m_rep_valid[6] && m_resolved == res_before && w_head[6] == m_rep_pos[6], $sformatf(
          "report at the head waits: held %0b, %0d resolved, head %0d, position %0d",
          m_rep_valid[6], m_resolved - res_before, w_head[6], m_rep_pos[6]));
    rel_stall = 0;
    run_cycles(4 * 4);
    check(m_resolved == res_before + 1 && m_res_last_n == 3, $sformatf(
          "report after the releases: %0d resolved, last of %0d cells", m_resolved - res_before,
          m_res_last_n));
    drain("report that waits");
    check_charged("report that waits");
  endtask

  // A report read res_before the flow lost two cells arrives after the head has
  // passed its position and is dropped. A later report takes the cells back.
  task automatic case_report_passed();
    int       flow;
    int       other;
    int       res_before;
    int       passed_before;
    longint   base;
    mqv_hdr_t stale;
    report_setup("credits used before a passed report");
    flow   = fidx(7, 0, 3);
    other  = fidx(7, 5, 0);
    stale           = '0;
    stale.ctype     = CellIdle;
    stale.src       = 3'd7;
    stale.dst       = CoreId;
    stale.eop       = 1'b1;
    stale.port      = 3'd0;
    stale.cls       = 2'd3;
    stale.pair_seq  = pair_seq_t'(w_pair[7]);
    stale.flow_seq  = flow_seq_t'(mod64(im_S[flow]));
    stale.sop       = 1'(mod128(im_S[flow]) / 64);
    base   = im_S[flow];
    res_before = m_resolved;
    passed_before = m_rep_passed;
    lose_run[flow] = 2;
    for (int k = 0; k < 2; k++) im_add_packet(flow, 1, 64);
    for (int k = 0; k < 200 && im_S[flow] - base < 2; k++) run_cycles(4);
    im_add_packet(other, 3, 100);
    settle_world(7);
    inject_hdr  = stale;
    inject_link = (int'(CoreId) - 7 + NumCores) % NumCores;
    inject_due  = 1;
    run_cycles(4 * 4);
    check(m_rep_passed == passed_before + 1 && m_resolved == res_before, $sformatf(
          "passed report: %0d dropped, %0d resolved", m_rep_passed - passed_before,
          m_resolved - res_before));
    force_report(7, 0 * 4 + 3);
    check(m_resolved == res_before + 1 && m_res_last_n == 2, $sformatf(
          "report after the passed one: %0d resolved, last of %0d cells", m_resolved - res_before,
          m_res_last_n));
    drain("passed report");
    check_charged("passed report");
  endtask

  // Reports in the quiet period of a restart are ignored, and one after the
  // restart wait is taken before any cell of the source arrives
  task automatic case_report_quiet();
    int ignored_before;
    int taken_before;
    int flow;
    report_setup("credits used before reports in a quiet period");
    flow = fidx(1, 0, 0);
    restart_source(1, 30);
    for (int k = 0; k < 100 && !quiet_at(1, cycle + 8); k++) run_cycles(1);
    run_cycles(4 * 4);
    ignored_before = m_rep_ignored;
    taken_before   = m_rep_taken;
    force_report(1, 0);
    for (int k = 0; k < 400 && quiet_at(1, cycle); k++) run_cycles(4);
    run_cycles(4 * 4);
    check(!w_wait[1], "restart wait over once the quiet period has ended");
    check(m_rep_ignored == ignored_before + 1 && m_rep_taken == taken_before, $sformatf(
          "reports of a restarting source: %0d ignored, %0d taken",
          m_rep_ignored - ignored_before, m_rep_taken - taken_before));
    force_report(1, 1);
    check(m_rep_taken == taken_before + 1, "report after the restart wait taken");
    im_add_packet(flow, 1, 64);
    drain("reports in a quiet period");
    check_charged("reports in a quiet period");
  endtask

  // The loan owner loses its lent cells at the tail of its flow while the
  // port sits at its cap, under an allowance of class 3 that keeps the source
  // from settling. The report of the owner's VOQ ends its due but leaves the
  // flow open, so the owner keeps the loan. The reassembly timeout drop of
  // its stored part then closes the flow, and another flow's open packet
  // gets the loan that completes it.
  task automatic case_report_owner();
    int     waiting;
    int     owner;
    int     res_before;
    longint waiting_base;
    longint owner_base;
    longint held;
    int     rate_was;
    foreach (open_pkt[f]) if (open_pkt[f]) im_add_packet(f, 1, 64);
    use_credits("credits used before the owner's report");
    rate_was       = im_rate;
    im_rate        = 1;
    ccfg.allow     = {6'd4, 6'd0, 6'd0, 6'd0};
    run_cycles(4 * 100);
    held = 0;
    for (int x = 0; x < NumCores; x++) held += m_G[fidx(x, 1, 3)] - im_S[fidx(x, 1, 3)];
    ccfg.port_cap = 13'(held + 8);
    host_stall[1] = 1;
    waiting       = fidx(4, 1, 0);
    owner         = fidx(3, 1, 0);
    waiting_base  = im_S[waiting];
    owner_base    = im_S[owner];
    res_before        = m_resolved;

    // Four cells of an open packet
    for (int k = 0; k < 4; k++) begin
      im_cells[waiting].push_back(240);
      im_sop[waiting].push_back(k == 0);
      im_eop[waiting].push_back(1'b0);
    end
    im_E[waiting] += 4;
    for (int k = 0; k < 200 && !m_open[waiting]; k++) run_cycles(4);
    check(m_open[waiting] && m_U[1] == held + 4, $sformatf(
          "owner's report: waiting packet open %0d with %0d cells charged", m_open[waiting],
          m_U[1]));

    // Four ordinary grants reach the cap, the last six cells are lent and
    // lost, and a later cell of the source lets them be skipped
    im_add_packet(owner, 10, 200);
    for (int k = 0; k < 200 && im_S[owner] - owner_base < 4; k++) run_cycles(4);
    lose_run[owner] = 6;
    for (int k = 0; k < 400 && im_S[owner] - owner_base < 10; k++) run_cycles(4);
    im_add_packet(fidx(3, 2, 0), 1, 64);
    settle_world(3);
    check(m_cnt_lent[1] >= 6 && m_owner_ok[1] && m_owner[1] == 3 * 4 + 0 && m_open[owner],
          $sformatf("owner's report: %0d lent grants, owner %0d open %0b", m_cnt_lent[1],
                    m_owner[1], m_open[owner]));

    // The rest of the waiting packet needs a loan, which the owner holds
    for (int k = 0; k < 3; k++) begin
      im_cells[waiting].push_back((k == 2) ? 100 : 240);
      im_sop[waiting].push_back(1'b0);
      im_eop[waiting].push_back(k == 2);
    end
    im_E[waiting] += 3;
    run_cycles(4 * 100);
    check(im_S[waiting] - waiting_base == 4, $sformatf(
          "owner's report: %0d cells of the waiting packet granted while the owner holds the loan",
          im_S[waiting] - waiting_base));
    force_report(3, 1 * 4 + 0);
    check(m_resolved == res_before + 1 && m_res_last_n == 6 && m_open[owner], $sformatf(
          "owner's report: %0d resolved, last of %0d cells, owner open %0b",
          m_resolved - res_before, m_res_last_n, m_open[owner]));
    run_cycles(4 * 100);
    check(im_S[waiting] - waiting_base == 4 && m_owner[1] == 3 * 4 + 0, $sformatf(
          "owner's report: %0d cells of the waiting packet granted after the report, owner %0d",
          im_S[waiting] - waiting_base, m_owner[1]));
    timeout_req = owner;
    run_cycles(5);
    check(!m_open[owner], "owner closed by the reassembly timeout drop");
    for (int k = 0; k < 200 && port_pkts[1].size() == 0; k++) run_cycles(4);
    check(im_S[waiting] - waiting_base == 7 && port_pkts[1].size() == 1, $sformatf(
          "owner's report: %0d of 7 cells of the waiting packet granted, %0d packets complete, owner %0d",
          im_S[waiting] - waiting_base, port_pkts[1].size(), m_owner[1]));

    host_stall[1] = 0;
    im_add_packet(owner, 1, 64);
    drain("owner's report");
    check_charged("owner's report");
    ccfg.port_cap = MqvCreditCfgReset.port_cap;
    im_rate       = rate_was;
  endtask

  // Random losses under the standing allowance, with a report in every IDLE
  // and SLEEP cell. Once the traffic stops, the reports of the idle pairs
  // take back every lost cell that no gap has.
  task automatic case_report_random();
    int     res_before;
    longint cells_before;
    report_setup("credits used before random losses with reports");
    res_before          = m_resolved;
    cells_before    = m_res_cells;
    report_percent  = 100;
    traffic_percent = 10;
    pkt_min         = 64;
    pkt_max         = 3000;
    lose_percent    = 20;
    nobuf_percent   = 3;
    traffic_on      = 1;
    run_cycles(4 * 800);
    drain("random losses with reports");
    lose_percent  = 0;
    nobuf_percent = 0;
    // Each VOQ of an idle pair is reported about once in 64 slots here
    run_cycles(4 * 300);
    check_charged("random losses with reports");
    $display("random losses with reports: %0d reports resolved, %0d cells taken back",
             m_resolved - res_before, m_res_cells - cells_before);
    check(m_res_cells - cells_before > 0, $sformatf(
          "random losses: %0d cells taken back by %0d reports", m_res_cells - cells_before,
          m_resolved - res_before));
  endtask

  // A report whose position the head reaches with its last release in the
  // cycle res_before the source settles: the settle drops it
  task automatic case_report_settle();
    int     flow;
    int     other;
    int     res_before;
    int     settle_before;
    int     settles_before;
    longint base;
    longint other_base;
    foreach (open_pkt[f]) if (open_pkt[f]) im_add_packet(f, 1, 64);
    use_credits("credits used before a report at a settle");
    flow           = fidx(0, 5, 0);
    other          = fidx(0, 6, 0);
    base           = im_S[flow];
    other_base     = im_S[other];
    res_before         = m_resolved;
    settle_before  = m_rep_settle;
    settles_before = settles;
    lose_run[flow] = 3;
    for (int k = 0; k < 3; k++) im_add_packet(flow, 1, 64);
    for (int k = 0; k < 200 && im_S[flow] - base < 3; k++) run_cycles(4);
    im_add_packet(other, 1, 64);
    for (int k = 0; k < 200 && im_S[other] == other_base; k++) run_cycles(4);
    run_cycles(4);
    force_report(0, 5 * 4 + 0);
    settle_world(0);
    check(m_rep_settle == settle_before + 1 && m_resolved == res_before && settles > settles_before,
          $sformatf("report at a settle: %0d dropped by the settle, %0d resolved, %0d settles",
                    m_rep_settle - settle_before, m_resolved - res_before, settles - settles_before));
    drain("report at a settle");
    check_uncharged("report at a settle");
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  longint bytes  [NumPorts];
  longint grants [NumPorts];
  longint class_grants[4];
  longint src_grants[NumCores];

  initial begin
    void'($urandom(32'd23));
    rst_n             = 1'b0;
    synced            = 1'b0;
    ccfg              = MqvCreditCfgReset;
    ccfg.allow        = '0;
    rx_hdr_valid      = '0;
    peer_restart      = '0;
    peer_quiet        = '0;
    rx_hdr            = '0;
    int_req           = '0;
    tx_sent           = '0;
    acc_valid         = '0;
    acc               = '0;
    lost_valid        = '0;
    lost_cells        = '0;
    rel_valid         = '0;
    rel               = '0;
    rsq_head          = '0;
    rsq_drained       = '1;
    report_valid      = '0;
    report            = '0;
    restart_wait      = '0;
    rel_stall         = 0;
    report_percent    = 100;
    out_free          = '0;
    drop_free         = '0;
    drop_port         = '0;
    timeout_valid     = 1'b0;
    timeout_flow      = '0;
    ebuf_free         = 13'(BufCells);
    traffic_on        = 0;
    driving           = 0;
    inject_due        = 0;
    port_only         = 0;
    only_port         = 0;
    traffic_percent   = 20;
    pkt_min           = 64;
    pkt_max           = 1500;
    im_rate           = 2;
    req_drop_percent  = 0;
    req_stale_percent = 0;
    foreign_percent   = 0;
    sent_percent      = 100;
    lose_percent      = 0;
    nobuf_percent     = 0;
    host_period       = 7;
    lent_seen         = 0;
    overflow_n        = 0;
    owner_restarts    = 0;
    settles           = 0;
    foreach (link_offset[r]) link_offset[r] = (r * 3) % 4;
    foreach (im_latency[x]) im_latency[x] = 40 + 17 * x;
    foreach (host_stall[p]) host_stall[p] = 0;
    foreach (im_repeat_at[x]) im_repeat_at[x] = 0;
    model_reset();
    world_reset();
    reset_counts();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // A request in the first cycle after reset counts
    rx_hdr_valid[1]     = 1'b1;
    rx_hdr[1]           = '0;
    rx_hdr[1].src       = 3'd1;
    rx_hdr[1].dst       = CoreId;
    rx_hdr[1].req_valid = 1'b1;
    rx_hdr[1].req_voq   = 5'd13;
    rx_hdr[1].req_count = 7'd3;
    model_request(1, 13, 3);
    im_add_packet(fidx(1, 3, 1), 3, 100);
    im_sent[fidx(1, 3, 1)] = 3;
    @(negedge clk);
    #1;
    driving = 1;
    run_cycles(3);
    synced = 1'b1;
    run_cycles(4 * 60);
    check(im_G[fidx(1, 3, 1)] == 3, $sformatf("request of the first cycle after reset granted: %0d",
                                              im_G[fidx(1, 3, 1)]));
    ccfg.allow = MqvCreditCfgReset.allow;

    // Mixed traffic on every flow, lossless
    traffic_on = 1;
    run_cycles(4 * 1500);
    check(lent_seen == 0, "no loans while space is plentiful");

    // Lost, stale and foreign requests, unsent grant fields, lost cells,
    // cells without a buffer and the drops they cause
    req_drop_percent  = 10;
    req_stale_percent = 3;
    foreign_percent   = 50;
    sent_percent      = 85;
    lose_percent      = 10;
    nobuf_percent     = 5;
    run_cycles(4 * 2000);
    lose_percent  = 0;
    nobuf_percent = 0;
    drain("faults");

    // Short packets reach line rate in bytes (S6): single 64-byte cells,
    // then 300-byte packets of two cells
    req_drop_percent  = 0;
    req_stale_percent = 0;
    sent_percent      = 100;
    port_only         = 1;
    only_port         = 5;
    traffic_percent   = 600;
    im_rate           = 4;
    host_period       = 1;
    pkt_min           = 64;
    pkt_max           = 64;
    traffic_on        = 1;
    run_cycles(4 * 300);
    measure(600, bytes, grants);
    $display("64-byte packets: %0d bytes and %0d grants in 600 slots", bytes[5], grants[5]);
    // Two grants per slot bound 64-byte cells at 128 bytes per slot
    check(bytes[5] >= 600 * 128 * 95 / 100, $sformatf(
          "64-byte packets at %0d bytes per 600 slots", bytes[5]));
    check(grants[5] >= 1150, "two grants per slot for short packets");
    drain("64-byte packets");
    traffic_on = 1;
    pkt_min = 300;
    pkt_max = 300;
    run_cycles(4 * 200);
    measure(600, bytes, grants);
    $display("300-byte packets: %0d bytes and %0d grants in 600 slots", bytes[5], grants[5]);
    check(bytes[5] >= 600 * 2083 / 16 * 95 / 100 && bytes[5] <= 600 * 2083 / 16 * 102 / 100,
          $sformatf("300-byte packets at %0d bytes per 600 slots", bytes[5]));
    drain("short packets");

    // Class weights 3:1:1:1 and source weights on one backlogged port
    ccfg.class_weight = {4'd1, 4'd1, 4'd1, 4'd3};
    ccfg.src_weight   = {4'd1, 4'd1, 4'd1, 4'd1, 4'd1, 4'd1, 4'd0, 4'd4};
    pkt_min           = 1000;
    pkt_max           = 3000;
    host_period       = 2;
    traffic_on        = 1;
    run_cycles(4 * 300);
    for (int c = 0; c < 4; c++) class_grants[c] = 0;
    for (int x = 0; x < NumCores; x++) src_grants[x] = 0;
    for (int k = 0; k < 400; k++) begin
      run_cycles(4);
      for (int j = 0; j < 2; j++) begin
        if (m_grant_now[5][j].valid) class_grants[int'(m_grant_now[5][j].cls)]++;
        if (m_grant_now[5][j].valid && m_grant_now[5][j].cls == 2'd0) begin
          src_grants[int'(m_grant_now[5][j].src)]++;
        end
      end
    end
    $display("class grants %0d %0d %0d %0d, class 0 by source %0d %0d %0d", class_grants[0],
             class_grants[1], class_grants[2], class_grants[3], src_grants[0], src_grants[1],
             src_grants[2]);
    check(class_grants[0] > 2 * class_grants[1] && class_grants[1] > 0,
          "class 0 weighted above class 1");
    check(src_grants[0] > 2 * src_grants[2] && src_grants[1] > 0
          && src_grants[1] <= src_grants[2] + src_grants[2] / 2 + 2,
          "source 0 weighted above source 2, and a weight of 0 acts as 1");
    drain("weights");
    ccfg.class_weight = MqvCreditCfgReset.class_weight;
    ccfg.src_weight   = MqvCreditCfgReset.src_weight;

    // A stalled host port stays within its cap while the others flow (S5)
    port_only       = 0;
    traffic_percent = 60;
    pkt_min         = 64;
    pkt_max         = 4000;
    host_period     = 7;
    ccfg.port_cap   = 13'd300;
    host_stall[3]   = 1;
    traffic_on      = 1;
    run_cycles(4 * 500);
    measure(500, bytes, grants);
    check(m_U[3] <= 300 + Lend, $sformatf("stalled port holds %0d cells", m_U[3]));
    for (int p = 0; p < NumPorts; p++) begin
      if (p != 3) check(grants[p] > 100, $sformatf("port %0d granted %0d while port 3 stalls", p,
                                                   grants[p]));
    end
    host_stall[3] = 0;
    drain("stalled port");
    ccfg.port_cap = MqvCreditCfgReset.port_cap;

    // Seven stalled ports fill the pool; the eighth keeps its share (S5)
    ccfg.port_min   = 13'd400;
    traffic_percent = 60;
    pkt_min         = 64;
    pkt_max         = 4000;
    for (int p = 0; p < 7; p++) host_stall[p] = 1;
    traffic_on = 1;
    run_cycles(4 * 1500);
    begin
      longint used;
      used = 0;
      for (int p = 0; p < NumPorts; p++) begin
        if (m_U[p] - m_L[p] > 400) used += m_U[p] - m_L[p] - 400;
      end
      $display("pool use %0d of %0d with seven ports stalled", used, BufCells - 8 * 440);
      check(used + Margin > BufCells - 8 * 440, "pool exhausted by stalled ports");
    end
    measure(500, bytes, grants);
    check(grants[7] > 200, $sformatf("port 7 granted %0d with the pool exhausted", grants[7]));
    drain("pool exhausted");
    ccfg.port_min = MqvCreditCfgReset.port_min;

    // Partial packets of every flow fill the buffer; loans complete them (S4)
    ccfg.port_min   = 13'd0;
    pkt_min         = 9600;
    pkt_max         = 9600;
    traffic_percent = 1000;
    host_period     = 3;
    traffic_on      = 1;
    run_cycles(4 * 1500);
    begin
      longint before_pkts;
      before_pkts = 0;
      foreach (pkts_out[p]) before_pkts += pkts_out[p];
      run_cycles(4 * 1500);
      foreach (pkts_out[p]) before_pkts -= pkts_out[p];
      $display("loans %0d, packets delivered in 1500 slots %0d", lent_seen, -before_pkts);
      check(lent_seen > 0, "loans made");
      check(-before_pkts > 50, "packets keep completing with the buffer full");
    end
    drain("partial packets");
    ccfg.port_min = MqvCreditCfgReset.port_min;

    lend_owner_change();

    // A source that loses its grant fields repeats its requests and gets the
    // current grant back; unsent fields wake the return link (S1)
    ccfg.ctrl_wait  = 8'd4;
    pkt_min         = 64;
    pkt_max         = 1500;
    traffic_percent = 20;
    traffic_on      = 1;
    run_cycles(4 * 200);
    im_deaf[6]      = 1;
    sent_percent    = 30;
    run_cycles(4 * 300);
    im_deaf[6]      = 0;
    im_repeat_at[6] = 24;
    sent_percent    = 100;
    run_cycles(4 * 300);
    check(m_cnt_wake[1] > 0 && m_cnt_wake[6] > 0, "control wakes");
    drain("control wake");
    ccfg.ctrl_wait = MqvCreditCfgReset.ctrl_wait;

    // Every reservation comes back once traffic stops: what is left is the
    // credit that the input modules hold unused
    traffic_on = 1;
    lose_percent = 10;
    nobuf_percent = 5;
    run_cycles(4 * 300);
    lose_percent = 0;
    nobuf_percent = 0;
    traffic_on = 1;
    run_cycles(4 * 300);
    drain("release");
    run_cycles(4 * 50);
    for (int x = 0; x < NumCores; x++) begin
      longint unused;
      unused = 0;
      for (int e = 0; e < Entries; e++) unused += m_G[x*32+e] - im_S[x*32+e];
      check(longint'(inflight[x]) == unused, $sformatf(
            "source %0d reservations %0d, unused credit %0d", x, inflight[x], unused));
    end
    for (int p = 0; p < NumPorts; p++) begin
      longint unused;
      unused = 0;
      for (int x = 0; x < NumCores; x++) begin
        for (int c = 0; c < 4; c++) unused += m_G[fidx(x, p, c)] - im_S[fidx(x, p, c)];
      end
      check(longint'(port_used[p]) == unused && port_lent[p] == '0, $sformatf(
            "port %0d charged %0d, unused credit %0d", p, port_used[p], unused));
    end

    // Counts taken only when 1 to 63 ahead on the static path (R4): 64 ahead
    // is stale, 63 ahead is taken, and a copy from another core on the same
    // link is ignored
    begin
      int f;
      int held;
      f    = fidx(4, 7, 3);
      held = m_R[f];
      for (int step = 0; step < 3; step++) begin
        inject_hdr           = '0;
        inject_hdr.src       = (step == 2) ? 3'd5 : 3'd4;
        inject_hdr.dst       = CoreId;
        inject_hdr.req_valid = 1'b1;
        inject_hdr.req_voq   = 5'(7 * 4 + 3);
        inject_hdr.req_count = 7'(mod128(m_R[f] + ((step == 0) ? 64 : 63)));
        inject_link          = (int'(CoreId) - 4 + NumCores) % NumCores;
        inject_due           = 1;
        run_cycles(4 * 3);
      end
      check(m_R[f] == mod128(held + 63), $sformatf("held request %0d from %0d", m_R[f], held));
      run_cycles(4 * 250);
      check(room_of(f) == 0, $sformatf("window granted up to R + A, room %0d", room_of(f)));
    end

    // Hot restarts of sources under traffic with losses and cells without a
    // buffer (R6)
    traffic_percent = 40;
    pkt_min         = 64;
    pkt_max         = 4000;
    host_period     = 7;
    lose_percent    = 10;
    nobuf_percent   = 5;
    traffic_on      = 1;
    run_cycles(4 * 200);
    for (int n = 0; n < 12; n++) begin
      restart_source((int'(CoreId) + 1 + n % 7) % NumCores, 30);
      run_cycles(4 * (8 + $urandom_range(30)));
    end

    // Restarts of loan owners while partial packets fill the buffer (S4)
    ccfg.port_min   = 13'd0;
    pkt_min         = 9600;
    pkt_max         = 9600;
    traffic_percent = 1000;
    host_period     = 3;
    lose_percent    = 0;
    nobuf_percent   = 0;
    run_cycles(4 * 1200);
    for (int n = 0; n < 6; n++) begin
      int x;
      x = -1;
      for (int k = 0; k < 2000 && x < 0; k++) begin
        run_cycles(4);
        for (int p = 0; p < NumPorts; p++) begin
          if (m_owner_ok[p] && m_L[p] > 0 && m_owner[p] / 4 != int'(CoreId)
              && !quiet_at(m_owner[p] / 4, cycle)) begin
            x = m_owner[p] / 4;
          end
        end
      end
      if (x < 0) continue;
      restart_source(x, 30);
      run_cycles(4 * 80);
    end
    run_cycles(4 * 40);
    $display("restarts: %0d of them with a loan of the source open", owner_restarts);
    check(owner_restarts > 0, "a restart ends an open loan");
    drain("restarts");
    ccfg.port_min = MqvCreditCfgReset.port_min;
    run_cycles(4 * 50);
    for (int x = 0; x < NumCores; x++) begin
      longint unused;
      unused = 0;
      for (int e = 0; e < Entries; e++) unused += m_G[x*32+e] - im_S[x*32+e];
      check(longint'(inflight[x]) == unused, $sformatf(
            "after restarts: source %0d reservations %0d, unused credit %0d", x, inflight[x],
            unused));
    end
    for (int p = 0; p < NumPorts; p++) begin
      longint unused;
      unused = 0;
      for (int x = 0; x < NumCores; x++) begin
        for (int c = 0; c < 4; c++) unused += m_G[fidx(x, p, c)] - im_S[fidx(x, p, c)];
      end
      check(longint'(port_used[p]) == unused && port_lent[p] == '0, $sformatf(
            "after restarts: port %0d charged %0d, unused credit %0d", p, port_used[p], unused));
    end

    // Reset in mid-traffic, then a request in the first cycle after it
    traffic_on = 1;
    run_cycles(4 * 300 + 2);
    rst_n  = 1'b0;
    synced = 1'b0;
    #1;
    check(gnt == '0 && wake == '0 && inflight == '0 && port_used == '0, "outputs clear in reset");
    traffic_on = 0;
    driving    = 0;
    run_cycles(3);
    model_reset();
    world_reset();
    reset_counts();
    rx_hdr_valid = '0;
    restart_wait = '0;
    report_valid = '0;
    report       = '0;
    for (int x = 0; x < NumCores; x++) begin
      peer_restart[x] = rs_pulse[x].exists(cycle);
      peer_quiet[x]   = quiet_at(x, cycle);
    end
    tx_sent      = '0;
    acc_valid    = '0;
    lost_valid   = '0;
    rel_valid    = '0;
    rsq_head     = '0;
    rsq_drained  = '1;
    out_free     = '0;
    drop_free    = '0;
    int_req      = '0;
    ebuf_free    = 13'(BufCells);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    rx_hdr_valid        = '0;
    rx_hdr_valid[6]     = 1'b1;
    rx_hdr[6]           = '0;
    rx_hdr[6].src       = 3'd4;
    rx_hdr[6].dst       = CoreId;
    rx_hdr[6].req_valid = 1'b1;
    rx_hdr[6].req_voq   = 5'd2;
    rx_hdr[6].req_count = 7'd5;
    model_request(4, 2, 5);
    im_add_packet(fidx(4, 0, 2), 5, 240);
    im_sent[fidx(4, 0, 2)] = 5;
    @(negedge clk);
    check_outputs();
    #1;
    driving    = 1;
    traffic_on = 1;
    run_cycles(6);
    synced = 1'b1;
    run_cycles(4 * 800);
    drain("after reset");
    check(im_G[fidx(4, 0, 2)] >= 5, "request of the first cycle after reset granted");

    case_lost_tail();
    case_lost_lap();
    case_lost_random();
    case_owner_settles();
    case_report_tail();
    case_report_lap();
    case_report_wait();
    case_report_passed();
    case_report_quiet();
    case_report_owner();
    case_report_settle();
    case_report_random();
    $display("reports: %0d taken, %0d ignored, %0d passed, %0d dropped at a settle, %0d resolved releasing %0d cells",
             m_rep_taken, m_rep_ignored, m_rep_passed, m_rep_settle, m_resolved, m_res_cells);

    $display("grants by port %0d %0d %0d %0d %0d %0d %0d %0d, loans %0d", m_cnt_grants[0],
             m_cnt_grants[1], m_cnt_grants[2], m_cnt_grants[3], m_cnt_grants[4], m_cnt_grants[5],
             m_cnt_grants[6], m_cnt_grants[7], lent_seen);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "egress scheduler test failed");
    end
    $finish;
  end

endmodule
