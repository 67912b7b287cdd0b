// ============================================================================
// mqv_tb_report.sv : sequence reports of IDLE and SLEEP cells
// ============================================================================

package mqv_tb_rep_pkg;

  import mqv_pkg::*;
  import mqv_tb_pkg::*;

  // verilog_format: off
  localparam int     RepEntries    = 32;
  localparam int     RepPairMod    = 512;
  localparam int     RepStampMod   = 128;
  localparam int     RepFlowMod    = 64;
  localparam int     RepEvalSlots  = 32;
  localparam int     RepKeep       = 128;
  localparam int     RepSlackSlots = 2;
  localparam longint RepForever    = 64'h7fff_ffff_ffff_ffff;
  // verilog_format: on

  // A DATA cell of one VOQ: position in its pair and stamp index of its VOQ,
  // both counted from the pair's last restart
  typedef struct {
    longint pos;
    longint idx;
  } rep_obs_t;

  // A report waiting for the cells stamped before it
  typedef struct {
    int     entry;
    int     count;
    longint pos;
    int     slot;
    int     link;
  } rep_t;

  // ==========================================================================
  // State, [core][destination] per pair and [core][VOQ] per VOQ
  // ==========================================================================

  bit       rep_on;

  longint   rep_top      [NumCores][NumCores];
  longint   rep_before   [NumCores][NumCores];
  int       rep_top_slot [NumCores][NumCores];
  longint   rep_holes    [NumCores][NumCores][$];
  longint   rep_blind    [NumCores][NumCores];
  longint   rep_quiet_from[NumCores][NumCores];
  longint   rep_quiet_to [NumCores][NumCores];
  bit       rep_stale    [NumCores][NumCores];
  rep_t     rep_wait     [NumCores][NumCores][$];

  longint   rep_idx_top  [NumCores][NumVoqs];
  rep_obs_t rep_obs      [NumCores][NumVoqs][$];
  rep_obs_t rep_old      [NumCores][NumVoqs];
  bit       rep_has_old  [NumCores][NumVoqs];

  // Report pointer of each TX link
  int       rep_ptr      [NumCores][NumLinks];

  int       rep_shown    [NumCores];

  // Tallies of the run
  longint   rep_seen;
  longint   rep_exact;
  longint   rep_bounded;
  longint   rep_unknown;
  longint   rep_skipped;
  longint   rep_bad;

  // ==========================================================================
  // Set-up and restarts
  // ==========================================================================

  function automatic void rep_clear_pair(int core, int dst);
    int v;
    rep_top[core][dst]      = -1;
    rep_before[core][dst]   = -1;
    rep_top_slot[core][dst] = -1;
    rep_stale[core][dst]    = 0;
    rep_holes[core][dst].delete();
    rep_wait[core][dst].delete();
    for (int e = 0; e < RepEntries; e++) begin
      v                     = dst * RepEntries + e;
      rep_idx_top[core][v]  = -1;
      rep_has_old[core][v]  = 0;
      rep_obs[core][v].delete();
    end
  endfunction

  function automatic void rep_init();
    int value;
    rep_on = 1;
    if ($value$plusargs("report_check=%d", value)) rep_on = value != 0;
    rep_seen    = 0;
    rep_exact   = 0;
    rep_bounded = 0;
    rep_unknown = 0;
    rep_skipped = 0;
    rep_bad     = 0;
    for (int c = 0; c < NumCores; c++) begin
      rep_shown[c] = 0;
      for (int l = 0; l < NumLinks; l++) rep_ptr[c][l] = 0;
      for (int d = 0; d < NumCores; d++) begin
        rep_clear_pair(c, d);
        rep_blind[c][d]      = RepForever;
        rep_quiet_from[c][d] = 0;
        rep_quiet_to[c][d]   = RepForever;
      end
    end
  endfunction

  // The sending core itself is in reset. Its quiet periods, which end the
  // blind time, are set by the credit streams.
  function automatic void rep_core_clear(int core);
    for (int l = 0; l < NumLinks; l++) rep_ptr[core][l] = 0;
    for (int d = 0; d < NumCores; d++) rep_clear_pair(core, d);
  endfunction

  function automatic void rep_fail(int core, string what);
    rep_bad++;
    rep_shown[core] = fail_few(rep_shown[core], what);
  endfunction

  // ==========================================================================
  // Content of one report
  // ==========================================================================

  // Only the cells of the pair that left before the report can be seen. A
  // position that no cell took is a staged cell dropped in its discharge
  // slot, which keeps its stamps, or a cell still queued at the end of the
  // wait, so it may or may not be one of the VOQ's.
  function automatic void rep_eval(int core, int dst, rep_t r);
    int     v;
    longint last_idx;
    longint last_pos;
    longint next_idx;
    bit     have_next;
    bit     known;
    longint unseen;
    longint low;
    longint high;
    int     off;

    v         = dst * RepEntries + r.entry;
    last_idx  = -1;
    last_pos  = -1;
    have_next = 0;
    next_idx  = 0;
    known     = 0;
    for (int k = rep_obs[core][v].size() - 1; k >= 0; k--) begin
      if (rep_obs[core][v][k].pos < r.pos) begin
        last_idx = rep_obs[core][v][k].idx;
        last_pos = rep_obs[core][v][k].pos;
        known    = 1;
        break;
      end
      have_next = 1;
      next_idx  = rep_obs[core][v][k].idx;
    end
    if (!known) begin
      if (rep_has_old[core][v] && rep_old[core][v].pos < r.pos) begin
        last_idx = rep_old[core][v].idx;
        last_pos = rep_old[core][v].pos;
      end else if (rep_has_old[core][v]) begin
        rep_unknown++;
        return;
      end
    end

    // Positions after the VOQ's last cell below P that no cell took
    unseen = 0;
    foreach (rep_holes[core][dst][k])
    if (rep_holes[core][dst][k] > last_pos && rep_holes[core][dst][k] < r.pos) unseen++;
    if (r.pos - 1 > rep_top[core][dst]) unseen += r.pos - 1 - rep_top[core][dst];

    low  = last_idx + 1;
    high = low + unseen;
    if (have_next && next_idx < high) high = next_idx;
    if (high == low) rep_exact++;
    else rep_bounded++;
    off = int'((longint'(r.count) - low) % RepStampMod);
    if (off < 0) off += RepStampMod;
    if (longint'(off) > high - low)
      rep_fail(core, $sformatf(
               "TX core %0d link %0d slot %0d: report of VOQ %0d.%0d.%0d counts %0d below pair_seq %0d, the cells sent give %0d to %0d (mod 128)",
               core, r.link, r.slot, dst, r.entry / NumCls, r.entry % NumCls, r.count,
               r.pos % RepPairMod, low % RepStampMod, high % RepStampMod));
  endfunction

  // Reports whose cells below P have all left, or whose wait is over
  function automatic void rep_settle(int core, int dst, int slot);
    while (rep_wait[core][dst].size() > 0 &&
           (rep_wait[core][dst][0].pos - 1 <= rep_top[core][dst] ||
            rep_wait[core][dst][0].slot + RepEvalSlots <= slot)) begin
      rep_eval(core, dst, rep_wait[core][dst][0]);
      void'(rep_wait[core][dst].pop_front());
    end
  endfunction

  function automatic void rep_flush(int core, int dst);
    while (rep_wait[core][dst].size() > 0) begin
      rep_eval(core, dst, rep_wait[core][dst][0]);
      void'(rep_wait[core][dst].pop_front());
    end
  endfunction

  // The testbench expects core to restart its pair toward peer in cycle
  // from, up to two slots before the core does, with a quiet period that
  // ends in cycle quiet_end (RepForever while a link is down or the core is
  // in reset). Reports taken before the end plus that margin are not
  // checked, and the pair's counts are cleared at the first cell that shows
  // the restart. Within the margins at both ends no report may be sent.
  function automatic void rep_restart(int core, int peer, longint from, longint quiet_end);
    rep_flush(core, peer);
    if (from >= rep_quiet_to[core][peer])
      rep_quiet_from[core][peer] = from + RepSlackSlots * CyclesPerSlot;
    if (quiet_end == RepForever) begin
      rep_blind[core][peer]    = RepForever;
      rep_quiet_to[core][peer] = RepForever;
    end else begin
      rep_blind[core][peer]    = quiet_end + RepSlackSlots * CyclesPerSlot;
      rep_quiet_to[core][peer] = quiet_end - RepSlackSlots * CyclesPerSlot;
    end
    rep_stale[core][peer] = 1;
  endfunction

  // ==========================================================================
  // Cells at the TX ports, in the order the monitor sees them
  // ==========================================================================

  // Cells of a pair leave in pair_seq order, so the highest position of the
  // earlier slots bounds P from below
  function automatic void rep_slot_roll(int core, int dst, int slot);
    if (slot > rep_top_slot[core][dst]) begin
      rep_before[core][dst]   = rep_top[core][dst];
      rep_top_slot[core][dst] = slot;
    end
  endfunction

  // A DATA cell of entry toward dst; restarted is set when the monitor sees
  // pair_seq start again
  function automatic void rep_data(int core, int dst, int entry, int pair_seq, int flow_seq,
                                   int slot, bit restarted);
    int       v;
    longint   pos;
    longint   idx;
    rep_obs_t obs;
    if (restarted || (rep_stale[core][dst] && pair_seq == 0)) rep_clear_pair(core, dst);
    rep_slot_roll(core, dst, slot);

    // Position, then the holes it leaves
    pos = rep_top[core][dst] + 1 +
        longint'((pair_seq - int'((rep_top[core][dst] + 1) % RepPairMod) + RepPairMod) % RepPairMod);
    for (longint k = rep_top[core][dst] + 1; k < pos && k < rep_top[core][dst] + 1 + RepPairMod; k++)
      rep_holes[core][dst].push_back(k);
    while (rep_holes[core][dst].size() > RepPairMod) void'(rep_holes[core][dst].pop_front());
    rep_top[core][dst] = pos;

    // Stamp index of the VOQ
    v   = dst * RepEntries + entry;
    idx = rep_idx_top[core][v] + 1 +
        longint'((flow_seq - int'((rep_idx_top[core][v] + 1) % RepFlowMod) + RepFlowMod) % RepFlowMod);
    rep_idx_top[core][v] = idx;
    obs.pos = pos;
    obs.idx = idx;
    rep_obs[core][v].push_back(obs);
    if (rep_obs[core][v].size() > RepKeep) begin
      rep_old[core][v]     = rep_obs[core][v].pop_front();
      rep_has_old[core][v] = 1;
    end

    rep_settle(core, dst, slot);
  endfunction

  // Header of an IDLE or SLEEP cell. Every such cell carries a report,
  // except toward a core in its restart or quiet period, and names the VOQ
  // of its link's report pointer, which every cell toward the link's static
  // destination advances, in a discharge slot of that shift too. The
  // content is checked once the cells below P have left.
  function automatic void rep_cell(int core, int link, int slot, mqv_hdr_t hdr, bit static_slot);
    int     dst;
    int     ahead;
    longint load;
    rep_t   r;
    if (!rep_on) return;
    dst = int'(hdr.dst);

    // P and the stamp count are read at phase 0 of the slot before the cell
    load = longint'(slot - 1) * CyclesPerSlot;
    if (!hdr.eop) begin
      if (hdr.sop || hdr.port != '0 || hdr.cls != '0 || hdr.pair_seq != '0 || hdr.flow_seq != '0)
        rep_fail(core, $sformatf(
                 "TX core %0d link %0d slot %0d: cell of type %0d without a report carries report fields (header %024h)",
                 core, link, slot, hdr.ctype, hdr[95:0]));
      else if (load >= rep_blind[core][dst])
        rep_fail(core, $sformatf(
                 "TX core %0d link %0d slot %0d: cell of type %0d toward %0d carries no report outside a restart or quiet period",
                 core, link, slot, hdr.ctype, dst));
      return;
    end
    if (load >= rep_quiet_from[core][dst] && load < rep_quiet_to[core][dst]) begin
      rep_fail(core, $sformatf(
               "TX core %0d link %0d slot %0d: report toward %0d in its restart or quiet period",
               core, link, slot, dst));
      return;
    end
    if (int'({hdr.port, hdr.cls}) != rep_ptr[core][link])
      rep_fail(core, $sformatf(
               "TX core %0d link %0d slot %0d: report of VOQ %0d.%0d.%0d, the link's report pointer is %0d.%0d",
               core, link, slot, dst, hdr.port, hdr.cls, rep_ptr[core][link] / NumCls,
               rep_ptr[core][link] % NumCls));
    if (static_slot || dst == (core + link) % NumCores)
      rep_ptr[core][link] = (int'({hdr.port, hdr.cls}) + 1) % RepEntries;
    rep_seen++;
    if (load < rep_blind[core][dst]) begin
      rep_skipped++;
      return;
    end
    if (rep_stale[core][dst]) rep_clear_pair(core, dst);
    rep_slot_roll(core, dst, slot);

    ahead = (int'(hdr.pair_seq) - int'((rep_before[core][dst] + 1) % RepPairMod) + RepPairMod) %
        RepPairMod;
    if (ahead >= RepPairMod / 2) begin
      rep_fail(core, $sformatf(
               "TX core %0d link %0d slot %0d: report of VOQ %0d.%0d.%0d at pair_seq %0d, a cell sent to %0d in an earlier slot has pair_seq %0d",
               core, link, slot, dst, hdr.port, hdr.cls, hdr.pair_seq, dst,
               rep_before[core][dst] % RepPairMod));
      return;
    end
    r.entry = int'({hdr.port, hdr.cls});
    r.count = int'({hdr.sop, hdr.flow_seq});
    r.pos   = rep_before[core][dst] + 1 + ahead;
    r.slot  = slot;
    r.link  = link;
    rep_wait[core][dst].push_back(r);
    rep_settle(core, dst, slot);
  endfunction

  // Once a slot
  function automatic void rep_tick(int core, int slot);
    for (int d = 0; d < NumCores; d++) rep_settle(core, d, slot);
  endfunction

  // ==========================================================================
  // End of a test
  // ==========================================================================

  function automatic void rep_final();
    if (!rep_on) begin
      $display("  reports: not checked (+report_check=0)");
      return;
    end
    for (int c = 0; c < NumCores; c++) for (int d = 0; d < NumCores; d++) rep_flush(c, d);
    $display(
        "  reports: %0d seen, %0d checked exactly, %0d within the positions that no cell took, %0d with the VOQ's last cell out of reach, %0d in restarts not checked, %0d wrong",
        rep_seen, rep_exact, rep_bounded, rep_unknown, rep_skipped, rep_bad);
    check(rep_exact > 0, "reports: none checked exactly");
  endfunction

endpackage
