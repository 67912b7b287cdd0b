// ============================================================================
// tb_mqv_arbiter.sv : arbiter, decision table and load monitor test
// ============================================================================

module tb_mqv_arbiter;
  import mqv_pkg::*;

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int NumDuts = 2;
  localparam int NumCores = 8;
  localparam int NumLinks = 8;
  localparam int HeldBits = 7;
  localparam int CountBits = 14;
  localparam int CountMax = 2 ** CountBits - 1;
  localparam int HalfPeriod = 5;
  localparam int FirstSync = 64;
  localparam int SyncEvery = 512;
  localparam int MaxCycles = 120000;
  localparam int MaxReports = 30;
  localparam int ResetLead = 64;
  localparam int ResetMaxLat = 40;
  localparam int RestartHoldSlots = 60;

  // DUT 0 is the arbiter core, DUT 1 a follower on the arbiter's shift 3
  localparam int Arb = 0;
  localparam int Fol = 1;
  localparam int ArbCore = 3;
  localparam int FolCore = 6;

  // Latch in phase 0 of slot d - 1 to the last beat in phase 3 of slot d,
  // and the RX link's delay from the last beat to the header
  localparam int TxLeadCycles = 7;
  localparam int HdrLagCycles = 3;

  // ==========================================================================
  // Types and helpers
  // ==========================================================================

  typedef struct {
    int           link;
    longint       last;
    int           src;
    logic [7:0]   row;
    mqv_hdr_dec_t dec;
    bit           no_row;
  } cell_t;

  typedef struct {
    longint   present;
    mqv_hdr_t hdr;
  } delivery_t;

  function automatic int m128(longint value);
    return int'(((value % 128) + 128) % 128);
  endfunction

  function automatic int m8(longint value);
    return int'(((value % 8) + 8) % 8);
  endfunction

  // Chassis slot and phase of a cycle, slot 0 starting at the first pulse
  function automatic longint chassis_slot(longint cycle);
    longint offset = cycle - FirstSync;
    return (offset >= 0) ? offset / 4 : -((-offset + 3) / 4);
  endfunction

  function automatic int chassis_phase(longint cycle);
    return int'(((cycle - FirstSync) % 4 + 4) % 4);
  endfunction

  function automatic int core_dut(int core);
    if (core == ArbCore) return Arb;
    if (core == FolCore) return Fol;
    return -1;
  endfunction

  // ==========================================================================
  // Reference model of one core (section 12)
  // ==========================================================================

  class core_model;
    int                  core;
    bit                  synced;
    longint              sync_cycle;
    longint              base;

    // Inputs in force per local slot
    int                  lead_of[int];
    int                  spacing_of[int];
    int                  age_of[int];
    int                  on_of[int];
    int                  off_of[int];
    bit                  en_of[int];
    logic          [7:0] txen_of[int];
    bit                  rejoin;
    logic          [7:0] up_of[int];
    longint              wsum_of[int];
    cell_t               arrived             [  $];

    // Decision table
    bit                  tdis                [128];
    int                  tshift              [128];
    bit                  tlate               [128];

    // Engine
    int                  decided[longint];
    bit                  ordered_in[int];
    int                  ordered_shift[int];
    longint              ordered_target[int];
    int                  pointer;
    int                  quiet_from          [  $];
    int                  quiet_to            [  $];
    bit                  row_have            [  8];
    longint              clear_until         [  8];
    bit                  busy_of[int];
    int                  row_slot            [  8];
    logic          [7:0] row_val             [  8];

    // Load monitor
    logic          [7:0] rows[int];
    int                  held_of[int];

    mqv_dec_view_t       view;
    int                  cov[string];

    function new(int core_id);
      core = core_id;
      reset();
    endfunction

    function void bump(string name);
      if (!cov.exists(name)) cov[name] = 0;
      cov[name]++;
    endfunction

    function int count(string name);
      return cov.exists(name) ? cov[name] : 0;
    endfunction

    function void reset();
      synced = 0;
      sync_cycle = 0;
      base = 0;
      lead_of.delete();
      spacing_of.delete();
      age_of.delete();
      on_of.delete();
      off_of.delete();
      en_of.delete();
      txen_of.delete();
      rejoin = 0;
      up_of.delete();
      wsum_of.delete();
      arrived.delete();
      for (int x = 0; x < 128; x++) begin
        tdis[x]   = 0;
        tshift[x] = 0;
        tlate[x]  = 0;
      end
      decided.delete();
      ordered_in.delete();
      ordered_shift.delete();
      ordered_target.delete();
      pointer = 0;
      quiet_from.delete();
      quiet_to.delete();
      for (int r = 0; r < 8; r++) begin
        row_have[r]    = 0;
        row_slot[r]    = 0;
        row_val[r]     = '0;
        clear_until[r] = -1;
      end
      busy_of.delete();
      rows.delete();
      held_of.delete();
      view = '0;
    endfunction

    function void sync(longint cycle);
      synced     = 1;
      sync_cycle = cycle;
      base       = chassis_slot(cycle);
      view       = '0;
      for (int j = 0; j < 8; j++) held_of[j] = 0;
    endfunction

    function int local_slot(longint cycle);
      return int'(chassis_slot(cycle) - base);
    endfunction

    function void add_cell(cell_t rec);
      if (!synced || rec.last < sync_cycle) begin
        bump("presync_ignored");
        rejoin = 1;
        return;
      end
      if (rec.last + HdrLagCycles <= clear_until[rec.link]) rec.no_row = 1;
      arrived.push_back(rec);
    endfunction

    // A restart of the peer on link r in cycle c forgets its row, and the
    // rows of headers seen in that cycle and the next
    function void clear_row(int r, longint c);
      row_have[r]    = 0;
      clear_until[r] = c + 1;
      foreach (arrived[i]) begin
        if (arrived[i].link == r && arrived[i].last + HdrLagCycles <= c + 1) arrived[i].no_row = 1;
      end
      bump("row_cleared");
    endfunction

    function int lead_at(int slot);
      return (slot >= 0 && lead_of.exists(slot)) ? lead_of[slot] : ResetLead;
    endfunction

    function logic [7:0] row_at(int slot);
      return (slot >= 0 && rows.exists(slot)) ? rows[slot] : '0;
    endfunction

    function int held_at(int slot, int om);
      return (slot >= 0 && held_of.exists(slot * 8 + om)) ? held_of[slot*8+om] : 0;
    endfunction

    function bit quiet(int slot);
      foreach (quiet_from[i]) begin
        if (slot >= quiet_from[i] && slot <= quiet_to[i]) return 1;
      end
      return 0;
    endfunction

    // Engine decision in slot t for target t + L
    function void decide(int t);
      logic [7:0] matrix   [8];
      bit         full     [8];
      bit         any_full;
      bit         three;
      int         target;
      int         spacing;
      int         pick;
      ordered_in[t] = 0;
      if (!en_of.exists(t) || !en_of[t]) return;
      for (int x = 0; x < 8; x++) begin
        if (x == core) begin
          matrix[x] = row_at(t - 3);
        end else begin
          int r = m8(core - x);
          if (!row_have[r]) begin
            matrix[x] = '0;
          end else if (!up_of[t][r]) begin
            matrix[x] = '0;
            bump("row_link_down");
          end else if (t - row_slot[r] > age_of[t]) begin
            matrix[x] = '0;
            bump("row_aged");
          end else begin
            matrix[x] = row_val[r];
          end
        end
      end
      any_full = 0;
      for (int s = 0; s < 8; s++) begin
        full[s] = 1;
        for (int x = 0; x < 8; x++) full[s] &= matrix[x][m8(x+s)];
        any_full |= full[s];
      end
      if (quiet(t)) begin
        if (any_full) bump("quiet_suppressed");
        return;
      end
      if (txen_of[t] != 8'hFF) begin
        if (any_full) bump("link_disabled_blocked");
        return;
      end
      if (busy_of.exists(t) && busy_of[t]) begin
        if (any_full) bump("restart_blocked");
        return;
      end
      target = t + lead_of[t];
      spacing = (spacing_of[t] < 2) ? 2 : spacing_of[t];
      three = decided.exists(target - 1) && decided.exists(target - 2) &&
          decided.exists(target - 3);
      if (any_full && three) bump("three_blocked");
      pick = -1;
      for (int k = 0; k < 8; k++) begin
        int s = (pointer + k) % 8;
        bit spaced = 0;
        for (int back = 1; back <= spacing; back++) begin
          if (decided.exists(target - back) && decided[target-back] == s) spaced = 1;
        end
        if (full[s] && spaced && !three) bump("spacing_blocked");
        if (pick < 0 && full[s] && !spaced && !three) pick = s;
      end
      if (pick >= 0 && tdis[m128(t+2)]) begin
        bump("first_copy_blocked");
        pick = -1;
      end
      if (pick >= 0) begin
        decided[target]   = pick;
        ordered_in[t]     = 1;
        ordered_shift[t]  = pick;
        ordered_target[t] = target;
        pointer           = (pick + 1) % 8;
        bump($sformatf("order_shift%0d", pick));
      end
    endfunction

    // Overload row of slot p
    function void load_row(int p);
      logic [7:0] prev = row_at(p - 1);
      logic [7:0] now;
      for (int j = 0; j < 8; j++) begin
        longint n = wsum_of[p*8+j] - 8 * held_at(p, j);
        if (n >= on_of[p]) begin
          now[j] = 1'b1;
        end else if (n < off_of[p]) begin
          now[j] = 1'b0;
        end else begin
          now[j] = prev[j];
          bump("hysteresis_hold");
        end
        if (held_at(p, j) > 0) begin
          bump("netted");
          if (n == on_of[p]) bump("netted_at_on");
          if (n == on_of[p] - 1) bump("netted_below_on");
          if (n == off_of[p]) bump("netted_at_off");
          if (n == off_of[p] - 1) bump("netted_below_off");
        end
      end
      rows[p] = now;
    endfunction

    // End of slot p: quiet periods, the engine's decision and the row
    function void end_slot(int p);
      if (p == 0) begin
        quiet_from.push_back(0);
        quiet_to.push_back(lead_at(0) + 3);
      end
      if (p >= 2 && en_of.exists(p) && en_of.exists(p - 1) && en_of[p] != en_of[p-1]) begin
        quiet_from.push_back(p);
        quiet_to.push_back(p + lead_of[p] + 3);
      end
      if (p >= 1 && lead_of[p] != lead_of[p-1]) begin
        quiet_from.push_back(p);
        quiet_to.push_back(p + ((lead_of[p] > lead_of[p-1]) ? lead_of[p] : lead_of[p-1]) + 3);
      end
      decide(p);
      load_row(p);
    endfunction

    // Entries and row of one cell taken at the start of slot u
    function void take(cell_t rec, int u);
      int r = rec.link;
      if (r != 0 && rec.src == m8(core - r) && !rec.no_row) begin
        row_have[r] = 1;
        row_slot[r] = u - 2;
        row_val[r]  = rec.row;
      end else if (r != 0) begin
        bump("row_other_source");
      end
      if (!rec.dec.arbiter) return;
      for (int e = 0; e < 4; e++) begin
        int target = m128(rec.dec.target - 3 + e);
        int ahead = m128(target - u);
        if (!rec.dec.entry[e].discharge) continue;
        if (ahead < 1 || ahead > 64) begin
          bump("window_reject");
          continue;
        end
        if (tdis[target]) begin
          if (tshift[target] != int'(rec.dec.entry[e].shift)) bump("conflict_kept");
          continue;
        end
        tdis[target]   = 1;
        tshift[target] = int'(rec.dec.entry[e].shift);
        tlate[target]  = (ahead < StageLeadSlots);
        bump((ahead < StageLeadSlots) ? "late_write" : "in_time_write");
      end
    endfunction

    // Start of slot p: clear, own decision, cells of slot p - 2, views
    function void start_slot(int p);
      int flagged = 0;
      int x = m128(p - 1);
      tdis[x]   = 0;
      tshift[x] = 0;
      tlate[x]  = 0;
      if (ordered_in.exists(p - 1) && ordered_in[p-1]) begin
        x = m128(ordered_target[p-1]);
        if (!tdis[x]) begin
          tdis[x]   = 1;
          tshift[x] = ordered_shift[p-1];
          tlate[x]  = m128(ordered_target[p-1] - p) < StageLeadSlots;
        end
      end
      for (int r = 0; r < 8; r++) begin
        foreach (arrived[i]) begin
          if (arrived[i].link == r && local_slot(arrived[i].last) == p - 2) begin
            take(arrived[i], p);
            if (arrived[i].dec.arbiter) flagged++;
          end
        end
      end
      if (flagged == 8) bump("eight_headers");
      for (int i = arrived.size() - 1; i >= 0; i--) begin
        if (local_slot(arrived[i].last) <= p - 2) arrived.delete(i);
      end
      view.depart.discharge = tdis[m128(p+1)];
      view.depart.shift     = 3'(tshift[m128(p+1)]);
      view.depart_late      = tdis[m128(p+1)] && tlate[m128(p+1)];
      view.pick.discharge   = tdis[m128(p+4)];
      view.pick.shift       = 3'(tshift[m128(p+4)]);
      view.stage.discharge  = tdis[m128(p+6)];
      view.stage.shift      = 3'(tshift[m128(p+6)]);
      if (view.depart.discharge) bump("discharge_slot");
      if (view.depart_late) bump("late_slot");
      for (int j = 0; j < 8; j++) begin
        int h = 0;
        for (int t = 0; t < 128; t++) begin
          int ahead = m128(t - p);
          if (tdis[t] && m8(core + tshift[t]) == j && ahead >= 6 && ahead <= 64) h++;
        end
        held_of[p*8+j] = h;
      end
    endfunction

    // Decision fields of the cells sent in slot d, from the table at the
    // start of slot d - 1 (the current one when this is called)
    function mqv_hdr_dec_t header(int d);
      mqv_hdr_dec_t value;
      int lead = lead_at(d - 5);
      value.arbiter = 1'b1;
      value.target  = target_t'(m128(d + lead - 2));
      for (int e = 0; e < 4; e++) begin
        int target = m128(d + lead - 5 + e);
        value.entry[e].discharge = tdis[target];
        value.entry[e].shift     = 3'(tshift[target]);
        if (tdis[target] && !(ordered_in.exists(
                d - 5 + e
            ) && ordered_in[d-5+e] && ordered_target[d-5+e] == d + lead - 5 + e)) begin
          bump("older_decision_resent");
        end
      end
      return value;
    endfunction
  endclass

  // ==========================================================================
  // DUTs
  // ==========================================================================

  logic                                        clk;
  logic                                        sync_pulse;
  logic          [ NumDuts-1:0]                rst_n;
  logic          [ NumDuts-1:0]                arbiter_en;
  mqv_rt_cfg_t                                 cfg         [NumDuts];
  logic          [NumLinks-1:0]                rx_hdr_valid[NumDuts];
  mqv_hdr_t      [NumLinks-1:0]                rx_hdr      [NumDuts];
  logic          [NumLinks-1:0]                rx_up       [NumDuts];
  logic          [ NumVoqs-1:0][CountBits-1:0] waiting     [NumDuts];
  logic          [ NumVoqs-1:0][CountBits-1:0] balance     [NumDuts];
  logic                                        synced      [NumDuts];
  slot_t                                       slot        [NumDuts];
  logic          [         1:0]                phase       [NumDuts];
  logic          [NumCores-1:0]                row         [NumDuts];
  mqv_dec_view_t                               view        [NumDuts];
  mqv_hdr_dec_t                                hdr_dec     [NumDuts];
  logic          [NumCores-1:0][ HeldBits-1:0] held        [NumDuts];
  logic                                        dis_slot    [NumDuts];
  logic                                        dis_late    [NumDuts];
  logic                                        order       [NumDuts];
  logic                                        pick_hold   [NumDuts];
  logic          [NumCores-1:0]                peer_restart[NumDuts];
  logic                                        restart_busy[NumDuts];

  for (genvar k = 0; k < NumDuts; k++) begin : g_dut
    logic slot_start;
    logic sync_err;

    mqv_slot_timer u_timer (
        .clk_i       (clk),
        .rst_ni      (rst_n[k]),
        .sync_i      (sync_pulse),
        .synced_o    (synced[k]),
        .slot_o      (slot[k]),
        .phase_o     (phase[k]),
        .slot_start_o(slot_start),
        .sync_err_o  (sync_err)
    );

    mqv_load_mon #(
        .Cfg      (MqvDefaultCfg),
        .CountBits(CountBits),
        .HeldBits (HeldBits)
    ) u_load_mon (
        .clk_i        (clk),
        .rst_ni       (rst_n[k]),
        .synced_i     (synced[k]),
        .phase_i      (phase[k]),
        .load_on_i    (cfg[k].load_on),
        .load_off_i   (cfg[k].load_off),
        .voq_waiting_i(waiting[k]),
        .voq_credit_i (balance[k]),
        .held_i       (held[k]),
        .stage_owed_i ('0),
        .row_o        (row[k])
    );

    mqv_arbiter #(
        .Cfg     (MqvDefaultCfg),
        .HeldBits(HeldBits)
    ) u_arbiter (
        .clk_i            (clk),
        .rst_ni           (rst_n[k]),
        .clk_hold_i       ('0),
        .cfg_i            (cfg[k]),
        .core_id_i        (core_id_t'((k == Arb) ? ArbCore : FolCore)),
        .arbiter_en_i     (arbiter_en[k]),
        .synced_i         (synced[k]),
        .slot_i           (slot[k]),
        .phase_i          (phase[k]),
        .rx_hdr_valid_i   (rx_hdr_valid[k]),
        .rx_hdr_i         (rx_hdr[k]),
        .rx_up_i          (rx_up[k]),
        .row_i            (row[k]),
        .peer_restart_i   (peer_restart[k]),
        .tx_restart_busy_i(restart_busy[k]),
        .tx_awake_i       ('1),
        .dec_view_o       (view[k]),
        .hdr_dec_o        (hdr_dec[k]),
        .held_o           (held[k]),
        .dis_slot_o       (dis_slot[k]),
        .dis_late_o       (dis_late[k]),
        .order_o          (order[k]),
        .pick_hold_o      (pick_hold[k]),
        .full_shift_o     ()
    );
  end

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = ~clk;
  end

  // ==========================================================================
  // Checking
  // ==========================================================================

  int unsigned passed = 0;
  int unsigned failed = 0;
  longint      cyc = 0;

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MaxReports) $display("FAIL @%0d: %s", cyc, what);
    end
  endtask

  // ==========================================================================
  // Stimulus state, set by the sequence
  // ==========================================================================

  core_model         model            [ NumDuts];
  bit                reset_hold       [ NumDuts];
  bit                en_set           [ NumDuts];
  logic        [7:0] up_set           [ NumDuts];
  logic        [7:0] mute             [ NumDuts];
  bit                fabric_to        [ NumDuts];
  int                lat              [ NumDuts] [NumLinks];
  mqv_rt_cfg_t       cfg_pend         [ NumDuts];
  bit                cfg_pend_valid   [ NumDuts];
  delivery_t         dq               [ NumDuts] [NumLinks] [$];
  int                fab_shift        [longint];

  // Rows of the six cores outside the test, per slot
  int                row_density;
  bit                pattern_on;
  logic        [7:0] row_pattern      [NumCores];
  logic        [7:0] rowgen           [NumCores];

  // Waiting cells: 0 sums per OM, 1 random near the thresholds, 2 tracking
  // ON + 8H + delta of the model
  int                wmode            [ NumDuts];
  longint            wsum_set         [ NumDuts] [NumCores];
  int                wdelta           [ NumDuts] [NumCores];
  bit                balance_random;

  // Own orders of the arbiter DUT by slot: target and the copies that left
  int                order_target     [int];
  int                order_copies     [int];

  // Observed orders of the arbiter DUT: slot and shift from the header
  bit                order_seen       [ NumDuts];
  int                dut_orders       [int];
  int                first_order_slot;
  bit                restart_on;
  int                busy_left        [ NumDuts];

  // ==========================================================================
  // Per-cycle driver, model and checks
  // ==========================================================================

  function automatic void spread(int k, int om, longint total);
    longint left = total;
    for (int v = 0; v < 32; v++) begin
      longint part;
      if (v == 31) begin
        part = left;
      end else begin
        part = (left / (32 - v)) + ((($urandom % 5) == 0) ? longint'($urandom % 8) : 0);
        if (part > left) part = left;
      end
      if (part > CountMax) part = CountMax;
      waiting[k][om*32+v] = CountBits'(part);
      left -= part;
    end
  endfunction

  function automatic void drive_waiting(int k, int p);
    for (int j = 0; j < NumCores; j++) begin
      longint total;
      case (wmode[k])
        0: total = wsum_set[k][j];
        1: total = longint'($urandom % (2 * cfg[k].load_on + 24));
        default: begin
          total = longint'(cfg[k].load_on) + 8 * model[k].held_at(p, j) + wdelta[k][j];
          if (total < 0) total = 0;
        end
      endcase
      spread(k, j, total);
    end
    for (int v = 0; v < NumVoqs; v++) begin
      if (balance_random) begin
        balance[k][v] = (($urandom % 3) == 0) ? CountBits'($urandom % 4) : CountBits'($urandom);
      end else begin
        balance[k][v] = '1;
      end
    end
  endfunction

  function automatic longint model_wsum(int k, int om);
    longint sum = 0;
    for (int v = 0; v < 32; v++) begin
      longint w = longint'(waiting[k][om*32+v]);
      longint b = longint'(balance[k][om*32+v]);
      sum += (b < w) ? b : w;
    end
    return sum;
  endfunction

  task automatic drive_cycle();
    longint c = cyc;
    int     ph = chassis_phase(c);
    sync_pulse = (c >= FirstSync) && ((c - FirstSync) % SyncEvery == 0);
    for (int k = 0; k < NumDuts; k++) begin
      int p;
      rst_n[k] = !reset_hold[k];
      if (!rst_n[k]) begin
        model[k].reset();
        cfg[k]            = MqvRtCfgReset;
        cfg_pend_valid[k] = 0;
        for (int r = 0; r < NumLinks; r++) dq[k][r].delete();
      end else if (sync_pulse && !model[k].synced) begin
        model[k].sync(c);
      end else if (model[k].synced && ph == 0) begin
        p = model[k].local_slot(c);
        model[k].end_slot(p - 1);
        check(model[k].ordered_in[p-1] == order_seen[k], $sformatf(
              "dut %0d order in slot %0d: dut %0d model %0d",
              k,
              p - 1,
              order_seen[k],
              model[k].ordered_in[p-1]
              ));
        if (k == Arb && model[k].ordered_in[p-1]) begin
          fab_shift[model[k].base+model[k].ordered_target[p-1]] = model[k].ordered_shift[p-1];
        end
        model[k].start_slot(p);
      end

      // The strap changes in any phase, link state at phase 0 only
      arbiter_en[k] = en_set[k];
      if (ph == 0) rx_up[k] = up_set[k];

      // Peer restarts at phase 0, and RESTART runs of the core's own links
      // that hold the engine for whole slots
      peer_restart[k] = '0;
      if (ph == 0 && restart_on && rst_n[k] && model[k].synced && c > model[k].sync_cycle) begin
        if (busy_left[k] > 0) busy_left[k]--;
        else if ($urandom_range(39) == 0) busy_left[k] = $urandom_range(3, 20);
        if ($urandom_range(5) == 0) begin
          int x = $urandom_range(NumCores - 1);
          peer_restart[k][x] = 1'b1;
          model[k].clear_row(m8(model[k].core - x), c);
        end
      end
      if (!restart_on) busy_left[k] = 0;
      restart_busy[k] = (busy_left[k] > 0);
      if (ph == 0 && rst_n[k] && model[k].synced && c > model[k].sync_cycle) begin
        model[k].busy_of[model[k].local_slot(c)] = restart_busy[k];
      end
      if (rst_n[k] && model[k].synced && c > model[k].sync_cycle) begin
        p = model[k].local_slot(c);
        if (ph == 0) begin
          model[k].en_of[p] = arbiter_en[k];
        end
        if (ph == 1) begin
          if (cfg_pend_valid[k] && p >= 1) begin
            cfg[k]            = cfg_pend[k];
            cfg_pend_valid[k] = 0;
          end
          drive_waiting(k, p);
          model[k].lead_of[p]    = int'(cfg[k].arb_lead);
          model[k].spacing_of[p] = int'(cfg[k].arb_spacing);
          model[k].age_of[p]     = int'(cfg[k].arb_row_age);
          model[k].on_of[p]      = int'(cfg[k].load_on);
          model[k].off_of[p]     = int'(cfg[k].load_off);
          model[k].up_of[p]      = rx_up[k];
          model[k].txen_of[p]    = cfg[k].tx_enable;
          for (int j = 0; j < NumCores; j++) model[k].wsum_of[p*8+j] = model_wsum(k, j);
        end
      end

      // Counts seen at phase 0 are not sampled, so they are junk here
      if (ph == 0) begin
        for (int v = 0; v < NumVoqs; v++) waiting[k][v] = CountBits'($urandom);
      end

      // Headers due in this cycle; a link that is down forwards nothing
      for (int r = 0; r < NumLinks; r++) begin
        rx_hdr_valid[k][r] = 1'b0;
        if (dq[k][r].size() != 0) begin
          check(dq[k][r][0].present >= c, "delivery not missed");
          if (dq[k][r][0].present == c) begin
            delivery_t item = dq[k][r].pop_front();
            if (rx_up[k][r]) begin
              cell_t rec;
              rx_hdr_valid[k][r] = 1'b1;
              rx_hdr[k][r]       = item.hdr;
              rec.link           = r;
              rec.last           = c - HdrLagCycles;
              rec.src            = int'(item.hdr.src);
              rec.row            = item.hdr.row;
              rec.dec            = {item.hdr.dec_entry, item.hdr.dec_target, item.hdr.dec_arbiter};
              rec.no_row         = 0;
              model[k].add_cell(rec);
            end else begin
              model[k].bump("dropped_link_down");
            end
          end
        end
        if (!rx_hdr_valid[k][r]) begin
          rx_hdr[k][r] = mqv_hdr_t'({$urandom, $urandom, $urandom});
        end
      end
    end
  endtask

  // Cells of slot d leave the cores in this cycle (phase 0 of slot d - 1)
  task automatic fabric_slot(longint c);
    longint d = chassis_slot(c) + 1;
    int     shift = fab_shift.exists(d) ? fab_shift[d] : -1;
    for (int x = 0; x < NumCores; x++) begin
      if (core_dut(x) < 0) begin
        if (pattern_on) begin
          rowgen[x] = row_pattern[x];
        end else begin
          for (int j = 0; j < 8; j++) rowgen[x][j] = ($urandom % 100) < row_density;
        end
      end
    end
    for (int x = 0; x < NumCores; x++) begin
      int                 src_dut = core_dut(x);
      logic         [7:0] cell_row;
      mqv_hdr_dec_t       cell_dec;
      if (src_dut >= 0) begin
        if (!rst_n[src_dut] || !synced[src_dut]) continue;
        cell_row = row[src_dut];
        cell_dec = hdr_dec[src_dut];
      end else begin
        cell_row = rowgen[x];
        cell_dec = '0;
      end
      for (int r = 0; r < NumLinks; r++) begin
        int        dest = (shift >= 0) ? m8(x + shift) : m8(x + r);
        int        k = core_dut(dest);
        delivery_t item;
        if (k < 0 || !fabric_to[k] || mute[k][r]) continue;
        item.present         = c + TxLeadCycles + lat[k][r] + HdrLagCycles;
        item.hdr             = '0;
        item.hdr.ctype       = (($urandom % 2) == 0) ? CellIdle : CellData;
        item.hdr.src         = core_id_t'(x);
        item.hdr.dst         = core_id_t'(dest);
        item.hdr.row         = cell_row;
        item.hdr.dec_entry   = cell_dec.entry;
        item.hdr.dec_target  = cell_dec.target;
        item.hdr.dec_arbiter = cell_dec.arbiter;
        if (dq[k][r].size() != 0) begin
          check(item.present >= dq[k][r][$].present + 4, "fabric keeps one cell per slot");
        end
        dq[k][r].push_back(item);
      end
    end
  endtask

  task automatic check_cycle();
    longint c = cyc;
    int     ph = chassis_phase(c);
    for (int k = 0; k < NumDuts; k++) begin
      int p;
      if (!rst_n[k] || !model[k].synced || c == model[k].sync_cycle) begin
        check(!order[k] && !dis_slot[k] && row[k] == '0 && view[k] == '0, $sformatf(
              "dut %0d silent before sync", k));
        order_seen[k] = 0;
        if (k == Arb) begin
          order_target.delete();
          order_copies.delete();
        end
        continue;
      end
      p = model[k].local_slot(c);
      check(synced[k] && phase[k] == 2'(ph) && slot[k] == slot_t'(p), $sformatf(
            "dut %0d slot timer matches the chassis", k));
      check(pick_hold[k] == (model[k].rejoin && p < RestartHoldSlots), $sformatf(
            "dut %0d restart hold in slot %0d: dut %0d model %0d",
            k,
            p,
            pick_hold[k],
            model[k].rejoin && p < RestartHoldSlots
            ));
      if (pick_hold[k] && ph == 0) model[k].bump("restart_hold");
      check(row[k] == model[k].row_at(p - 2), $sformatf(
            "dut %0d row in slot %0d: dut %02x model R(p-2) %02x",
            k,
            p,
            row[k],
            model[k].row_at(
                p - 2
            )
            ));
      check(view[k] == model[k].view, $sformatf(
            "dut %0d view in slot %0d: dut %p model %p", k, p, view[k], model[k].view));
      for (int j = 0; j < NumCores; j++) begin
        int expected = (ph >= 2) ? model[k].held_at(p, j) : model[k].held_at(p - 1, j);
        check(int'(held[k][j]) == expected, $sformatf(
              "dut %0d held OM %0d slot %0d phase %0d: dut %0d model %0d",
              k,
              j,
              p,
              ph,
              held[k][j],
              expected
              ));
      end
      if (ph == 0 && p >= 1) begin
        bit flag = model[k].en_of.exists(p - 1) ? model[k].en_of[p-1] : arbiter_en[k];
        mqv_hdr_dec_t expected = flag ? model[k].header(p + 1) : '0;
        check(
            dis_slot[k] == model[k].view.depart.discharge &&
                  dis_late[k] == model[k].view.depart_late,
            $sformatf("dut %0d discharge events in slot %0d", k, p));
        check(hdr_dec[k] == expected, $sformatf(
              "dut %0d header for slot %0d: dut %p model %p", k, p + 1, hdr_dec[k], expected));
        // The newest entry names the order of the last slot while the lead
        // stays put; otherwise only the slot of the order is known
        if (k == Arb && order_seen[k]) begin
          if (hdr_dec[k].target == target_t'(m128(
                  p - 1 + int'(cfg[k].arb_lead)
              )) && hdr_dec[k].entry[3].discharge) begin
            dut_orders[p-1] = int'(hdr_dec[k].entry[3].shift);
          end else begin
            dut_orders[p-1] = 8;
          end
        end
        if (k == Arb) own_copy_check(p);
      end else begin
        check(!dis_slot[k] && !dis_late[k], "discharge events only in phase 0");
      end
      if (ph == 3) begin
        order_seen[k] = order[k];
        if (k == Arb && order[k] && first_order_slot < 0) first_order_slot = p;
      end else begin
        check(!order[k], "orders only in phase 3");
      end
    end
    if (ph == 0 && c >= FirstSync) fabric_slot(c);
  endtask

  // The cells of slot p + 1 take the fields latched in phase 0 of slot p. An
  // order of which no copy left may reach no view of the own table.
  task automatic own_copy_check(input int p);
    int done[$];
    if (model[Arb].ordered_in.exists(p - 1) && model[Arb].ordered_in[p-1]) begin
      order_target[p-1] = int'(model[Arb].ordered_target[p-1]);
      order_copies[p-1] = 0;
    end
    foreach (order_target[t]) begin
      int target = order_target[t];
      if (p <= t + 4 && hdr_dec[Arb].arbiter) begin
        for (int e = 0; e < 4; e++) begin
          int entry_target = m128(int'(hdr_dec[Arb].target) - 3 + e);
          if (entry_target == m128(target) && hdr_dec[Arb].entry[e].discharge) order_copies[t]++;
        end
      end
      if (p > t + 4 && order_copies[t] == 0) begin
        bit held;
        held = (p == target - StageLeadSlots && view[Arb].stage.discharge) ||
            (p == target - 4 && view[Arb].pick.discharge) ||
            (p == target - 1 && view[Arb].depart.discharge);
        check(!held, $sformatf(
              "order of slot %0d for target %0d left no copy, but the arbiter's table holds it in slot %0d",
              t,
              target,
              p
              ));
      end
      if (p >= target) done.push_back(t);
    end
    foreach (done[i]) begin
      order_target.delete(done[i]);
      order_copies.delete(done[i]);
    end
  endtask

  initial begin : cycle_engine
    forever begin
      @(posedge clk);
      #1;
      cyc++;
      drive_cycle();
      #1;
      check_cycle();
      if (cyc > MaxCycles) begin
        $display("watchdog expired");
        $display("%0d passed, %0d failed", passed, failed + 1);
        $fatal(1, "watchdog");
      end
    end
  end

  // ==========================================================================
  // Sequence helpers
  // ==========================================================================

  // Waits to just after the checks of the given number of cycles
  task automatic step(input int cycles);
    repeat (cycles) @(posedge clk);
    #3;
  endtask

  task automatic wait_slots(input int slots);
    step(4 * slots);
  endtask

  function automatic int arb_slot();
    return model[Arb].local_slot(cyc);
  endfunction

  // Waits until the next cycle is phase 0 of a slot, so that a change made
  // now takes effect from that phase 0
  task automatic to_slot_start();
    while (chassis_phase(cyc + 1) != 0) step(1);
  endtask

  task automatic commit(input int k, input mqv_rt_cfg_t value);
    cfg_pend[k]       = value;
    cfg_pend_valid[k] = 1;
  endtask

  task automatic set_latency(input int k, input int low, input int high);
    fabric_to[k] = 0;
    for (int r = 0; r < NumLinks; r++) begin
      while (dq[k][r].size() != 0) step(1);
    end
    for (int r = 0; r < NumLinks; r++) begin
      lat[k][r] = low + int'($urandom % (high - low + 1));
    end
    fabric_to[k] = 1;
  endtask

  task automatic set_rows_all(input int om_sum);
    pattern_on = 1;
    for (int x = 0; x < NumCores; x++) row_pattern[x] = 8'hFF;
    for (int k = 0; k < NumDuts; k++) begin
      wmode[k] = 0;
      for (int j = 0; j < NumCores; j++) wsum_set[k][j] = om_sum;
    end
  endtask

  // Only diagonal s full: core x overloads OM (x + s) alone
  task automatic set_rows_diagonal(input int s);
    pattern_on = 1;
    for (int x = 0; x < NumCores; x++) row_pattern[x] = 8'(1) << m8(x + s);
    for (int j = 0; j < NumCores; j++) begin
      wsum_set[Arb][j] = (j == m8(ArbCore + s)) ? 5000 : 0;
      wsum_set[Fol][j] = (j == m8(FolCore + s)) ? 5000 : 0;
    end
    wmode[Arb] = 0;
    wmode[Fol] = 0;
  endtask

  // Orders seen in the arbiter's headers, made in slots from..to
  function automatic int orders_between(input int from, input int to, input int shift);
    int total = 0;
    foreach (dut_orders[t]) begin
      if (t >= from && t <= to && (shift < 0 || dut_orders[t] == shift)) total++;
    end
    return total;
  endfunction

  // Header injected into a DUT with its last beat in the given cycle
  task automatic inject(input int k, input int link, input longint last, input int src,
                        input mqv_hdr_dec_t dec);
    delivery_t item;
    int        at;
    item.present         = last + HdrLagCycles;
    item.hdr             = '0;
    item.hdr.ctype       = CellIdle;
    item.hdr.src         = core_id_t'(src);
    item.hdr.dst         = core_id_t'(k == Arb ? ArbCore : FolCore);
    item.hdr.dec_entry   = dec.entry;
    item.hdr.dec_target  = dec.target;
    item.hdr.dec_arbiter = dec.arbiter;
    check(item.present > cyc, "injection in the future");
    at = dq[k][link].size();
    for (int i = 0; i < dq[k][link].size(); i++) begin
      check(
          dq[k][link][i].present >= item.present + 4 || dq[k][link][i].present <= item.present - 4,
          "injection keeps link spacing");
      if (at == dq[k][link].size() && dq[k][link][i].present > item.present) at = i;
    end
    dq[k][link].insert(at, item);
  endtask

  // Decision fields with four entries for targets base .. base + 3
  function automatic mqv_hdr_dec_t decision(input int base_target, input logic [3:0] discharge,
                                            input int shift0, input int shift1, input int shift2,
                                            input int shift3);
    mqv_hdr_dec_t value;
    int shifts[4] = '{shift0, shift1, shift2, shift3};
    value.arbiter = 1'b1;
    value.target  = target_t'(m128(base_target + 3));
    for (int e = 0; e < 4; e++) begin
      value.entry[e].discharge = discharge[e];
      value.entry[e].shift     = 3'(shifts[e]);
    end
    return value;
  endfunction

  // ==========================================================================
  // Test cases
  // ==========================================================================

  // Reset release: the follower leaves reset before the first pulse and sees
  // headers in its first cycle; the arbiter leaves reset in the pulse cycle
  task automatic test_reset_start();
    mqv_hdr_dec_t dec;
    while (cyc + 1 < FirstSync - 8) step(1);
    reset_hold[Fol] = 0;
    dec = decision(20, 4'b1111, 1, 2, 3, 4);
    for (int r = 0; r < NumLinks; r++) inject(Fol, r, cyc + 1 - HdrLagCycles, 5, dec);
    while (cyc + 1 < FirstSync) step(1);
    reset_hold[Arb] = 0;

    // Last beat just before the pulse is ignored, in the pulse cycle is taken
    inject(Fol, 2, FirstSync - 1, 5, decision(30, 4'b0110, 0, 5, 6, 0));
    inject(Fol, 3, FirstSync, 5, decision(40, 4'b1001, 7, 0, 0, 1));
    inject(Arb, 4, FirstSync - 1, m8(ArbCore - 4), decision(0, 4'b0000, 0, 0, 0, 0));
    step(12);
    fabric_to[Arb] = 1;
    fabric_to[Fol] = 1;
  endtask

  // Every row full from reset: nothing is ordered before slot L + 4
  task automatic test_quiet_after_reset();
    set_rows_all(3000);
    wait_slots(120);
    check(first_order_slot == ResetLead + 4, $sformatf(
          "first order after reset in slot %0d, expected %0d", first_order_slot, ResetLead + 4));
  endtask

  task automatic test_random(input int slots);
    pattern_on  = 0;
    row_density = 90;
    wmode[Arb]  = 1;
    wmode[Fol]  = 1;
    for (int n = 0; n < slots / 25; n++) begin
      mqv_rt_cfg_t value = cfg[Arb];
      value.arb_spacing = 6'($urandom % 12);
      value.arb_row_age = 8'(3 + $urandom % 40);
      value.tx_enable   = (($urandom % 5) == 0) ? ~(8'h01 << ($urandom % 8)) : 8'hFF;
      value.load_on     = 14'(4 + $urandom % 30);
      value.load_off    = 14'($urandom % (value.load_on + 6));
      commit(Arb, value);
      value = cfg[Fol];
      value.load_on = 14'(4 + $urandom % 30);
      value.load_off = 14'($urandom % (value.load_on + 6));
      commit(Fol, value);
      row_density = 80 + int'($urandom % 20);
      for (int j = 0; j < NumCores; j++) begin
        if (($urandom % 4) == 0) begin
          wmode[Arb] = 0;
          wsum_set[Arb][j] = ($urandom % 3 == 0) ? 0 : 3000;
        end
      end
      to_slot_start();
      up_set[Arb] = 8'hFF;
      mute[Arb]   = '0;
      if (($urandom % 3) == 0) up_set[Arb][1+$urandom%7] = 1'b0;
      if (($urandom % 3) == 0) mute[Arb][1+$urandom%7] = 1'b1;
      wait_slots(25);
    end
    up_set[Arb] = 8'hFF;
    mute[Arb]   = '0;
  endtask

  task automatic test_every_shift();
    for (int s = 0; s < 8; s++) begin
      int from;
      set_rows_diagonal(s);
      wait_slots(15);
      from = arb_slot();
      wait_slots(35);
      check(orders_between(from, arb_slot() - 2, s) > 0, $sformatf("shift %0d ordered", s));
      check(orders_between(from, arb_slot() - 2, -1) == orders_between(from, arb_slot() - 2, s),
            $sformatf("only shift %0d ordered", s));
    end
  endtask

  task automatic test_fairness();
    int from;
    int low = 1 << 30;
    int high = 0;
    mqv_rt_cfg_t value = cfg[Arb];
    value.arb_spacing = 6'd0;
    commit(Arb, value);
    set_rows_all(3000);
    wait_slots(50);
    from = arb_slot();
    wait_slots(400);
    for (int s = 0; s < 8; s++) begin
      int n = orders_between(from, from + 399, s);
      if (n < low) low = n;
      if (n > high) high = n;
    end
    // With every shift full the first-copy rule allows one order in two
    check(high - low <= 1 && low >= 24, $sformatf("round robin fair: %0d to %0d orders", low, high
          ));
    check(orders_between(from, from + 399, -1) >= 195, "one of two slots ordered when all full");
  endtask

  task automatic test_spacing();
    int from;
    int last[8];
    bit ok = 1;
    mqv_rt_cfg_t value = cfg[Arb];
    value.arb_spacing = 6'd20;
    commit(Arb, value);
    set_rows_all(3000);
    wait_slots(30);
    from = arb_slot();
    wait_slots(200);
    for (int s = 0; s < 8; s++) last[s] = -1000;
    foreach (dut_orders[t]) begin
      if (t >= from && t <= from + 199) begin
        if (t - last[dut_orders[t]] <= 20) ok = 0;
        last[dut_orders[t]] = t;
      end
    end
    check(ok, "one shift at most once in 21 targets");
    check(orders_between(from, from + 199, -1) >= 60, "spacing still orders");
    value.arb_spacing = 6'd2;
    commit(Arb, value);
  endtask

  task automatic test_row_age_and_link_down();
    int from;
    mqv_rt_cfg_t value = cfg[Arb];
    value.arb_row_age = 8'd6;
    commit(Arb, value);
    set_rows_all(3000);
    wait_slots(20);
    check(orders_between(arb_slot() - 12, arb_slot() - 2, -1) > 0, "orders before the mute");

    // Cells of core a - 2 lost: its row reads zero after ROW_AGE slots
    to_slot_start();
    mute[Arb][2] = 1'b1;
    wait_slots(50);
    from = arb_slot();
    wait_slots(20);
    check(orders_between(from, arb_slot() - 2, -1) == 0, "an aged row stops every shift");
    to_slot_start();
    mute[Arb][2] = 1'b0;
    wait_slots(50);
    check(orders_between(arb_slot() - 10, arb_slot() - 2, -1) > 0, "orders after the row returns");

    // A static-path link down reads zero from the next slot
    to_slot_start();
    up_set[Arb][5] = 1'b0;
    wait_slots(2);
    from = arb_slot();
    wait_slots(16);
    check(orders_between(from, arb_slot() - 2, -1) == 0, "a link down stops every shift");
    to_slot_start();
    up_set[Arb][5] = 1'b1;
    wait_slots(20);
    check(orders_between(arb_slot() - 10, arb_slot() - 2, -1) > 0, "orders after the link is up");
    value.arb_row_age = 8'd16;
    commit(Arb, value);
  endtask

  // Lead changes under discharge traffic; with the long follower latencies
  // a lead of 16 makes late copies that the window rule ignores
  task automatic test_lead_change(input int new_lead, input int max_lat);
    int start;
    int quiet;
    int old_lead = int'(cfg[Arb].arb_lead);
    mqv_rt_cfg_t value = cfg[Arb];
    set_rows_all(3000);
    value.arb_lead    = 7'(new_lead);
    value.arb_max_lat = 6'(max_lat);
    to_slot_start();
    start = arb_slot() + 1;
    commit(Arb, value);
    quiet = ((new_lead > old_lead) ? new_lead : old_lead) + 4;
    wait_slots(quiet + 30);
    check(int'(cfg[Arb].arb_lead) == new_lead, "lead committed");
    check(orders_between(start, start + quiet - 1, -1) == 0, $sformatf(
          "quiet for %0d slots after a lead change", quiet));
    check(orders_between(start + quiet, arb_slot() - 2, -1) > 0, "orders after the lead change");
  endtask

  task automatic test_strap();
    int start;
    int lead = int'(cfg[Arb].arb_lead);
    set_rows_all(3000);
    to_slot_start();
    en_set[Arb] = 0;
    start = arb_slot() + 1;
    wait_slots(25);
    check(orders_between(start, arb_slot() - 2, -1) == 0, "no orders while not strapped");
    to_slot_start();
    en_set[Arb] = 1;
    start = arb_slot() + 1;
    wait_slots(lead + 30);
    check(orders_between(start, start + lead + 3, -1) == 0, "quiet after the strap returns");
    check(orders_between(start + lead + 4, arb_slot() - 2, -1) > 0, "orders after the strap");
  endtask

  // Waits until the next cycle is the given phase of the given arbiter slot
  task automatic to_arb_cycle(input int slot, input int phase);
    while (4 * model[Arb].local_slot(cyc + 1) + chassis_phase(cyc + 1) < 4 * slot + phase) step(1);
    check(model[Arb].local_slot(cyc + 1) == slot && chassis_phase(cyc + 1) == phase, $sformatf(
          "strap change for slot %0d phase %0d is late", slot, phase));
  endtask

  // With every shift full the engine makes its first order after a rise of
  // the strap in slot q = r + L + 4, r being the first slot whose phase 0
  // sees the strap high. The strap falls in each phase of slot q and of slot
  // q + 1, for three leads, and rises again one to 90 slots later.
  task automatic test_strap_fall();
    int          leads      [3] = '{16, 64, 40};
    int          orders     [$];
    int          places     [$];
    int          lead;
    int          settle;
    int          rise_slot;
    int          rise_phase;
    int          first_high;
    int          order;
    int          low;
    bit          made;
    mqv_rt_cfg_t value;
    lead = int'(cfg[Arb].arb_lead);
    low  = 1;
    set_rows_all(3000);
    foreach (leads[n]) begin
      to_slot_start();
      en_set[Arb] = 0;
      value = cfg[Arb];
      value.arb_lead    = 7'(leads[n]);
      value.arb_max_lat = 6'd3;
      value.arb_spacing = 6'd2;
      value.arb_row_age = 8'd16;
      value.tx_enable   = 8'hFF;
      commit(Arb, value);
      settle = arb_slot() + 2 + ((leads[n] > lead) ? leads[n] : lead) + 4;
      lead   = leads[n];
      for (int place = 0; place < 8; place++) begin
        rise_slot  = (arb_slot() + 1 + low > settle) ? arb_slot() + 1 + low : settle;
        rise_phase = (place + n) % 4;
        to_arb_cycle(rise_slot, rise_phase);
        en_set[Arb] = 1;
        first_high  = (rise_phase == 0) ? rise_slot : rise_slot + 1;
        order       = first_high + lead + 4;
        to_arb_cycle(order + place / 4, place % 4);
        en_set[Arb] = 0;
        orders.push_back(order);
        places.push_back(place);
        low = (n == 1 && place == 7) ? 90 : 1 + (place + n) % 3;
      end
    end
    to_arb_cycle(arb_slot() + 1 + low, 2);
    en_set[Arb] = 1;
    wait_slots(lead + 70);
    foreach (orders[i]) begin
      made = model[Arb].ordered_in.exists(orders[i]) && model[Arb].ordered_in[orders[i]];
      check(made == (places[i] != 0), $sformatf(
            "strap low from phase %0d of slot %0d: order in slot %0d is %0d",
            places[i] % 4,
            orders[i] + places[i] / 4,
            orders[i],
            made
            ));
    end
  endtask

  // Crafted copies into the follower with the fabric to it stopped
  task automatic test_follower_window();
    longint last;
    int     q;
    int     u;
    int     before_reject = model[Fol].count("window_reject");
    int     before_late = model[Fol].count("late_write");
    int     before_kept = model[Fol].count("conflict_kept");
    int     before_eight = model[Fol].count("eight_headers");
    fabric_to[Fol] = 0;
    for (int r = 0; r < NumLinks; r++) begin
      while (dq[Fol][r].size() != 0) step(1);
    end
    for (int round = 0; round < 3; round++) begin
      to_slot_start();
      last = cyc + 9 + round;
      q    = model[Fol].local_slot(last);
      u    = q + 2;
      // Window edges: 62 to 64 taken, 65 and beyond, 0 and behind ignored
      inject(Fol, 0, last, 1, decision(u + 62, 4'b1111, 1, 2, 3, 4));
      inject(Fol, 1, last, 2, decision(u + 126, 4'b1111, 5, 6, 7, 0));
      // 3 to 5 late, 6 in time
      inject(Fol, 2, last, 3, decision(u + 3, 4'b1111, 1, 1, 1, 1));
      // Disagreeing copies: the lower link wins
      inject(Fol, 3, last, 4, decision(u + 20, 4'b1111, 5, 5, 5, 5));
      inject(Fol, 5, last, 5, decision(u + 20, 4'b1111, 6, 6, 6, 6));
      // A static entry does not clear a held discharge
      inject(Fol, 4, last, 6, decision(u + 21, 4'b0000, 0, 0, 0, 0));
      inject(Fol, 6, last, 7, decision(u + 30, 4'b0101, 2, 4, 2, 4));
      // No arbiter flag, nothing taken
      begin
        mqv_hdr_dec_t plain = decision(u + 34, 4'b1111, 2, 2, 2, 2);
        plain.arbiter = 1'b0;
        inject(Fol, 1, last + 4, 2, plain);
      end
      inject(Fol, 7, last, 0, decision(u + 40, 4'b1010, 0, 3, 0, 7));
      // A later copy with another shift changes nothing
      inject(Fol, 0, last + 4, 1, decision(u + 21, 4'b1111, 7, 7, 7, 7));
      wait_slots(70);
    end
    check(model[Fol].count("window_reject") - before_reject >= 9, "window rule rejects");
    check(model[Fol].count("late_write") - before_late >= 9, "late entries written");
    check(model[Fol].count("conflict_kept") - before_kept >= 6, "held discharges kept");
    check(model[Fol].count("eight_headers") - before_eight >= 3, "eight headers in one slot");
    // Nothing more is injected: the entries of 128 slots ago must read static
    wait_slots(140);
    check(view[Fol] == '0, "table cleared after use");
  endtask

  // Netting: held discharges toward one OM move both thresholds by 8 each
  task automatic test_netting();
    longint      last;
    int          u;
    int          om;
    mqv_rt_cfg_t value = cfg[Fol];
    value.load_on  = 14'd12;
    value.load_off = 14'd5;
    commit(Fol, value);
    wait_slots(2);
    for (int j = 0; j < NumCores; j++) wdelta[Fol][j] = -100;
    wmode[Fol] = 2;
    for (int round = 0; round < 4; round++) begin
      int s = (round * 3 + 1) % 8;
      om = m8(FolCore + s);
      to_slot_start();
      last = cyc + 9;
      u    = model[Fol].local_slot(last) + 2;
      inject(Fol, 1, last, 1, decision(u + 40, 4'b1101, s, 0, s, s));
      inject(Fol, 2, last, 1, decision(u + 50, 4'b1011, s, s, 0, s));
      wait_slots(4);
      // Up through ON, hold, down through OFF, with the held count netted
      for (int j = 0; j < NumCores; j++) wdelta[Fol][j] = -100;
      for (int delta = -2; delta <= 1; delta++) begin
        wdelta[Fol][om] = delta;
        wait_slots(2);
      end
      for (int delta = 0; delta >= -9; delta--) begin
        wdelta[Fol][om] = delta;
        wait_slots(2);
      end
      wait_slots(60);
    end
    check(model[Fol].count("netted_at_on") > 0 && model[Fol].count("netted_below_on"
          ) > 0 && model[Fol].count("netted_at_off") > 0 && model[Fol].count("netted_below_off"
          ) > 0, "thresholds hit with held discharges");
    wmode[Fol] = 1;
    fabric_to[Fol] = 1;
  endtask

  task automatic test_balance();
    balance_random = 1;
    test_random(100);
    balance_random = 0;
  endtask

  // Reset one core mid-slot under traffic; headers in the first cycle after
  // release are ignored because the core waits for the next pulse
  task automatic test_reset_mid_run(input int k);
    int phase_at = int'($urandom % 4);
    test_random(50);
    while (chassis_phase(cyc + 1) != phase_at) step(1);
    fabric_to[k]  = 0;
    reset_hold[k] = 1;
    step(7);
    reset_hold[k] = 0;
    for (int r = 0; r < NumLinks; r++) begin
      inject(k, r, cyc + 1 - HdrLagCycles, m8((k == Arb ? ArbCore : FolCore) - r), decision(
             m128(chassis_slot(cyc) + 30), 4'b1111, r, r, r, r));
    end
    step(12);
    fabric_to[k] = 1;
    test_random(300);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    void'($urandom(32'd11));
    sync_pulse       = 1'b0;
    balance_random   = 0;
    row_density      = 90;
    pattern_on       = 0;
    first_order_slot = -1;
    restart_on       = 0;
    for (int k = 0; k < NumDuts; k++) begin
      model[k]          = new((k == Arb) ? ArbCore : FolCore);
      reset_hold[k]     = 1;
      rst_n[k]          = 1'b0;
      en_set[k]         = (k == Arb);
      arbiter_en[k]     = 1'b0;
      up_set[k]         = 8'hFF;
      rx_up[k]          = 8'hFF;
      mute[k]           = '0;
      fabric_to[k]      = 0;
      cfg[k]            = MqvRtCfgReset;
      cfg_pend_valid[k] = 0;
      rx_hdr_valid[k]   = '0;
      rx_hdr[k]         = '0;
      wmode[k]          = 1;
      order_seen[k]     = 0;
      peer_restart[k]   = '0;
      restart_busy[k]   = 1'b0;
      busy_left[k]      = 0;
      for (int j = 0; j < NumCores; j++) begin
        wsum_set[k][j] = 0;
        wdelta[k][j]   = 0;
      end
      for (int v = 0; v < NumVoqs; v++) begin
        waiting[k][v] = '0;
        balance[k][v] = '1;
      end
      for (int r = 0; r < NumLinks; r++) lat[k][r] = 8 + int'($urandom % (4 * ResetMaxLat - 8));
    end
    // Equal latencies into the follower, so a discharge toward it lands eight
    // headers in one slot
    for (int r = 0; r < NumLinks; r++) lat[Fol][r] = 61;

    test_reset_start();
    test_quiet_after_reset();
    test_random(600);
    set_latency(Fol, 8, 4 * ResetMaxLat);
    test_every_shift();
    test_fairness();
    test_spacing();
    test_row_age_and_link_down();
    test_lead_change(16, 3);
    test_random(200);
    set_latency(Fol, 4, 12);
    test_random(150);
    test_lead_change(40, 20);
    test_strap();
    test_strap_fall();
    test_follower_window();
    test_netting();
    test_balance();
    test_reset_mid_run(Arb);
    test_reset_mid_run(Fol);

    // Peer restarts clear rows, and RESTART runs hold the engine
    restart_on = 1;
    test_random(600);
    restart_on = 0;
    test_random(100);

    // Every rule was exercised
    for (int s = 0; s < 8; s++) begin
      check(model[Arb].count($sformatf("order_shift%0d", s)) > 20, $sformatf(
            "orders of shift %0d", s));
    end
    check(model[Arb].count("quiet_suppressed") > 100, "quiet periods suppressed full shifts");
    check(model[Arb].count("spacing_blocked") > 50, "spacing blocked shifts");
    check(model[Arb].count("three_blocked") > 50, "three in a row blocked");
    check(model[Arb].count("link_disabled_blocked") > 10, "disabled TX links blocked orders");
    check(model[Arb].count("first_copy_blocked") > 10,
          "orders blocked by a discharge slot at t + 2");
    check(model[Arb].count("restart_hold") >= 2 * (RestartHoldSlots - 1) && model[Fol].count(
          "restart_hold") >= 2 * (RestartHoldSlots - 1), "static picks held after a restart");
    check(model[Arb].count("row_aged") > 10, "rows aged out");
    check(model[Arb].count("row_cleared") > 50, "rows cleared by peer restarts");
    check(model[Arb].count("restart_blocked") > 10, "RESTART runs blocked orders");
    check(model[Arb].count("row_link_down") > 10, "rows read zero on a link down");
    check(model[Arb].count("row_other_source") > 10, "non-static copies left out of the matrix");
    check(model[Fol].count("late_slot") > 0, "late discharges classified");
    check(model[Fol].count("discharge_slot") > 50, "discharge slots at the follower");
    check(model[Fol].count("eight_headers") > 3, "eight headers in one slot");
    check(model[Arb].count("older_decision_resent") > 0, "decisions resent after a lead change");
    check(model[Fol].count("presync_ignored") > 8 && model[Arb].count("presync_ignored") > 8,
          "headers before the sync pulse ignored");
    check(model[Arb].count("hysteresis_hold") > 0 && model[Fol].count("hysteresis_hold") > 0,
          "row hysteresis held");
    check(model[Arb].count("netted") > 0 && model[Fol].count("netted") > 0,
          "held discharges netted");
    for (int k = 0; k < NumDuts; k++) begin
      foreach (model[k].cov[name]) $display("  dut %0d %-20s %0d", k, name, model[k].cov[name]);
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "arbiter test failed");
    end
    $finish;
  end

endmodule
