// ============================================================================
// mqv_tb_crd_pkg.sv : credit streams and conservation checks
// ============================================================================

package mqv_tb_crd_pkg;

  import mqv_pkg::*;
  import mqv_tb_pkg::*;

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
  // verilog_format: on

  // One grant applied at an IM, for the reference model
  typedef struct {
    int     voq;
    longint cycle;
    int     amount;
  } grant_ev_t;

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

  // Quiet periods of each core toward each peer, [core][peer], as the cycle
  // in which they end, and the quiet length of each core in slots. A core
  // ignores the pair's request and grant fields until then.
  longint    quiet_end      [NumCores][NumCores];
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

  // ==========================================================================
  // Quiet periods
  // ==========================================================================

  // A period started in slot s runs to the end of slot s + Q and is never
  // shortened by a later start
  function automatic void crd_quiet_start(int core, int peer, longint cycle, int extra_slots = 0);
    longint last;
    last = (cycle / CyclesPerSlot + quiet_slots[core] + extra_slots + 1) * CyclesPerSlot;
    if (last > quiet_end[core][peer]) quiet_end[core][peer] = last;
  endfunction

  // A link-up period runs one slot longer, three on the arbiter core, as its
  // RESTART cells start that much later. A stale field of the peer can still
  // arrive in that last slot.
  function automatic void crd_quiet_link_up(int core, int peer, longint cycle, bit arbiter);
    crd_quiet_start(core, peer, cycle, arbiter ? LinkUpArbSlots : LinkUpSlots);
  endfunction

  // A core in reset is quiet toward every peer until its first quiet period
  // ends, one Q after its first sync pulse
  function automatic void crd_quiet_reset(int core);
    quiet_slots[core] = 96;
    for (int x = 0; x < NumCores; x++) quiet_end[core][x] = 64'h7fff_ffff_ffff_ffff;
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
    end
    for (int x = 0; x < NumCores; x++) begin
      pair_open[core][x] = 0;
      pair_open[x][core] = 0;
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

  // A core reset alone leaves its pairs out of step until RESTART is built
  function automatic void crd_core_reset(int core);
    crd_clear_core(core);
    crd_quiet_reset(core);
    for (int x = 0; x < NumCores; x++) begin
      pair_void[core][x] = 1;
      pair_void[x][core] = 1;
    end
  endfunction

  function automatic void crd_chassis_reset();
    for (int s = 0; s < NumCores; s++) begin
      crd_clear_core(s);
      crd_quiet_reset(s);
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
  endfunction

  // A DATA cell at the RX side of om: forwarded, lost, or either
  function automatic void crd_arrive(int src, int om, int port, int cls, bit forwarded, bit maybe);
    int flow;
    int voq;
    flow = crd_index(src, port, cls);
    voq  = crd_index(om, port, cls);
    if (forwarded) om_arrived[om][flow]++;
    else if (maybe) om_maybe[om][flow]++;
    else om_lost[om][flow]++;
    if (!crd_built || crd_void(src, om)) return;
    if (om_arrived[om][flow] + om_lost[om][flow] > im_sent[src][voq])
      crd_show(crd_over_arrive, $sformatf(
               "credits: OM %0d has %0d cells of flow %0d.%0d.%0d arrived or lost, source sent %0d",
               om,
               om_arrived[om][flow] + om_lost[om][flow],
               src,
               port,
               cls,
               im_sent[src][voq]
               ));
  endfunction

  // ==========================================================================
  // Link-down pair restarts
  // ==========================================================================

  // RX link of core goes down, so core restarts the pair toward peer now and
  // again on link up, and peer restarts it when it hears RESTART. Link 0
  // restarts the internal pair of the core.
  function automatic void crd_pair_down(int core, int peer);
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
          end
          pair_open[a][b] = 0;
          pair_restarts++;
        end
      end
    end
  endfunction

  // ==========================================================================
  // Sampled checks
  // ==========================================================================

  // Chain of every pair and flow: grants issued at the OM, applied at the
  // IM, picked, sent, then arrived or lost. Each step may only trail the
  // one before, so the credits in flight are never negative.
  function automatic void crd_sample();
    int om;
    int flow;
    if (!crd_built) return;
    crd_samples++;
    for (int i = 0; i < NumCores; i++) begin
      for (int v = 0; v < NumVoqs; v++) begin
        om = v / FlowsPerPair;
        if (crd_void(i, om)) continue;
        flow = crd_index(i, (v / NumCls) % NumChans, v % NumCls);
        if (om_issued[om][flow] < im_granted[i][v] || im_granted[i][v] < im_picked[i][v] ||
            im_picked[i][v] < im_sent[i][v] + im_dropped[i][v] ||
            im_sent[i][v] < om_arrived[om][flow] + om_lost[om][flow])
          crd_show(crd_balance_bad, $sformatf(
                   "credits: pair %0d to %0d entry %0d: issued %0d, applied %0d, picked %0d, sent %0d, dropped %0d, arrived %0d, lost %0d",
                   i,
                   om,
                   v % FlowsPerPair,
                   om_issued[om][flow],
                   im_granted[i][v],
                   im_picked[i][v],
                   im_sent[i][v],
                   im_dropped[i][v],
                   om_arrived[om][flow],
                   om_lost[om][flow]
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
    int     om;
    int     flow;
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
    $display("  credits: %0d pair directions rebased after a link-down restart", pair_restarts);
    for (int i = 0; i < NumCores; i++) begin
      stale += im_stale[i];
      for (int v = 0; v < NumVoqs; v++) begin
        longint in_flight;
        bit     bad;
        om = v / FlowsPerPair;
        if (crd_void(i, om)) continue;
        flow      = crd_index(i, (v / NumCls) % NumChans, v % NumCls);
        in_flight = om_issued[om][flow] - om_arrived[om][flow] - om_lost[om][flow] -
            om_maybe[om][flow] - im_dropped[i][v];
        issued += om_issued[om][flow];
        arrived += om_arrived[om][flow];
        lost += om_lost[om][flow] + om_maybe[om][flow] + im_dropped[i][v];
        inflight += in_flight;
        bad = 0;
        if (om_issued[om][flow] != im_granted[i][v]) begin
          off_applied++;
          bad = 1;
        end
        if (im_picked[i][v] != im_sent[i][v] + im_dropped[i][v] ||
            im_sent[i][v] < om_arrived[om][flow] + om_lost[om][flow] ||
            im_sent[i][v] > om_arrived[om][flow] + om_lost[om][flow] + om_maybe[om][flow]) begin
          off_arrived++;
          bad = 1;
        end
        if (balance_probe[i][v] != im_granted[i][v] - im_picked[i][v] ||
            (om_maybe[om][flow] == 0 && balance_probe[i][v] != in_flight)) begin
          off_balance++;
          bad = 1;
        end
        if (balance_probe[i][v] < crd_allow[v%NumCls] ||
            balance_probe[i][v] > crd_allow_max[v%NumCls]) begin
          off_allow++;
          bad = 1;
        end
        if (bad && shown < 5) begin
          shown++;
          $display(
              "  credits: pair %0d to %0d entry %0d: issued %0d, applied %0d, picked %0d, sent %0d, dropped %0d, arrived %0d, lost %0d, maybe %0d, balance %0d",
              i, om, v % FlowsPerPair, om_issued[om][flow], im_granted[i][v], im_picked[i][v],
              im_sent[i][v], im_dropped[i][v], om_arrived[om][flow], om_lost[om][flow],
              om_maybe[om][flow], balance_probe[i][v]);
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
    if (!faults) check_eq(stale, 0, "credits: stale grant fields in a run without faults");
    stale = 0;
    for (int c = 0; c < NumCores; c++) stale += om_req_stale[c];
    $display("  credits: requests at most %0d beyond the grants applied, %0d stale request fields",
             req_ahead_max, stale);
    check_eq(crd_request_bad, 0, "credits: requests beyond the cells appended or W beyond the grants");
    if (!faults) check_eq(stale, 0, "credits: stale request fields in a run without faults");
  endfunction

endpackage
