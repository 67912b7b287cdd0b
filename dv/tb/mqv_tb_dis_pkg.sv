// ============================================================================
// mqv_tb_dis_pkg.sv : discharge state shared by fabric, checker and tests
// ============================================================================

package mqv_tb_dis_pkg;

  import mqv_pkg::*;
  import mqv_tb_pkg::*;
  import mqv_dis_model_pkg::mqv_dis_model;

  // ==========================================================================
  // Figures
  // ==========================================================================

  // verilog_format: off
  localparam int FeTableSlots  = 128;
  localparam int FeWindowSlots = 64;
  localparam int ShiftRing     = 256;
  localparam int StaticRoute   = -1;
  localparam int MixedRoute    = -2;
  localparam int UnknownRoute  = -3;

  localparam logic [11:0] RegLoadRow    = 12'h018;
  localparam logic [11:0] RegArbLead    = 12'h090;
  localparam logic [11:0] RegArbMaxLat  = 12'h094;
  localparam logic [11:0] RegArbSpacing = 12'h098;
  localparam logic [11:0] RegArbRowAge  = 12'h09C;
  localparam logic [11:0] RegLoadThresh = 12'h0A0;
  localparam logic [11:0] RegDisSlots   = 12'h120;
  localparam logic [11:0] RegDisLate    = 12'h128;
  localparam logic [11:0] RegArbOrders  = 12'h130;
  localparam logic [11:0] RegIdleFill   = 12'h140;
  // verilog_format: on

  // ==========================================================================
  // Fabric elements
  // ==========================================================================

  // Core strapped with arbiter_en_i
  int arb_core = 0;

  // Decision table of FE(r), shift or StaticRoute, by seven-bit target
  int fe_table[NumLinks][FeTableSlots];

  // Route FE(r) applied to the cells sent in a slot, by testbench slot
  int fe_route[NumLinks][ShiftRing];
  int fe_route_tag[NumLinks][ShiftRing];

  // Cells of input i on FE(r) sent in TX slots [from, to) are dropped
  int fe_txdrop_from[NumLinks][NumCores];
  int fe_txdrop_to[NumLinks][NumCores];

  // DATA cells kept from the resequencer, [source][destination]
  longint fe_src_hit[NumCores][NumCores];
  longint fe_src_maybe[NumCores][NumCores];

  function automatic int fe_route_of(int link, int slot);
    int index;
    if (slot < 0) return StaticRoute;
    index = slot % ShiftRing;
    return (fe_route_tag[link][index] == slot) ? fe_route[link][index] : StaticRoute;
  endfunction

  // First slot at or after from that FE(0) holds as a discharge, or -1
  function automatic int fe_next_discharge(int from, int now, output int shift);
    shift = StaticRoute;
    for (int ahead = 0; ahead <= FeWindowSlots; ahead++) begin
      if (now + ahead >= from && fe_table[0][(now+ahead)%FeTableSlots] != StaticRoute) begin
        shift = fe_table[0][(now+ahead)%FeTableSlots];
        return now + ahead;
      end
    end
    return -1;
  endfunction

  // ==========================================================================
  // What the shift checker saw, by testbench slot
  // ==========================================================================

  bit        [ 7:0] obs_row           [NumCores][int];
  int               obs_route         [NumCores][int];
  logic      [23:0] obs_dec           [int];
  int               release_slot      [NumCores];
  int               sync_slot         [NumCores];
  bit               rtl_built;

  longint           shift_slots;
  longint           shift_fe_disagree;
  longint           shift_bad_dst;
  longint           shift_fe_dis_slots;
  longint           shift_fe_dis_by   [NumCores];
  int               fe_dis_list       [$];

  // TX links that sent DATA or IDLE (15:8) and that sent any cell (7:0),
  // from the first SLEEP cell seen on any link
  bit        [15:0] obs_links         [NumCores][int];
  int               obs_sleep_from;

  // ==========================================================================
  // Read budget seen at the dispatcher probes, by core
  // ==========================================================================

  typedef struct {
    longint cycle;
    int     group;
    int     stage_cycle;
  } bud_refusal_t;

  // Deferred groups by pick slot, refusals and staging handshakes by
  // discharge slot
  bit           [ 7:0] bud_defer        [NumCores][int];
  bud_refusal_t        bud_refusal      [NumCores][int];
  int                  bud_staged       [NumCores][int];
  longint              bud_select_off;
  longint              bud_index_bad;
  longint              bud_target_bad;
  longint              bud_refuse_twice;
  int                  bud_shown;

  // ==========================================================================
  // LOAD_THRESH of every core, followed on its APB port
  // ==========================================================================

  typedef struct {
    int slot;
    int on_count;
    int off_count;
  } load_at_t;

  localparam logic [31:0] LoadThreshReset = 32'h0004_0008;

  logic      [31:0] load_shadow       [NumCores];
  logic      [31:0] load_active       [NumCores];
  int               commit_slot       [NumCores];
  load_at_t         load_changes      [NumCores][$];

  // ==========================================================================
  // Configuration images for the model
  // ==========================================================================

  typedef struct {
    int slot;
    int lead;
  } lead_at_t;

  bit               expect_built;
  int               cfg_lead;
  int               cfg_spacing;
  int               cfg_row_age;
  int               cfg_load_on;
  int               cfg_load_off;
  lead_at_t         cfg_lead_changes  [$];
  bit               need_sleep_hold;

  // ==========================================================================
  // Results of the last model run
  // ==========================================================================

  bit               mdl_built;
  longint           mdl_bud_deferred;
  longint           mdl_bud_idle;
  longint           mdl_bud_refused;
  longint           mdl_bud_unmade;
  longint           mdl_bud_dry;
  longint           mdl_bud_bad;
  longint           mdl_dis_slots     [NumCores];
  longint           mdl_dis_late      [NumCores];
  longint           mdl_idle_fill     [NumCores][NumLinks];
  longint           mdl_stage_drop    [NumCores][NumLinks];
  longint           mdl_arb_orders;
  longint           mdl_full          [NumCores];
  longint           mdl_anomalies;
  longint           mdl_asleep_due;
  longint           mdl_asleep_holds;
  real              mdl_share;
  longint           cmp_row_bad;
  longint           cmp_route_bad;
  longint           cmp_dec_bad;
  longint           cmp_slots;
  int               cmp_shown;

  function automatic void dis_defaults();
    for (int r = 0; r < NumLinks; r++) begin
      for (int k = 0; k < FeTableSlots; k++) fe_table[r][k] = StaticRoute;
      for (int k = 0; k < ShiftRing; k++) fe_route_tag[r][k] = -1;
      for (int i = 0; i < NumCores; i++) begin
        fe_txdrop_from[r][i] = -1;
        fe_txdrop_to[r][i]   = -1;
      end
    end
    for (int s = 0; s < NumCores; s++) begin
      release_slot[s]       = 0;
      sync_slot[s]          = 0;
      shift_fe_dis_by[s]    = 0;
      for (int d = 0; d < NumCores; d++) begin
        fe_src_hit[s][d]   = 0;
        fe_src_maybe[s][d] = 0;
      end
    end
    rtl_built          = 0;
    expect_built       = 0;
    shift_slots        = 0;
    shift_fe_disagree  = 0;
    shift_bad_dst      = 0;
    shift_fe_dis_slots = 0;
    fe_dis_list.delete();
    obs_sleep_from     = 32'h7fff_ffff;
    for (int c = 0; c < NumCores; c++) obs_links[c].delete();
    cfg_lead           = 64;
    cfg_spacing        = 2;
    cfg_row_age        = 16;
    cfg_load_on        = 8;
    cfg_load_off       = 4;
    cfg_lead_changes.delete();
    need_sleep_hold    = 0;
    for (int c = 0; c < NumCores; c++) begin
      bud_defer[c].delete();
      bud_refusal[c].delete();
      bud_staged[c].delete();
      load_shadow[c] = LoadThreshReset;
      load_active[c] = LoadThreshReset;
      commit_slot[c] = -1;
      load_changes[c].delete();
    end
    bud_select_off   = 0;
    bud_index_bad    = 0;
    bud_target_bad   = 0;
    bud_refuse_twice = 0;
    bud_shown        = 0;
  endfunction

  function automatic void bud_show(string what);
    if (bud_shown < 10) $display("  read budget probe: %s", what);
    bud_shown++;
  endfunction

  // Discharge slot of a seven-bit target seen in slot, which lies 3 to 6
  // slots ahead for every staging request and refusal
  function automatic int bud_target_slot(int slot, int target);
    int ahead;
    ahead = ((target - slot) % FeTableSlots + FeTableSlots) % FeTableSlots;
    if (ahead < 3 || ahead > 6) bud_target_bad++;
    return slot + ahead;
  endfunction

  // Phase 2 of a pick slot, with the groups that the budget deferred
  function automatic void bud_note_select(int core, longint cycle, bit [7:0] deferred);
    int slot;
    slot = int'(cycle / CyclesPerSlot);
    if (cycle % CyclesPerSlot != 2) begin
      bud_select_off++;
      bud_show($sformatf("core %0d cycle %0d: pick select in phase %0d", core, cycle,
                         cycle % CyclesPerSlot));
    end
    if (deferred != '0) bud_defer[core][slot] = deferred;
  endfunction

  // A staging pick refused in cycle. Staging cycle 0 is phase 2 of T - 6.
  function automatic void bud_note_refusal(int core, int group, longint cycle, int target,
                                           int cycles_left);
    bud_refusal_t refusal;
    int           slot;
    int           from_phase;
    slot       = bud_target_slot(int'(cycle / CyclesPerSlot), target);
    from_phase = int'(cycle - (longint'(slot - 6) * CyclesPerSlot + 2));
    refusal.cycle       = cycle;
    refusal.group       = group;
    refusal.stage_cycle = 8 - cycles_left;
    if (refusal.stage_cycle != from_phase) begin
      bud_index_bad++;
      bud_show($sformatf("core %0d group %0d cycle %0d: refusal in staging cycle %0d by the counter, %0d by the slot phase of discharge slot %0d",
                         core, group, cycle, refusal.stage_cycle, from_phase, slot));
    end
    if (bud_refusal[core].exists(slot)) bud_refuse_twice++;
    else bud_refusal[core][slot] = refusal;
  endfunction

  // A staging request handshaken in cycle
  function automatic void bud_note_staged(int core, longint cycle, int target);
    int slot;
    slot = bud_target_slot(int'(cycle / CyclesPerSlot), target);
    if (bud_staged[core].exists(slot)) bud_staged[core][slot]++;
    else bud_staged[core][slot] = 1;
  endfunction

  // LOAD_THRESH value that a core applies from slot
  function automatic load_at_t load_at(int slot, logic [31:0] value);
    return '{slot: slot, on_count: int'(value[13:0]), off_count: int'(value[29:16])};
  endfunction

  // One cycle of the APB port of a core. A commit copies the shadow at the
  // edge that ends phase 0 of its slot, ahead of a write in that cycle
  // (interface sections 9.1 and 9.3). The at-slot mode counts slots from the
  // core's first sync pulse in slot sync_base.
  function automatic void dis_note_apb(int core, longint cycle, bit in_reset, bit write,
                                       logic [11:0] addr, logic [31:0] data, int sync_base);
    int slot;
    slot = int'(cycle / CyclesPerSlot);
    if (in_reset) begin
      load_shadow[core] = LoadThreshReset;
      commit_slot[core] = -1;
      if (load_active[core] != LoadThreshReset)
        load_changes[core].push_back(load_at(slot, LoadThreshReset));
      load_active[core] = LoadThreshReset;
      return;
    end
    if (cycle % CyclesPerSlot == 0 && commit_slot[core] == slot) begin
      if (load_shadow[core] != load_active[core])
        load_changes[core].push_back(load_at(slot, load_shadow[core]));
      load_active[core] = load_shadow[core];
      commit_slot[core] = -1;
    end
    if (!write) return;
    if (addr == RegLoadThresh) load_shadow[core] = data;
    if (addr == RegCommit)
      commit_slot[core] = data[16] ? slot + int'(16'(data[15:0] - 16'(slot - sync_base))) :
          slot + 1;
  endfunction

  // Deferred group-slots and refused stagings with their staging slot in
  // [first, end)
  function automatic void bud_counts(int first, int end_slot, output longint deferred,
                                     output longint refused);
    deferred = 0;
    refused  = 0;
    for (int c = 0; c < NumCores; c++) begin
      foreach (bud_defer[c][slot])
      if (slot >= first && slot < end_slot) deferred += $countones(bud_defer[c][slot]);
      foreach (bud_refusal[c][slot])
      if (slot - 6 >= first && slot - 6 < end_slot) refused++;
    end
  endfunction

  // Cells of one core in one slot, from the shift checker. Nothing is kept
  // before the first SLEEP cell, because no link sleeps before it.
  function automatic void dis_note_links(int core, int slot, bit [7:0] sent, bit [7:0] awake,
                                         bit sleep_cell);
    if (sleep_cell && slot < obs_sleep_from) obs_sleep_from = slot;
    if (slot < obs_sleep_from) return;
    obs_links[core][slot] = {awake, sent};
  endfunction

  // ==========================================================================
  // Model hooks of the scoreboard's comparison
  // ==========================================================================

  // Deferrals of slot and the ended stagings of slot + 6, ahead of the step
  // that stages them. The picks of an ended staging are its handshakes.
  function automatic void dis_model_budget(mqv_dis_model m, int slot);
    int target;
    int made;
    if (!m.follow_budget) return;
    target = slot + 6;
    for (int c = 0; c < NumCores; c++) begin
      if (bud_defer[c].exists(slot)) m.defer_groups(c, slot, bud_defer[c][slot]);
      if (!bud_refusal[c].exists(target)) continue;
      made = bud_staged[c].exists(target) ? bud_staged[c][target] : 0;
      m.refuse_stage(c, target, bud_refusal[c][target].group, made,
                     bud_refusal[c][target].stage_cycle);
    end
  endfunction

  // Link activity of slot into the model, ahead of the step that needs it
  function automatic void dis_model_links(mqv_dis_model m, int slot);
    for (int c = 0; c < NumCores; c++)
    if (obs_links[c].exists(slot))
      m.observe_links(c, slot, obs_links[c][slot][7:0], obs_links[c][slot][15:8]);
  endfunction

  // The load monitor and arbiter count as built once any core has sent a
  // row or a decision field; until then the fields are zero and every slot
  // is static (interface section 12), and the model runs without an arbiter.
  function automatic void dis_model_setup(mqv_dis_model m);
    int trace_core;
    int trace_om;
    int trace_from;
    int trace_to;
    mdl_built = rtl_built || expect_built;
    for (int c = 0; c < NumCores; c++) begin
      m.set_tx_enable(c, tx_enable_cfg[c]);
      foreach (tx_enable_changes[c][k])
      m.change_tx_enable(c, tx_enable_changes[c][k].slot, tx_enable_changes[c][k].mask);
    end
    for (int r = 0; r < NumLinks; r++)
    for (int j = 0; j < NumCores; j++)
    m.set_latency(r, j, fe_first_hop_slots * CyclesPerSlot + fe_second_hop[r][j]);
    cmp_row_bad   = 0;
    cmp_route_bad = 0;
    cmp_dec_bad   = 0;
    cmp_slots     = 0;
    cmp_shown     = 0;
    if (!mdl_built) return;
    if ($value$plusargs("trace_core=%d", trace_core)) begin
      if (!$value$plusargs("trace_om=%d", trace_om)) trace_om = 0;
      if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = 0;
      if (!$value$plusargs("trace_to=%d", trace_to)) trace_to = trace_from + 64;
      m.trace_core = trace_core;
      m.trace_om   = trace_om;
      m.trace_from = trace_from;
      m.trace_to   = trace_to;
    end
    m.set_arbiter(arb_core);
    m.set_lead(cfg_lead);
    m.set_spacing(cfg_spacing);
    m.set_row_age(cfg_row_age);
    m.set_load(cfg_load_on, cfg_load_off);
    m.set_quiet_until(sync_slot[arb_core] + cfg_lead + 4);
    for (int c = 0; c < NumCores; c++)
    foreach (load_changes[c][k])
    m.change_load(c, load_changes[c][k].slot, load_changes[c][k].on_count,
                  load_changes[c][k].off_count);
    foreach (cfg_lead_changes[k]) m.change_lead(cfg_lead_changes[k].slot, cfg_lead_changes[k].lead);
  endfunction

  function automatic void show(string what);
    if (cmp_shown < 10) $display("  discharge mismatch %s", what);
    cmp_shown++;
  endfunction

  // Rows, routes and decision fields sent in one slot against the model
  function automatic void dis_model_slot(mqv_dis_model m, int slot);
    logic [23:0] expected;
    if (!mdl_built) return;
    for (int c = 0; c < NumCores; c++) begin
      if (!obs_row[c].exists(slot)) continue;
      cmp_slots++;
      if (obs_row[c][slot] != m.sent_row[c]) begin
        cmp_row_bad++;
        show($sformatf("core %0d slot %0d: row %02h, model %02h", c, slot, obs_row[c][slot],
                       m.sent_row[c]));
      end
      if (obs_route[c][slot] != m.sent_shift[c] && obs_route[c][slot] != UnknownRoute) begin
        cmp_route_bad++;
        show($sformatf("core %0d slot %0d: shift %0d, model %0d (-1 static)", c, slot,
                       obs_route[c][slot], m.sent_shift[c]));
      end
    end
    if (obs_dec.exists(slot)) begin
      expected = {m.sent_entries, m.sent_target, 1'b1};
      if (obs_dec[slot] != expected) begin
        cmp_dec_bad++;
        show($sformatf("arbiter slot %0d: decision fields %06h, model %06h", slot, obs_dec[slot],
                       expected));
      end
    end
  endfunction

  function automatic void dis_model_done(mqv_dis_model m);
    for (int c = 0; c < NumCores; c++) begin
      mdl_dis_slots[c] = m.dis_slots[c];
      mdl_dis_late[c]  = m.dis_late[c];
      for (int l = 0; l < NumLinks; l++) begin
        mdl_idle_fill[c][l]  = m.idle_fill[c][l];
        mdl_stage_drop[c][l] = m.stage_drop[c][l];
      end
    end
    mdl_arb_orders = m.arb_orders;
    for (int c = 0; c < NumCores; c++) mdl_full[c] = m.full_discharges[c];
    mdl_anomalies    = m.contradictions;
    mdl_asleep_due   = m.asleep_due;
    mdl_asleep_holds = m.asleep_holds;
    mdl_share      = m.discharge_share();
    mdl_bud_deferred = m.defer_count;
    mdl_bud_idle     = m.defer_idle;
    mdl_bud_refused  = m.refuse_count;
    mdl_bud_unmade   = m.refuse_unmade;
    mdl_bud_dry      = m.refuse_dry;
    mdl_bud_bad      = m.refuse_bad;
  endfunction

  // Printed and checked after the departure comparison
  function automatic void dis_model_report(bit must_match);
    $display(
        "  discharge: %s, model %0d orders, %0d discharge slots at core 0, %0d late, same-shift check %0d slots, %0d fabric discharge slots",
        mdl_built ? "compared with the arbiter on" : "rows and decisions zero, compared as static",
        mdl_arb_orders, mdl_dis_slots[0], mdl_dis_late[0], shift_slots, shift_fe_dis_slots);
    if (mdl_bud_deferred + mdl_bud_idle + mdl_bud_refused + mdl_bud_dry + bud_select_off +
        bud_index_bad + bud_target_bad + bud_refuse_twice != 0)
      $display("  read budget: %0d deferred group-slots and %0d ended stagings (%0d picks left out) followed, %0d refusals after the group ran out of cells, %0d deferrals of an idle group, %0d stagings unlike the model's, %0d probe readings out of place",
               mdl_bud_deferred, mdl_bud_refused, mdl_bud_unmade, mdl_bud_dry, mdl_bud_idle,
               mdl_bud_bad, bud_select_off + bud_index_bad + bud_target_bad + bud_refuse_twice);
    if (must_match) begin
      check_eq(mdl_bud_idle, 0, "model: groups deferred by the core that would not pick (interface 6.4)");
      check_eq(mdl_bud_bad, 0, "model: stagings ended by the core unlike the model's (interface 6.4)");
      check_eq(bud_select_off + bud_index_bad + bud_target_bad + bud_refuse_twice, 0,
               "read budget probes out of place against the slot phase");
    end
    if (!mdl_built) return;
    $display("  discharge: %0d core-slots compared, %0d rows, %0d routes, %0d decision fields differ",
             cmp_slots, cmp_row_bad, cmp_route_bad, cmp_dec_bad);
    if (obs_sleep_from != 32'h7fff_ffff)
      $display("  discharge: link sleep from slot %0d, %0d engine slots with a full shift held for arbiter links not AWAKE, %0d cells or in-time discharge slots due on a silent link",
               obs_sleep_from, mdl_asleep_holds, mdl_asleep_due);
    if (must_match) begin
      check_eq(cmp_row_bad, 0, "rows sent against the model (interface 12.1)");
      check_eq(cmp_route_bad, 0, "discharge slots against the model (interface 12.4)");
      check_eq(cmp_dec_bad, 0, "arbiter decision fields against the model (interface 12.3)");
      check_eq(mdl_anomalies, 0, "model: staged cells without their discharge slot");
      check_eq(mdl_asleep_due, 0, "cells or in-time discharge slots due on a sleeping link (interface 15.2)");
      if (need_sleep_hold)
        check(mdl_asleep_holds > 0, "model: no full shift held for arbiter links asleep");
    end
  endfunction

endpackage
