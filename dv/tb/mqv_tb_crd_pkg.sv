// ============================================================================
// mqv_tb_crd_pkg.sv : credit streams and conservation checks
// ============================================================================

package mqv_tb_crd_pkg;

  import mqv_pkg::*;
  import mqv_tb_pkg::*;
  import mqv_tb_rep_pkg::rep_init;
  import mqv_tb_rep_pkg::rep_restart;
  import mqv_tb_rep_pkg::RepForever;

  // ==========================================================================
  // Figures of interface section 14
  // ==========================================================================

  // verilog_format: off
  localparam int CountMod       = 128;
  localparam int AheadMax       = 63;
  localparam int FlowsPerPair   = 32;
  localparam int BalanceBits    = 14;
  localparam int LinkUpSlots    = 1;
  localparam int LinkUpArbSlots = 3;
  localparam int SendGraceSlots = 3;
  localparam int QuietSlackSlots = 2;
  // verilog_format: on

  // One grant applied at an IM, for the reference model
  typedef struct {
    int     voq;
    longint cycle;
    int     amount;
  } grant_ev_t;

  // Counts of one pair and flow since the pair's last restart
  typedef struct {
    longint issued;
    longint applied;
    longint picked;
    longint sent;
    longint dropped;
    longint arrived;
    longint lost;
    longint maybe;
  } chain_t;

  // ==========================================================================
  // State
  // ==========================================================================

  // Credits count as built once a credit field or a grant has been seen
  bit        crd_built;
  bit        crd_faults_ok;

  // IM side, [core][VOQ om * 32 + port * 4 + class]
  grant_ev_t grant_log      [NumCores][$];
  grant_ev_t append_log     [NumCores][$];
  longint    im_granted     [NumCores][NumVoqs];
  longint    im_picked      [NumCores][NumVoqs];
  longint    im_sent        [NumCores][NumVoqs];
  longint    im_dropped     [NumCores][NumVoqs];
  longint    im_last_event  [NumCores][NumVoqs];
  longint    im_stale       [NumCores];
  longint    im_applied     [NumCores];
  longint    balance_probe  [NumCores][NumVoqs];
  bit        balance_req    [NumCores];

  // OM side, [core][flow source * 32 + port * 4 + class]
  longint    om_issued      [NumCores][NumVoqs];
  longint    om_lent        [NumCores][NumVoqs];
  longint    om_arrived     [NumCores][NumVoqs];
  longint    om_lost        [NumCores][NumVoqs];
  longint    om_maybe       [NumCores][NumVoqs];
  longint    om_grants      [NumCores];
  longint    om_request     [NumCores][NumVoqs];
  longint    om_req_stale   [NumCores];
  longint    im_appended    [NumCores][NumVoqs];
  longint    req_ahead_max;
  longint    om_last_grant  [NumCores];

  // Pairs [source][OM] left out after a reset of one core alone
  bit        pair_void      [NumCores][NumCores];

  // Pairs [IM core][OM core] from a link outage until both ends have ended
  // their quiet periods. The counts of each VOQ restart from im_base, the
  // picks at the void, and the OM side is marked at its own void.
  bit        pair_open      [NumCores][NumCores];
  bit        pair_im_done   [NumCores][NumCores];
  bit        pair_om_done   [NumCores][NumCores];
  longint    im_base        [NumCores][NumVoqs];
  longint    om_issue_mark  [NumCores][NumVoqs];
  longint    om_req_mark    [NumCores][NumVoqs];
  longint    om_req_base    [NumCores][NumVoqs];
  longint    pair_restarts;

  // Counts at the cut that ends a pair restart, once both ends have voided
  // their state. Picked cells that had not left by then count as dropped,
  // however late the scoreboard finds them.
  longint    cut_picked     [NumCores][NumVoqs];
  longint    cut_sent       [NumCores][NumVoqs];
  longint    cut_dropped    [NumCores][NumVoqs];
  longint    cut_arrived    [NumCores][NumVoqs];
  longint    cut_lost       [NumCores][NumVoqs];
  longint    cut_maybe      [NumCores][NumVoqs];

  // Credit of each VOQ at the TX ports, [IM core][VOQ]: grants heard since
  // the pair's last void less DATA cells sent since then. Cells that a link
  // took before the void still leave up to a slot after it, against the
  // credit left over at the void.
  int        snd_held       [NumCores][NumVoqs];
  longint    snd_credit     [NumCores][NumVoqs];
  longint    snd_old        [NumCores][NumVoqs];
  longint    snd_old_last   [NumCores][NumCores];
  longint    snd_cells;
  longint    snd_old_cells;
  longint    snd_voids;
  longint    crd_quiet_bad;
  longint    crd_now;

  // Quiet periods of each core toward each peer, [core][peer], as the cycle
  // in which they end, and the quiet length of each core in slots. A core
  // ignores the pair's request and grant fields until then.
  longint    quiet_end      [NumCores][NumCores];
  longint    quiet_from     [NumCores][NumCores];
  int        quiet_slots    [NumCores];

  // Allowance A(c) in force, and the largest in force during the run. A
  // decrease of A leaves the grants already made, so a VOQ at rest holds
  // between the two.
  int        crd_allow      [NumCls];
  int        crd_allow_max  [NumCls];
  int        crd_window;

  // Failures by kind, the first few shown
  longint    crd_no_credit;
  longint    crd_over_grant;
  longint    crd_over_arrive;
  longint    crd_balance_bad;
  longint    crd_request_bad;
  longint    crd_samples;
  longint    picks_by_phase [CyclesPerSlot];

  // Counts at the start of a progress window, for the account of a port
  // that received nothing in it
  longint    win_issued     [NumCores][NumVoqs];
  longint    win_request    [NumCores][NumVoqs];
  longint    win_arrived    [NumCores][NumVoqs];
  longint    win_granted    [NumCores][NumVoqs];
  longint    win_sent       [NumCores][NumVoqs];
  longint    win_waiting    [NumCores][NumVoqs];
  longint    win_lent       [NumCores][NumVoqs];
  int        win_slot;

  // Probe trace of one core and OM over a slot range
  int        trc_core;
  int        trc_om;
  int        trc_from;
  int        trc_to;
  string     trc_line       [int];

  // ==========================================================================
  // Indexing
  // ==========================================================================

  function automatic int crd_index(int core, int port, int cls);
    return core * FlowsPerPair + port * NumCls + cls;
  endfunction

  function automatic int crd_void(int src, int om);
    return pair_void[src][om] || pair_open[src][om];
  endfunction

  function automatic bit crd_quiet(int core, int peer, longint cycle);
    return cycle < quiet_end[core][peer];
  endfunction

  // Counts of VOQ v of IM core i and its flow since the pair's last cut
  function automatic chain_t crd_chain(int i, int v);
    chain_t c;
    int     om;
    int     flow;
    om        = v / FlowsPerPair;
    flow      = i * FlowsPerPair + v % FlowsPerPair;
    c.issued  = om_issued[om][flow] - cut_picked[i][v];
    c.applied = im_granted[i][v] - cut_picked[i][v];
    c.picked  = im_picked[i][v] - cut_picked[i][v];
    c.sent    = im_sent[i][v] - cut_sent[i][v];
    c.dropped = im_dropped[i][v] - cut_dropped[i][v];
    if (c.dropped < 0) c.dropped = 0;
    c.arrived = om_arrived[om][flow] - cut_arrived[om][flow];
    c.lost    = om_lost[om][flow] - cut_lost[om][flow];
    c.maybe   = om_maybe[om][flow] - cut_maybe[om][flow];
    return c;
  endfunction

  // ==========================================================================
  // Quiet periods
  // ==========================================================================

  // A period started in slot s runs to the end of slot s + Q and is never
  // shortened by a later start
  function automatic void crd_quiet_start(int core, int peer, longint cycle, int extra_slots = 0);
    longint last;
    last = (cycle / CyclesPerSlot + quiet_slots[core] + extra_slots + 1) * CyclesPerSlot;
    if (cycle >= quiet_end[core][peer]) quiet_from[core][peer] = cycle;
    if (last > quiet_end[core][peer]) quiet_end[core][peer] = last;
    rep_restart(core, peer, cycle, quiet_end[core][peer]);
  endfunction

  // Inside a quiet period by a margin at both ends, where the core's own
  // start and end of the period may differ from the testbench's by a slot
  function automatic bit crd_quiet_inner(int core, int peer, longint cycle);
    return cycle >= quiet_from[core][peer] + QuietSlackSlots * CyclesPerSlot &&
        cycle < quiet_end[core][peer] - QuietSlackSlots * CyclesPerSlot;
  endfunction

  // A link-up period runs one slot longer, three on the arbiter core, as its
  // RESTART cells start that much later. A stale field of the peer can still
  // arrive in that last slot.
  function automatic void crd_quiet_link_up(int core, int peer, longint cycle, bit arbiter);
    crd_send_void(core, peer, cycle);
    crd_quiet_start(core, peer, cycle, arbiter ? LinkUpArbSlots : LinkUpSlots);
  endfunction

  // A core in reset is quiet toward every peer until its first quiet period
  // ends, one Q after its first sync pulse
  function automatic void crd_quiet_reset(int core);
    quiet_slots[core] = 96;
    for (int x = 0; x < NumCores; x++) begin
      quiet_end[core][x]  = 64'h7fff_ffff_ffff_ffff;
      quiet_from[core][x] = 0;
      rep_restart(core, x, crd_now, RepForever);
    end
  endfunction

  function automatic void crd_quiet_synced(int core, longint sync_cycle);
    for (int x = 0; x < NumCores; x++) quiet_end[core][x] = 0;
    for (int x = 0; x < NumCores; x++) crd_quiet_start(core, x, sync_cycle);
  endfunction

  // ==========================================================================
  // Set-up and resets
  // ==========================================================================

  function automatic void crd_clear_core(int core);
    for (int v = 0; v < NumVoqs; v++) begin
      im_granted[core][v]    = 0;
      im_picked[core][v]     = 0;
      im_sent[core][v]       = 0;
      im_dropped[core][v]    = 0;
      im_last_event[core][v] = 0;
      om_issued[core][v]     = 0;
      om_lent[core][v]       = 0;
      om_arrived[core][v]    = 0;
      om_lost[core][v]       = 0;
      om_maybe[core][v]      = 0;
      om_request[core][v]    = 0;
      im_appended[core][v]   = 0;
      im_base[core][v]       = 0;
      om_issue_mark[core][v] = 0;
      om_req_mark[core][v]   = 0;
      om_req_base[core][v]   = 0;
      cut_picked[core][v]    = 0;
      cut_sent[core][v]      = 0;
      cut_dropped[core][v]   = 0;
      cut_arrived[core][v]   = 0;
      cut_lost[core][v]      = 0;
      cut_maybe[core][v]     = 0;
      snd_held[core][v]      = 0;
      snd_credit[core][v]    = 0;
      snd_old[core][v]       = 0;
    end
    for (int x = 0; x < NumCores; x++) begin
      pair_open[core][x]    = 0;
      pair_open[x][core]    = 0;
      snd_old_last[core][x] = -1;
    end
    im_stale[core]      = 0;
    om_req_stale[core]  = 0;
    im_applied[core]    = 0;
    om_grants[core]     = 0;
    om_last_grant[core] = 0;
    balance_req[core]   = 0;
    grant_log[core].delete();
    append_log[core].delete();
  endfunction

  function automatic void crd_init();
    crd_built       = 0;
    crd_faults_ok   = 0;
    crd_no_credit   = 0;
    crd_over_grant  = 0;
    crd_over_arrive = 0;
    crd_balance_bad = 0;
    crd_request_bad = 0;
    crd_samples     = 0;
    req_ahead_max   = 0;
    crd_window      = 48;
    pair_restarts   = 0;
    snd_cells       = 0;
    snd_old_cells   = 0;
    snd_voids       = 0;
    crd_quiet_bad   = 0;
    rep_init();
    for (int k = 0; k < CyclesPerSlot; k++) picks_by_phase[k] = 0;
    trc_core = -1;
    trc_line.delete();
    if ($value$plusargs("trace_core=%d", trc_core)) begin
      if (!$value$plusargs("trace_om=%d", trc_om)) trc_om = 0;
      if (!$value$plusargs("trace_from=%d", trc_from)) trc_from = 0;
      if (!$value$plusargs("trace_to=%d", trc_to)) trc_to = trc_from + 64;
    end
    for (int c = 0; c < NumCls; c++) begin
      crd_allow[c]     = (EbufCells >= 2048) ? 4 : 0;
      crd_allow_max[c] = crd_allow[c];
    end
    for (int s = 0; s < NumCores; s++) begin
      crd_clear_core(s);
      crd_quiet_reset(s);
      for (int d = 0; d < NumCores; d++) pair_void[s][d] = 0;
    end
  endfunction

  // A core reset alone voids every pair of the core. The pairs are compared
  // again from the cut that follows both quiet periods, and stay left out if
  // a quiet period never ends.
  function automatic void crd_core_reset(int core);
    crd_clear_core(core);
    crd_quiet_reset(core);
    for (int x = 0; x < NumCores; x++) begin
      pair_void[core][x] = 1;
      pair_void[x][core] = 1;
      crd_pair_down(core, x);
    end
  endfunction

  function automatic void crd_chassis_reset();
    for (int s = 0; s < NumCores; s++) begin
      crd_clear_core(s);
      crd_quiet_reset(s);
      for (int d = 0; d < NumCores; d++) pair_void[s][d] = 0;
    end
  endfunction

  // ==========================================================================
  // Probe trace
  // ==========================================================================

  function automatic bit crd_traced(int core, int voq, longint cycle);
    int slot;
    slot = int'(cycle / CyclesPerSlot);
    return core == trc_core && voq / FlowsPerPair == trc_om && slot >= trc_from && slot <= trc_to;
  endfunction

  function automatic void crd_trace(longint cycle, string what);
    int slot;
    slot = int'(cycle / CyclesPerSlot);
    if (!trc_line.exists(slot)) trc_line[slot] = "";
    trc_line[slot] = {trc_line[slot], $sformatf(" %s@%0d", what, cycle % CyclesPerSlot)};
  endfunction

  // Balance of every VOQ of the traced OM in phase 1, then the events
  function automatic void crd_trace_balance(int core, longint cycle,
                                            logic [NumVoqs-1:0][BalanceBits-1:0] balance);
    int v;
    if (!crd_traced(core, trc_om * FlowsPerPair, cycle)) return;
    for (int e = 0; e < FlowsPerPair; e++) begin
      v = trc_om * FlowsPerPair + e;
      if (balance[v] != 0)
        crd_trace(cycle, $sformatf("bal %0d.%0d=%0d", e / NumCls, e % NumCls, balance[v]));
    end
  endfunction

  function automatic void crd_trace_show(int slot);
    if (trc_line.exists(slot))
      $display("  probe trace slot %0d core %0d OM %0d:%s", slot, trc_core, trc_om, trc_line[slot]);
  endfunction

  // ==========================================================================
  // Events
  // ==========================================================================

  function automatic void crd_show(ref longint kind, input string what);
    kind++;
    if (kind <= 3) fail(what);
    else n_fail++;
  endfunction

  // ==========================================================================
  // Credit at the TX ports
  // ==========================================================================

  // The IM of core voids its credits toward om. The credit left over stays
  // usable by the cells already taken by a link for three slots, because the
  // fabric model sees a link go down up to two slots before the core does.
  function automatic void crd_send_void(int core, int om, longint cycle);
    int  v;
    bit  grace;
    grace = snd_old_last[core][om] >= cycle / CyclesPerSlot;
    for (int e = 0; e < FlowsPerPair; e++) begin
      v = om * FlowsPerPair + e;
      snd_old[core][v] = (grace ? snd_old[core][v] : 0) +
          (snd_credit[core][v] > 0 ? snd_credit[core][v] : 0);
      snd_credit[core][v] = 0;
      snd_held[core][v]   = 0;
    end
    snd_old_last[core][om] = cycle / CyclesPerSlot + SendGraceSlots;
    snd_voids++;
  endfunction

  // A grant field that the IM of core takes from om, by the rule of 14.3
  function automatic void crd_send_grant(int core, int om, int entry, int count, longint cycle);
    int v;
    int ahead;
    if (crd_quiet(core, om, cycle)) return;
    v     = om * FlowsPerPair + entry;
    ahead = (count - snd_held[core][v] + CountMod) % CountMod;
    if (ahead == 0 || ahead > AheadMax) return;
    snd_held[core][v] = count;
    snd_credit[core][v] += ahead;
  endfunction

  // A DATA cell of voq on a TX link of core must use a grant heard and not
  // yet used, or in the slots after a void the credit left over
  function automatic void crd_send_cell(int core, int voq, int slot);
    int om;
    om = voq / FlowsPerPair;
    snd_cells++;
    if (slot <= snd_old_last[core][om] && snd_old[core][voq] > 0) begin
      snd_old[core][voq]--;
      snd_old_cells++;
    end else if (snd_credit[core][voq] > 0) begin
      snd_credit[core][voq]--;
    end else begin
      crd_show(crd_no_credit, $sformatf(
               "credits: TX core %0d slot %0d sends a DATA cell of VOQ %0d.%0d.%0d with no grant heard and unused since the pair's last void",
               core,
               slot,
               om,
               (voq % FlowsPerPair) / NumCls,
               voq % NumCls
               ));
    end
  endfunction

  // A grant field heard by the IM of core from core om, by the rule of 14.3
  function automatic void crd_grant_field(int core, int om, int entry, int count, longint cycle);
    int        voq;
    int        held;
    int        ahead;
    int        flow;
    grant_ev_t ev;
    if (crd_quiet(core, om, cycle)) return;
    voq   = om * FlowsPerPair + entry;
    flow  = core * FlowsPerPair + entry;
    held  = int'((im_granted[core][voq] - im_base[core][voq]) % CountMod);
    ahead = (count - held + CountMod) % CountMod;
    if (ahead == 0) return;
    if (ahead > AheadMax) begin
      if (!crd_void(core, om)) im_stale[core]++;
      return;
    end
    im_granted[core][voq] += ahead;
    im_last_event[core][voq] = cycle;
    im_applied[core]++;
    ev.voq    = voq;
    ev.cycle  = cycle;
    ev.amount = ahead;
    grant_log[core].push_back(ev);
    if (crd_traced(core, voq, cycle))
      crd_trace(cycle, $sformatf("gnt %0d.%0d+%0d", entry / NumCls, entry % NumCls, ahead));
    if (crd_void(core, om)) return;
    if (im_granted[core][voq] > om_issued[om][flow])
      crd_show(crd_over_grant, $sformatf(
               "credits: core %0d VOQ %0d.%0d.%0d holds %0d grants, OM %0d issued %0d (cycle %0d)",
               core,
               om,
               entry / NumCls,
               entry % NumCls,
               im_granted[core][voq],
               om,
               om_issued[om][flow],
               cycle
               ));
  endfunction

  // A request field heard by the OM of core om from core src. The count
  // held is R of the flow in full. A request never runs past the cells
  // appended to its VOQ or past the grants applied plus W, so a deep VOQ
  // keeps its request within reach of R (finding R3).
  function automatic void crd_request_field(int om, int src, int entry, int count, longint cycle);
    int     flow;
    int     voq;
    int     held;
    int     ahead;
    longint over;
    if (crd_quiet(om, src, cycle)) return;
    flow  = src * FlowsPerPair + entry;
    voq   = om * FlowsPerPair + entry;
    held  = int'((om_request[om][flow] - om_req_base[om][flow]) % CountMod);
    ahead = (count - held + CountMod) % CountMod;
    if (ahead == 0) return;
    if (ahead > AheadMax) begin
      if (!crd_void(src, om)) om_req_stale[om]++;
      return;
    end
    om_request[om][flow] += ahead;
    if (crd_void(src, om)) return;
    over = om_request[om][flow] - im_granted[src][voq];
    if (over > req_ahead_max) req_ahead_max = over;
    if (om_request[om][flow] > im_appended[src][voq] || over > crd_window)
      crd_show(crd_request_bad, $sformatf(
               "credits: OM %0d request of flow %0d.%0d.%0d reaches %0d, source appended %0d and applied %0d grants, W %0d (cycle %0d)",
               om,
               src,
               entry / NumCls,
               entry % NumCls,
               om_request[om][flow],
               im_appended[src][voq],
               im_granted[src][voq],
               crd_window,
               cycle
               ));
  endfunction

  // An enqueue event of core, a whole packet appended to voq
  function automatic void crd_append(int core, int voq, int cells, longint cycle);
    grant_ev_t ev;
    ev.voq    = voq;
    ev.cycle  = cycle;
    ev.amount = cells;
    append_log[core].push_back(ev);
    im_appended[core][voq] += cells;
    if (crd_traced(core, voq, cycle))
      crd_trace(cycle, $sformatf("enq %0d.%0d+%0d", (voq % FlowsPerPair) / NumCls, voq % NumCls,
                                 cells));
  endfunction

  // A dequeue handshake of core for voq
  function automatic void crd_pick(int core, int voq, longint cycle);
    im_picked[core][voq]++;
    im_last_event[core][voq] = cycle;
    picks_by_phase[cycle%CyclesPerSlot]++;
    if (crd_traced(core, voq, cycle))
      crd_trace(cycle, $sformatf("deq %0d.%0d", (voq % FlowsPerPair) / NumCls, voq % NumCls));
    if (crd_quiet_inner(core, voq / FlowsPerPair, cycle))
      crd_show(crd_quiet_bad, $sformatf(
               "credits: core %0d picks a cell of VOQ %0d in its quiet period toward OM %0d (cycle %0d)",
               core,
               voq,
               voq / FlowsPerPair,
               cycle
               ));
    if (!crd_built || crd_void(core, voq / FlowsPerPair)) return;
    if (im_picked[core][voq] > im_granted[core][voq])
      crd_show(crd_no_credit, $sformatf(
               "credits: core %0d picks cell %0d of VOQ %0d with %0d grants applied (cycle %0d)",
               core,
               im_picked[core][voq],
               voq,
               im_granted[core][voq],
               cycle
               ));
  endfunction

  // A DATA cell of voq leaving core on a link
  function automatic void crd_sent(int core, int voq, int slot);
    im_sent[core][voq]++;
    crd_send_cell(core, voq, slot);
    if (!crd_built || crd_void(core, voq / FlowsPerPair)) return;
    if (im_sent[core][voq] > im_granted[core][voq])
      crd_show(crd_no_credit, $sformatf(
               "credits: core %0d sends cell %0d of VOQ %0d in slot %0d with %0d grants applied",
               core,
               im_sent[core][voq],
               voq,
               slot,
               im_granted[core][voq]
               ));
  endfunction

  // Picked cells that the TX side dropped
  function automatic void crd_tx_drop(int core, int voq, int cells);
    im_dropped[core][voq] += cells;
  endfunction

  // One grant of the egress scheduler of core om
  function automatic void crd_issue(int om, int port, int src, int cls, bit lent, longint cycle);
    int flow;
    flow = crd_index(src, port, cls);
    om_issued[om][flow]++;
    if (lent) om_lent[om][flow]++;
    om_grants[om]++;
    om_last_grant[om] = cycle;
    if (crd_quiet_inner(om, src, cycle))
      crd_show(crd_quiet_bad, $sformatf(
               "credits: OM %0d grants flow %0d.%0d.%0d in its quiet period toward %0d (cycle %0d)",
               om,
               src,
               port,
               cls,
               src,
               cycle
               ));
  endfunction

  // A DATA cell at the RX side of om: forwarded, lost, or either
  function automatic void crd_arrive(int src, int om, int port, int cls, bit forwarded, bit maybe);
    int     flow;
    int     voq;
    chain_t chain;
    flow = crd_index(src, port, cls);
    voq  = crd_index(om, port, cls);
    if (forwarded) om_arrived[om][flow]++;
    else if (maybe) om_maybe[om][flow]++;
    else om_lost[om][flow]++;
    if (!crd_built || crd_void(src, om)) return;
    chain = crd_chain(src, voq);
    if (chain.arrived + chain.lost > chain.sent)
      crd_show(crd_over_arrive, $sformatf(
               "credits: OM %0d has %0d cells of flow %0d.%0d.%0d arrived or lost since the last cut, source sent %0d",
               om,
               chain.arrived + chain.lost,
               src,
               port,
               cls,
               chain.sent
               ));
  endfunction

  // ==========================================================================
  // Link-down pair restarts
  // ==========================================================================

  // RX link of core goes down, so core restarts the pair toward peer now and
  // again on link up, and peer restarts it when it hears RESTART. Link 0
  // restarts the internal pair of the core.
  function automatic void crd_pair_down(int core, int peer);
    crd_send_void(core, peer, crd_now);
    rep_restart(core, peer, crd_now, RepForever);
    pair_open[core][peer]    = 1;
    pair_open[peer][core]    = 1;
    pair_im_done[core][peer] = 0;
    pair_im_done[peer][core] = 0;
    pair_om_done[core][peer] = 0;
    pair_om_done[peer][core] = 0;
  endfunction

  function automatic bit crd_quiet_last_slot(int core, int peer, longint cycle);
    return crd_quiet(core, peer, cycle) && quiet_end[core][peer] - cycle <= CyclesPerSlot;
  endfunction

  // Once a slot. Neither end picks, grants or applies anything of the pair
  // in its quiet period, so the counts taken in its last slot are those of
  // the void. The IM side voids S and G, the OM side R, G and the field
  // counts; once both are taken the OM counts move onto the IM's new base.
  function automatic void crd_restart_step(longint cycle);
    int v;
    int flow;
    for (int a = 0; a < NumCores; a++) begin
      for (int b = 0; b < NumCores; b++) begin
        if (!pair_open[a][b]) continue;

        // IM side of a
        if (!pair_im_done[a][b] && crd_quiet_last_slot(a, b, cycle)) begin
          for (int e = 0; e < FlowsPerPair; e++) begin
            v                = b * FlowsPerPair + e;
            im_granted[a][v] = im_picked[a][v];
            im_base[a][v]    = im_picked[a][v];
          end
          pair_im_done[a][b] = 1;
        end

        // OM side of b
        if (!pair_om_done[a][b] && crd_quiet_last_slot(b, a, cycle)) begin
          for (int e = 0; e < FlowsPerPair; e++) begin
            flow                   = a * FlowsPerPair + e;
            om_issue_mark[b][flow] = om_issued[b][flow];
            om_req_mark[b][flow]   = om_request[b][flow];
            om_req_base[b][flow]   = om_request[b][flow];
          end
          pair_om_done[a][b] = 1;
        end

        if (pair_im_done[a][b] && pair_om_done[a][b]) begin
          for (int e = 0; e < FlowsPerPair; e++) begin
            v                    = b * FlowsPerPair + e;
            flow                 = a * FlowsPerPair + e;
            om_issued[b][flow]   = im_base[a][v] + om_issued[b][flow] - om_issue_mark[b][flow];
            om_request[b][flow]  = im_base[a][v] + om_request[b][flow] - om_req_mark[b][flow];
            om_req_base[b][flow] = im_base[a][v];
            cut_picked[a][v]     = im_picked[a][v];
            cut_sent[a][v]       = im_sent[a][v];
            cut_dropped[a][v]    = im_picked[a][v] - im_sent[a][v];
            cut_arrived[b][flow] = om_arrived[b][flow];
            cut_lost[b][flow]    = om_lost[b][flow];
            cut_maybe[b][flow]   = om_maybe[b][flow];
          end
          pair_open[a][b] = 0;
          pair_void[a][b] = 0;
          pair_restarts++;
        end
      end
    end
  endfunction

  // ==========================================================================
  // Sampled checks
  // ==========================================================================

  // Chain of every pair and flow since its last cut: grants issued at the
  // OM, applied at the IM, picked, sent, then arrived or lost. Each step may
  // only trail the one before, so the credits in flight at each step are
  // never negative and the grants issued equal the cells arrived, lost and
  // in flight.
  function automatic void crd_sample();
    chain_t c;
    if (!crd_built) return;
    crd_samples++;
    for (int i = 0; i < NumCores; i++) begin
      for (int v = 0; v < NumVoqs; v++) begin
        if (crd_void(i, v / FlowsPerPair)) continue;
        c = crd_chain(i, v);
        if (c.issued < c.applied || c.applied < c.picked || c.picked < c.sent + c.dropped ||
            c.sent < c.arrived + c.lost)
          crd_show(crd_balance_bad, $sformatf(
                   "credits: pair %0d to %0d entry %0d: issued %0d, applied %0d, picked %0d, sent %0d, dropped %0d, arrived %0d, lost %0d since the last cut",
                   i,
                   v / FlowsPerPair,
                   v % FlowsPerPair,
                   c.issued,
                   c.applied,
                   c.picked,
                   c.sent,
                   c.dropped,
                   c.arrived,
                   c.lost
                   ));
      end
    end
  endfunction

  // The balance that credit accounting presents counts the events up to two
  // cycles back, so a VOQ with no event since then must show G - S exactly
  function automatic void crd_balance_sample(int core, longint cycle,
                                             logic [NumVoqs-1:0][BalanceBits-1:0] balance);
    longint expected;
    if (!crd_built) return;
    for (int v = 0; v < NumVoqs; v++) begin
      if (crd_void(core, v / FlowsPerPair) || im_last_event[core][v] > cycle - 3) continue;
      expected = im_granted[core][v] - im_picked[core][v];
      if (longint'(balance[v]) != expected)
        crd_show(crd_balance_bad, $sformatf(
                 "credits: core %0d VOQ %0d balance %0d in cycle %0d, grants %0d less picks %0d",
                 core,
                 v,
                 balance[v],
                 cycle,
                 im_granted[core][v],
                 im_picked[core][v]
                 ));
    end
  endfunction

  // ==========================================================================
  // Account of a starved port
  // ==========================================================================

  function automatic void crd_window_mark(int slot);
    win_slot = slot;
    for (int i = 0; i < NumCores; i++) begin
      for (int v = 0; v < NumVoqs; v++) begin
        win_issued[i][v]  = om_issued[i][v];
        win_request[i][v] = om_request[i][v];
        win_arrived[i][v] = om_arrived[i][v];
        win_granted[i][v] = im_granted[i][v];
        win_sent[i][v]    = im_sent[i][v];
        win_waiting[i][v] = im_appended[i][v] - im_sent[i][v] - im_dropped[i][v];
        win_lent[i][v]    = om_lent[i][v];
      end
    end
  endfunction

  // Every flow of the port with cells waiting at its IM: the cells waiting
  // at the window's start, the requests that the OM heard and the grants
  // that it issued in the window and holds in total, and the grants that the
  // IM heard and the cells it sent. Then the grants and arrivals of every
  // port of the OM in the window.
  function automatic void crd_starve_show(int om, int port, int slot);
    int     voq;
    int     flow;
    longint total_issued;
    longint total_lent;
    longint total_arrived;
    $display("  starved: OM %0d port %0d in slots %0d to %0d, flows with cells waiting:", om, port,
             win_slot, slot);
    for (int x = 0; x < NumCores; x++) begin
      for (int c = 0; c < NumCls; c++) begin
        voq  = crd_index(om, port, c);
        flow = crd_index(x, port, c);
        if (win_waiting[x][voq] == 0 &&
            im_appended[x][voq] - im_sent[x][voq] - im_dropped[x][voq] == 0)
          continue;
        $display(
            "    source %0d class %0d: %0d cells waiting, OM heard requests +%0d (R %0d) and issued +%0d (G %0d, R - G %0d), IM heard grants +%0d and sent +%0d",
            x, c, win_waiting[x][voq], om_request[om][flow] - win_request[om][flow],
            om_request[om][flow], om_issued[om][flow] - win_issued[om][flow],
            om_issued[om][flow], om_request[om][flow] - om_issued[om][flow],
            im_granted[x][voq] - win_granted[x][voq], im_sent[x][voq] - win_sent[x][voq]);
      end
    end
    for (int p = 0; p < NumChans; p++) begin
      total_issued  = 0;
      total_lent    = 0;
      total_arrived = 0;
      for (int x = 0; x < NumCores; x++) begin
        for (int c = 0; c < NumCls; c++) begin
          flow = crd_index(x, p, c);
          total_issued += om_issued[om][flow] - win_issued[om][flow];
          total_lent += om_lent[om][flow] - win_lent[om][flow];
          total_arrived += om_arrived[om][flow] - win_arrived[om][flow];
        end
      end
      $display("    OM %0d port %0d in the window: %0d grants issued, %0d of them lent, %0d cells arrived",
               om, p, total_issued, total_lent, total_arrived);
    end
  endfunction

  // ==========================================================================
  // End of a test
  // ==========================================================================

  // After the drain every credit has settled: each flow's grants are all
  // applied, every picked cell arrived or was lost, and the balance left is
  // the allowance of the class.
  function automatic void crd_final(bit faults);
    longint off_applied;
    longint off_arrived;
    longint off_balance;
    longint off_allow;
    longint issued;
    longint arrived;
    longint lost;
    longint inflight;
    longint stale;
    longint excluded;
    longint off_send;
    int     om;
    int     shown;
    if (!crd_built) begin
      $display("  credits: no credit field or grant seen, not checked");
      return;
    end
    off_applied = 0;
    off_arrived = 0;
    off_balance = 0;
    off_allow   = 0;
    issued      = 0;
    arrived     = 0;
    lost        = 0;
    inflight    = 0;
    stale       = 0;
    shown       = 0;
    for (int i = 0; i < NumCores; i++)
    for (int peer = 0; peer < NumCores; peer++)
    if (pair_open[i][peer] && !pair_void[i][peer])
      $display("  credits: pair %0d to %0d still in a link-down restart at the end, not compared",
               i, peer);
    $display("  credits: %0d pair directions rebased at the cut after a restart", pair_restarts);
    excluded = 0;
    off_send = 0;
    for (int i = 0; i < NumCores; i++) begin
      stale += im_stale[i];
      for (int v = 0; v < NumVoqs; v++) begin
        chain_t c;
        longint in_flight;
        bit     bad;
        om = v / FlowsPerPair;
        if (crd_void(i, om)) begin
          excluded++;
          continue;
        end
        c         = crd_chain(i, v);
        in_flight = c.issued - c.arrived - c.lost - c.maybe - c.dropped;
        issued += c.issued;
        arrived += c.arrived;
        lost += c.lost + c.maybe + c.dropped;
        inflight += in_flight;
        bad = 0;
        if (c.issued != c.applied) begin
          off_applied++;
          bad = 1;
        end
        if (c.picked != c.sent + c.dropped || c.sent < c.arrived + c.lost ||
            c.sent > c.arrived + c.lost + c.maybe) begin
          off_arrived++;
          bad = 1;
        end
        if (balance_probe[i][v] != c.applied - c.picked ||
            (c.maybe == 0 && balance_probe[i][v] != in_flight)) begin
          off_balance++;
          bad = 1;
        end
        if (balance_probe[i][v] < crd_allow[v%NumCls] ||
            balance_probe[i][v] > crd_allow_max[v%NumCls]) begin
          off_allow++;
          bad = 1;
        end

        // Credit heard at the ports and not used, against the balance held
        if (balance_probe[i][v] > snd_credit[i][v] ||
            (c.dropped == 0 && balance_probe[i][v] != snd_credit[i][v])) begin
          off_send++;
          bad = 1;
        end
        if (bad && shown < 5) begin
          shown++;
          $display(
              "  credits: pair %0d to %0d entry %0d since the last cut: issued %0d, applied %0d, picked %0d, sent %0d, dropped %0d, arrived %0d, lost %0d, maybe %0d, balance %0d, unused at the ports %0d",
              i, om, v % FlowsPerPair, c.issued, c.applied, c.picked, c.sent, c.dropped,
              c.arrived, c.lost, c.maybe, balance_probe[i][v], snd_credit[i][v]);
        end
      end
    end
    $display(
        "  credits: %0d issued, %0d cells arrived, %0d lost, %0d in flight at the end, %0d stale fields, %0d samples",
        issued, arrived, lost, inflight, stale, crd_samples);
    $display("  credits: dequeue handshakes in phases 0 to 3: %0d %0d %0d %0d", picks_by_phase[0],
             picks_by_phase[1], picks_by_phase[2], picks_by_phase[3]);
    check_eq(off_applied, 0, "credits: flows whose grants issued differ from those applied");
    check_eq(off_arrived, 0, "credits: VOQs whose picks differ from the cells arrived or lost");
    check_eq(off_balance, 0,
             "credits: VOQs whose balance differs from issued less arrived less lost");
    check_eq(off_allow, 0, "credits: VOQs whose balance at rest is outside the allowances A(c) of the run");
    $display(
        "  credits: %0d DATA cells checked against the grants heard at their core, %0d of them on the credit left at a void, %0d voids, %0d VOQs left out in a restart",
        snd_cells, snd_old_cells, snd_voids, excluded);
    check_eq(off_send, 0, "credits: VOQs whose balance differs from the grants heard at the ports less the cells sent");
    check_eq(crd_no_credit, 0, "credits: cells picked or sent without a credit");
    check_eq(crd_quiet_bad, 0, "credits: grants or picks toward a peer in a quiet period");
    if (!faults) check_eq(stale, 0, "credits: stale grant fields in a run without faults");
    stale = 0;
    for (int c = 0; c < NumCores; c++) stale += om_req_stale[c];
    $display("  credits: requests at most %0d beyond the grants applied, %0d stale request fields",
             req_ahead_max, stale);
    check_eq(crd_request_bad, 0, "credits: requests beyond the cells appended or W beyond the grants");
    if (!faults) check_eq(stale, 0, "credits: stale request fields in a run without faults");
  endfunction

endpackage
