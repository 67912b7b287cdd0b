// ============================================================================
// mqv_tb_test.sv : chassis test sequences selected by plusargs
// ============================================================================

module mqv_tb_test
  import mqv_pkg::*;
  import mqv_tb_pkg::*;
  import mqv_tb_sb_pkg::*;
  import mqv_model_pkg::mqv_traffic;
  import mqv_model_pkg::pattern_e;
  import mqv_model_pkg::PatUniform;
  import mqv_model_pkg::PatBursty;
  import mqv_model_pkg::PatTransDiag;
  import mqv_tb_dis_pkg::*;
  import mqv_tb_crd_pkg::*;
  import mqv_tb_rep_pkg::rep_final;
  import mqv_tb_rep_pkg::rep_on;
(
    input  logic                  clk_i,
    input  longint                cycle_i,
    input  int                    slot_i,
    input  int                    phase_i,
    input  logic   [NumCores-1:0] irq_i,
    output logic   [NumCores-1:0] core_rst_no,
    output logic   [NumCores-1:0] arbiter_en_o,
    output logic                  fe_rst_no,
    output logic                  sync_en_o,
    output logic                  sync_extra_o
);

  // ==========================================================================
  // Run settings
  // ==========================================================================

  localparam int WarmSlots = 15_000;
  localparam int MeasureSlots = 35_000;
  localparam int SmallReadyLow = 40;
  localparam int CreditQuietSlots = 128;
  localparam int StartQuietSlots = 2 * 96 + MaxOneWay + 4;

  string            test_name;
  int               seed;
  int               run_slots;
  int               warm_slots;
  int               measure_slots;
  bit               measure_small;
  longint           watchdog_cycles;
  bit               crc_checks;
  mqv_traffic       gens               [NumCores] [NumChans];
  int               quantum            [NumCores] [NumChans];
  int               sync_base          [NumCores];
  int               first_slot;
  longint           sync_errors        [NumCores];

  // Loop bounds kept in variables, so the compiler does not unroll the
  // counter and traffic loops at every call site
  int               cores_n;
  int               ports_n;

  // Final checks, run once after the test body
  bit               final_run;
  bit               final_faults;
  logic       [6:0] final_irq_allowed;
  logic       [6:0] final_irq_required;
  bit               final_must_match;

  // Counter images, read over APB
  longint           ctr_ing            [NumCores] [NumChans] [NumIngCtr];
  longint           ctr_lnk            [NumCores] [NumLinks] [NumLnkCtr];
  longint           ctr_rsq            [NumCores] [NumCores] [NumRsqCtr];
  longint           ctr_ebm            [NumCores] [NumChans] [NumEbmCtr];
  longint           ctr_sync           [NumCores];
  longint           ctr_cycle          [NumCores] [NumLinks] [NumLnkCtr];

  // ==========================================================================
  // Time
  // ==========================================================================

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk_i);
  endtask

  // Returns on the edge that starts phase 0 of the next slot
  task automatic next_slot();
    do @(posedge clk_i); while (phase_i != 3);
  endtask

  task automatic wait_slots(int n);
    repeat (n) next_slot();
  endtask

  function automatic int core_slot(int core);
    return (slot_i + 1 - sync_base[core]) & 16'hFFFF;
  endfunction

  // ==========================================================================
  // APB
  // ==========================================================================

  task automatic apb_wait(int core, output apb_res_t res);
    while (apb_res_q[core].size() == 0) @(posedge clk_i);
    res = apb_res_q[core].pop_front();
  endtask

  task automatic apb_write(int core, logic [11:0] addr, logic [31:0] data, bit expect_err = 0);
    apb_cmd_t cmd;
    apb_res_t res;
    cmd.write = 1;
    cmd.addr  = addr;
    cmd.data  = data;
    apb_cmd_q[core].push_back(cmd);
    apb_wait(core, res);
    check(res.slverr == expect_err, $sformatf(
          "core %0d write %03h: pslverr %0d", core, addr, res.slverr));
  endtask

  task automatic apb_read(int core, logic [11:0] addr, output logic [31:0] data,
                          input bit expect_err = 0);
    apb_cmd_t cmd;
    apb_res_t res;
    cmd.write = 0;
    cmd.addr  = addr;
    cmd.data  = '0;
    apb_cmd_q[core].push_back(cmd);
    apb_wait(core, res);
    check(res.slverr == expect_err, $sformatf(
          "core %0d read %03h: pslverr %0d", core, addr, res.slverr));
    data = res.rdata;
  endtask

  task automatic apb_write_all(logic [11:0] addr, logic [31:0] data);
    apb_cmd_t cmd;
    apb_res_t res;
    cmd.write = 1;
    cmd.addr  = addr;
    cmd.data  = data;
    for (int c = 0; c < cores_n; c++) apb_cmd_q[c].push_back(cmd);
    for (int c = 0; c < cores_n; c++) begin
      apb_wait(c, res);
      check(!res.slverr, $sformatf("core %0d write %03h: pslverr", c, addr));
    end
  endtask

  // Every core applies its shadows in one slot, 24 slots ahead
  task automatic commit_all();
    logic [31:0] status;
    apb_cmd_t    cmd;
    apb_res_t    res;
    for (int c = 0; c < cores_n; c++) begin
      cmd.write = 1;
      cmd.addr  = RegCommit;
      cmd.data  = 32'h0001_0000 | 32'((core_slot(c) + 24) & 16'hFFFF);
      apb_cmd_q[c].push_back(cmd);
    end
    for (int c = 0; c < cores_n; c++) apb_wait(c, res);
    for (int c = 0; c < cores_n; c++) begin
      apb_read(c, RegStatus, status);
      check(status[8], $sformatf("core %0d: STATUS.commit_pending low after an at-slot COMMIT", c));
    end
    wait_slots(30);
    for (int c = 0; c < cores_n; c++) begin
      apb_read(c, RegStatus, status);
      check(!status[8], $sformatf("core %0d: commit still pending 30 slots on", c));
      apb_read(c, RegIrqStatus, status);
      check(status[6], $sformatf("core %0d: IRQ_STATUS bit 6 not set by an applied commit", c));
      apb_write(c, RegIrqStatus, 32'h40);
    end
  endtask

  // Counters of every core, all cores read in parallel
  task automatic read_counters();
    apb_cmd_t        cmd;
    apb_res_t        res;
    logic     [11:0] addr_list[$];
    int              n;
    cmd.write = 0;
    cmd.data  = '0;
    addr_list.delete();
    for (int c = 0; c < ports_n; c++)
      for (int k = 0; k < NumIngCtr; k++) addr_list.push_back(ing_addr(c, k));
    for (int l = 0; l < ports_n; l++)
      for (int k = 0; k < NumLnkCtr; k++) addr_list.push_back(lnk_addr(l, k));
    for (int s = 0; s < cores_n; s++)
      for (int k = 0; k < NumRsqCtr; k++) addr_list.push_back(rsq_addr(s, k));
    for (int p = 0; p < ports_n; p++)
      for (int k = 0; k < NumEbmCtr; k++) addr_list.push_back(ebm_addr(p, k));
    addr_list.push_back(RegSyncErr);

    for (int core = 0; core < cores_n; core++) begin
      foreach (addr_list[a]) begin
        cmd.addr = addr_list[a];
        apb_cmd_q[core].push_back(cmd);
        cmd.addr = addr_list[a] + 12'h4;
        apb_cmd_q[core].push_back(cmd);
      end
    end
    for (int core = 0; core < cores_n; core++) begin
      n = 0;
      foreach (addr_list[a]) begin
        apb_res_t lo;
        apb_res_t hi;
        longint   value;
        apb_wait(core, lo);
        apb_wait(core, hi);
        if (lo.slverr || hi.slverr)
          fail($sformatf("core %0d counter %03h: pslverr", core, addr_list[a]));
        if (hi.rdata[31:16] != '0)
          fail($sformatf("core %0d counter %03h: HI bits 31:16 not 0", core, addr_list[a]));
        value = {hi.rdata[15:0], lo.rdata};
        if (n < NumChans * NumIngCtr) ctr_ing[core][n/NumIngCtr][n%NumIngCtr] = value;
        else if (n < NumChans * NumIngCtr + NumLinks * NumLnkCtr) begin
          int m;
          m = n - NumChans * NumIngCtr;
          ctr_lnk[core][m/NumLnkCtr][m%NumLnkCtr] = value;
          ctr_cycle[core][m/NumLnkCtr][m%NumLnkCtr] = lo.cycle;
        end else if (n < NumChans * NumIngCtr + NumLinks * NumLnkCtr + NumCores * NumRsqCtr) begin
          int m;
          m = n - NumChans * NumIngCtr - NumLinks * NumLnkCtr;
          ctr_rsq[core][m/NumRsqCtr][m%NumRsqCtr] = value;
        end else if (n < NumChans * NumIngCtr + NumLinks * NumLnkCtr + NumCores * NumRsqCtr +
                     NumChans * NumEbmCtr) begin
          int m;
          m = n - NumChans * NumIngCtr - NumLinks * NumLnkCtr - NumCores * NumRsqCtr;
          ctr_ebm[core][m/NumEbmCtr][m%NumEbmCtr] = value;
        end else ctr_sync[core] = value;
        n++;
      end
    end
  endtask

  // ==========================================================================
  // Reset and configuration
  // ==========================================================================

  // Releases on an edge well clear of the next sync pulse
  task automatic release_at_safe_cycle(logic [NumCores-1:0] cores);
    while ((cycle_i % (SyncSlots * CyclesPerSlot)) < 16 ||
           (cycle_i % (SyncSlots * CyclesPerSlot)) > SyncSlots * CyclesPerSlot - 16)
      @(posedge clk_i);
    @(posedge clk_i);
    // A constant bound keeps this loop unrolled. Verilator 5.052 keeps only the
    // last of several non-blocking writes to bits of one vector when a timed
    // process makes them in a loop with a run-time bound.
    for (int c = 0; c < NumCores; c++) begin
      if (cores[c]) begin
        core_rst_no[c] <= 1'b1;
        sync_base[c]   = int'(((cycle_i / (SyncSlots * CyclesPerSlot)) + 1) * SyncSlots);
        sync_errors[c] = 0;
      end
    end
    fe_rst_no <= 1'b1;
  endtask

  task automatic chassis_reset(int cycles);
    // Reset falls between edges, so no transfer straddles it
    @(negedge clk_i);
    core_rst_no = '0;
    fe_rst_no   = 1'b0;
    sb_chassis_reset();
    for (int c = 0; c < cores_n; c++) begin
      fabric_tally_clear(c);
      apb_cmd_q[c].delete();
    end
    wait_cycles(cycles);
    release_at_safe_cycle('1);
  endtask

  task automatic core_reset(int core, int cycles);
    @(negedge clk_i);
    core_rst_no[core] = 1'b0;
    sb_core_reset(core);
    fabric_tally_clear(core);
    wait_cycles(cycles);
    release_at_safe_cycle(8'(1 << core));
  endtask

  task automatic wait_synced();
    logic [31:0] status;
    while (slot_i < sync_base[0] + 2 || slot_i < sync_base[NumCores-1] + 2) @(posedge clk_i);
    for (int c = 0; c < cores_n; c++) begin
      apb_read(c, RegStatus, status);
      check(status[0] && status[1] == (c == 0) && int'(status[6:4]) == c, $sformatf(
            "core %0d: STATUS %08h after sync", c, status));
    end

    // Every core sends RESTART for one quiet period from its first sync
    // pulse, and each peer runs its quiet period again from the last RESTART
    // cell it hears, so traffic waits for two periods and the latency
    while (slot_i < sync_base[0] + StartQuietSlots ||
           slot_i < sync_base[NumCores-1] + StartQuietSlots)
      @(posedge clk_i);
  endtask

  task automatic set_quanta_random(int low, int high);
    for (int c = 0; c < cores_n; c++) begin
      for (int p = 0; p < ports_n; p++) begin
        quantum[c][p] = $urandom_range(high, low);
        apb_write(c, RegDrrQuantum + 12'(4 * p), 32'(quantum[c][p]));
      end
    end
  endtask

  // ==========================================================================
  // Traffic
  // ==========================================================================

  task automatic traffic_setup(pattern_e pat, real load, int min_bytes, int max_bytes);
    for (int c = 0; c < cores_n; c++)
      for (int ch = 0; ch < ports_n; ch++)
        gens[c][ch] = new(seed, pat, load, c, ch, min_bytes, max_bytes);
  endtask

  task automatic traffic_run(int slots, bit [NumCores-1:0] cores = '1);
    mqv_model_pkg::pkt_t p;
    for (int n = 0; n < slots; n++) begin
      next_slot();
      for (int c = 0; c < cores_n; c++) begin
        for (int ch = 0; ch < ports_n; ch++) begin
          if (gens[c][ch].next(slot_i + 1, p) && cores[c])
            void'(sb_offer(c, ch, p.om, p.port, p.cls, p.bytes));
        end
      end
    end
  endtask

  function automatic bit sources_empty();
    for (int c = 0; c < cores_n; c++)
    for (int ch = 0; ch < ports_n; ch++) if (src_q[c][ch].size() > 0) return 0;
    return 1;
  endfunction

  // Until everything is delivered, or nothing has moved for quiet_slots
  task automatic drain(int max_slots, int quiet_slots);
    longint last;
    int     still;
    last  = n_delivered;
    still = 0;
    for (int s = 0; s < max_slots; s++) begin
      wait_slots(8);
      if (sources_empty() && sb_outstanding() == 0) break;
      if (n_delivered != last) begin
        last  = n_delivered;
        still = 0;
      end else begin
        still += 8;
        if (still >= quiet_slots) break;
      end
    end
    wait_slots(64);
  endtask

  task automatic set_sinks(int low_pct, int high_pct);
    for (int c = 0; c < cores_n; c++)
      for (int p = 0; p < ports_n; p++) sink_ready_pct[c][p] = $urandom_range(high_pct, low_pct);
  endtask

  // ==========================================================================
  // End-of-test checks
  // ==========================================================================

  // A counter that runs every slot is compared with the tally at its read
  function automatic void check_running(longint seen, longint tally_now, longint read_cycle,
                                        string what);
    longint expected;
    expected = tally_now - (cycle_i - read_cycle) / CyclesPerSlot;
    check_range(seen, expected - 3, expected + 3, what);
  endfunction

  task automatic check_counters(bit faults, logic [6:0] irq_allowed, logic [6:0] irq_required);
    logic [31:0] irq_status;
    read_counters();
    for (int i = 0; i < cores_n; i++) begin
      for (int c = 0; c < ports_n; c++) begin
        string w;
        w = $sformatf("core %0d channel %0d", i, c);
        check_eq(ctr_ing[i][c][IngPktIn] + ctr_ing[i][c][IngDropAdmit], ing_good[i][c], {
                 w, ": ING_PKT_IN + ING_DROP_ADMIT against good packets"});
        check_eq(ctr_ing[i][c][IngDropAdmit], acc_no_tx[i][c], {
                 w, ": ING_DROP_ADMIT against packets that never left"});
        check_eq(ctr_ing[i][c][IngDropTkeep], ing_keep_err[i][c], {w, ": ING_DROP_TKEEP"});
        check_eq(ctr_ing[i][c][IngDropOversize], ing_over_err[i][c], {w, ": ING_DROP_OVERSIZE"});
      end
      for (int l = 0; l < ports_n; l++) begin
        string w;
        w = $sformatf("core %0d link %0d", i, l);
        check_eq(ctr_lnk[i][l][LnkCellsTx], tx_data_cnt[i][l], {w, ": LNK_CELLS_TX"});
        check_running(ctr_lnk[i][l][LnkIdleTx], tx_idle_cnt[i][l], ctr_cycle[i][l][LnkIdleTx], {
                      w, ": LNK_IDLE_TX"});
        check_range(ctr_lnk[i][l][LnkCellsRx], fe_data_fwd[l][i], fe_data_out[l][i], {
                    w, ": LNK_CELLS_RX"});
        check_running(ctr_lnk[i][l][LnkIdleRx], fe_idle_out[l][i], ctr_cycle[i][l][LnkIdleRx], {
                      w, ": LNK_IDLE_RX"});
        check_eq(ctr_lnk[i][l][LnkCrcErr], fe_crc_bad[l][i], {w, ": LNK_CRC_ERR"});
        check_eq(ctr_lnk[i][l][LnkMisroute], 0, {w, ": LNK_MISROUTE"});
        check_eq(ctr_lnk[i][l][LnkDown], fe_down_events[l][i], {w, ": LNK_DOWN"});
        // Stage drops of a run with TX_ENABLE changes are compared with the model
        if (!tx_gaps_ok) check_eq(ctr_lnk[i][l][LnkStageDrop], 0, {w, ": LNK_STAGE_DROP"});
      end
      for (int s = 0; s < cores_n; s++) begin
        string w;
        w = $sformatf("core %0d source %0d", i, s);
        check_range(ctr_rsq[i][s][RsqLost], fe_src_hit[s][i],
                    fe_src_hit[s][i] + fe_src_maybe[s][i], {
                    w, ": RSQ_LOST against cells lost on the way"});
        check_eq(ctr_rsq[i][s][RsqLate], 0, {w, ": RSQ_LATE"});
        check_eq(ctr_rsq[i][s][RsqDup], 0, {w, ": RSQ_DUP"});
        check_eq(ctr_rsq[i][s][RsqOutOfWindow], 0, {w, ": RSQ_OUT_OF_WINDOW"});
        check_eq(ctr_rsq[i][s][RsqNoBuffer], 0, {w, ": RSQ_NO_BUFFER"});
      end
      for (int p = 0; p < ports_n; p++) begin
        string w;
        w = $sformatf("core %0d port %0d", i, p);
        check_eq(ctr_ebm[i][p][EbmPktOut], deliv_cnt[i][p], {w, ": EBM_PKT_OUT"});
        if (faults) begin
          check(
              ctr_ebm[i][p][EbmDropGap] + ctr_ebm[i][p][EbmDropTimeout] >=
                acc_partial[i][p] + acc_collateral[i][p],
              $sformatf(
              "%s: EBM_DROP_GAP %0d + EBM_DROP_TIMEOUT %0d cover %0d packets lost in part",
              w,
              ctr_ebm[i][p][EbmDropGap],
              ctr_ebm[i][p][EbmDropTimeout],
              acc_partial[i][p] + acc_collateral[i][p]
              ));
        end else begin
          check_eq(ctr_ebm[i][p][EbmDropGap], 0, {w, ": EBM_DROP_GAP"});
          check_eq(ctr_ebm[i][p][EbmDropTimeout], 0, {w, ": EBM_DROP_TIMEOUT"});
        end
      end
      check_eq(ctr_sync[i], sync_errors[i], $sformatf("core %0d: SYNC_ERR", i));

      // Packets lost whole must have had each cell counted lost
      if (faults) begin
        longint full;
        longint counted;
        full    = 0;
        counted = 0;
        for (int p = 0; p < ports_n; p++) full += acc_full_hit[i][p];
        for (int s = 0; s < cores_n; s++)
        counted += ctr_rsq[i][s][RsqLost] + ctr_rsq[i][s][RsqNoBuffer];
        for (int l = 0; l < ports_n; l++) counted += ctr_lnk[i][l][LnkCrcErr];
        check(counted >= full, $sformatf(
              "core %0d: %0d packets lost whole, only %0d cells counted lost", i, full, counted));
      end

      // Status bits 1 to 5 follow the counters of their events
      begin
        logic [6:0] events;
        logic [6:0] may;
        events = '0;
        may    = '0;
        for (int l = 0; l < ports_n; l++) begin
          if (ctr_lnk[i][l][LnkDown] != 0) events[1] = 1'b1;
          if (ctr_lnk[i][l][LnkCrcErr] != 0) events[2] = 1'b1;
        end
        for (int s = 0; s < cores_n; s++) begin
          if (ctr_rsq[i][s][RsqLost] != 0) events[3] = 1'b1;
          if (ctr_rsq[i][s][RsqNoBuffer] != 0) may[3] = 1'b1;
        end
        for (int p = 0; p < ports_n; p++) begin
          if (ctr_ebm[i][p][EbmDropGap] != 0 || ctr_ebm[i][p][EbmDropTimeout] != 0)
            events[4] = 1'b1;
          if (ctr_ing[i][p][IngDropAdmit] != 0 || ctr_ing[i][p][IngDropTkeep] != 0 ||
              ctr_ing[i][p][IngDropOversize] != 0)
            events[5] = 1'b1;
        end
        apb_read(i, RegIrqStatus, irq_status);
        check(
            (irq_status[6:0] & ~(irq_allowed | events | may)) == '0 &&
              (irq_status[6:0] & (irq_required | events)) == (irq_required | events),
            $sformatf(
            "core %0d: IRQ_STATUS %02h, counters call for %02h, test allows %02h",
            i,
            irq_status[6:0],
            events,
            irq_allowed
            ));
      end
    end
  endtask

  task automatic compare_with_model(bit must_match);
    if (!model_valid) begin
      $display("  delay reference: skipped, a reset broke the run");
      return;
    end
    sb_model_compare(quantum, first_slot, slot_i);
    $display(
        "  delay reference: %0d cells seen, %0d predicted, %0d exact, %0d swapped within a join tie, %0d mismatched, read budget followed in %0d deferred group-slots and %0d ended stagings",
        cmp_obs, cmp_pred, cmp_strict, cmp_tie, cmp_mismatch, mdl_bud_deferred, mdl_bud_refused);
    $display(
        "  delay reference: match %0.3f%%, mean first-stage delay %0.4f slots, model %0.4f, difference %0.4f",
        sb_match_pct(), cmp_obs_mean, cmp_model_mean, cmp_obs_mean - cmp_model_mean);
    if (must_match) begin
      check_eq(cmp_mismatch, 0, "cells departing in another slot than the model's");
      check(cmp_obs == cmp_pred, $sformatf("cells seen %0d, model %0d", cmp_obs, cmp_pred));
    end
    dis_model_report(must_match);
  endtask

  // Sets up the end-of-test checks that main runs once
  function automatic void finish_checks(bit faults, logic [6:0] irq_allowed = 7'h40,
                                        logic [6:0] irq_required = 7'h00, bit must_match = 1);
    final_run          = 1;
    final_faults       = faults;
    final_irq_allowed  = irq_allowed;
    final_irq_required = irq_required;
    final_must_match   = must_match;
  endfunction

  // Grants go on until every flow holds its allowance, so the credit counts
  // are compared once none has been issued or applied for a while
  task automatic credit_settle();
    longint last;
    longint now;
    int     still;
    if (!crd_built) return;
    last  = -1;
    still = 0;
    for (int s = 0; s < 2000 && still < CreditQuietSlots; s++) begin
      next_slot();
      now = 0;
      for (int c = 0; c < cores_n; c++) now += om_grants[c] + im_applied[c];
      if (now != last) still = 0;
      else still++;
      last = now;
    end
    check(still >= CreditQuietSlots, "credits: grants still issued 2000 slots after the drain");
    for (int c = 0; c < cores_n; c++) balance_req[c] = 1;
    wait_cycles(2 * CyclesPerSlot);
  endtask

  task automatic run_final_checks();
    credit_settle();
    sb_final_accounting(final_faults);
    crd_final(final_faults);
    rep_final();
    check_counters(final_faults, final_irq_allowed, final_irq_required);
    compare_with_model(final_must_match);
    $display(
        "  packets offered %0d, accepted at ingress %0d, delivered %0d, excluded %0d (%0d of them delivered)",
        n_offered, n_arrived, n_delivered, acc_excluded, n_excluded_delivered);
    dis_final_checks();
  endtask

  task automatic finish_test();
    $display("%s: %0d passed, %0d failed", test_name, n_pass, n_fail);
    if (n_fail != 0) $fatal(1, "%s failed", test_name);
    $finish;
  endtask

  // ==========================================================================
  // Directed helpers
  // ==========================================================================

  function automatic obs_cell_t find_cell(int core, int link, int unsigned id, int index);
    obs_cell_t none;
    none.slot = -1;
    foreach (obs_q[core][link][k])
    if (obs_q[core][link][k].id == id && obs_q[core][link][k].index == index)
      return obs_q[core][link][k];
    return none;
  endfunction

  // Sends one packet on an idle chassis and checks its cells leave 7 slots
  // after its arrival, one per slot. With credits only the cells within the
  // allowance held at rest are checked here; the model times the others.
  task automatic lone_packet(int src, int chan, int om, int port, int cls, int bytes);
    int unsigned id;
    int          link;
    int          timed;
    obs_cell_t   obs;
    id    = sb_offer(src, chan, om, port, cls, bytes);
    timed = cells_of(bytes);
    if (crd_built && crd_allow[cls] < timed) timed = crd_allow[cls];
    link = (om - src + NumCores) % NumCores;
    wait_slots(20 + cells_of(bytes) + beats_of(bytes) / 4);
    if (pkts.exists(id) && pkts[id].state != PktArrived) begin
      fail($sformatf("lone packet %0d not accepted at ingress", id));
      return;
    end
    for (int c = 0; c < timed; c++) begin
      obs = find_cell(src, link, id, c);
      if (obs.slot < 0)
        fail($sformatf(
             "lone packet %0d (%0d bytes, %0d to %0d): cell %0d never left", id, bytes, src, om, c
             ));
      else
        check_eq(obs.slot - obs.arrival, 7 + c, $sformatf(
                 "lone packet %0d (%0d bytes, %0d to %0d) cell %0d first-stage delay",
                 id,
                 bytes,
                 src,
                 om,
                 c
                 ));
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // Traffic, load and packet lengths of the short CI traffic tests
  function automatic void traffic_params(string name, output pattern_e pat, output real load,
                                         output int min_bytes, output int max_bytes);
    pat       = PatUniform;
    min_bytes = 64;
    max_bytes = 1500;
    case (name)
      "ci_uniform_30": load = 0.3;
      "ci_uniform_70": load = 0.7;
      "ci_uniform_95": begin
        load      = 0.95;
        max_bytes = 9600;
      end
      "ci_bursty_30": begin
        pat  = PatBursty;
        load = 0.3;
      end
      "ci_bursty_60": begin
        pat       = PatBursty;
        load      = 0.6;
        min_bytes = 40;
        max_bytes = 4000;
      end
      default: begin
        pat  = PatTransDiag;
        load = 0.3;
      end
    endcase
  endfunction

  task automatic test_traffic(pattern_e pat, real load, int min_bytes, int max_bytes);
    set_sinks(60, 100);
    set_quanta_random(64, 1200);
    commit_all();
    traffic_setup(pat, load, min_bytes, max_bytes);
    first_slot = slot_i;
    traffic_run(run_slots);
    drain(20_000, 3_000);
    finish_checks(0);
  endtask

  task automatic test_measure(pattern_e pat, real load);
    pwr_measure_start(pat, load);
    set_sinks(100, 100);
    commit_all();
    traffic_setup(pat, load, 64, 1500);
    first_slot = slot_i;
    win_first  = slot_i + warm_slots;
    win_end    = slot_i + warm_slots + measure_slots;
    traffic_run(warm_slots + measure_slots);
    drain(40_000, 3_000);

    // Bank sleep lets a cell leave a few slots late, which the power report
    // bounds, so only runs without it compare departure slots exactly
    finish_checks(0, 7'h40, 7'h00, !pwr_targets);
  endtask

  // Targets of the measurement run, after the model comparison. The delay
  // target is held against the model without the read budget, because the
  // target bounds the delay that the core adds, deferrals included.
  function automatic void measure_report();
    real    offered_pct;
    longint deferred;
    longint refused;
    offered_pct = (win_offered_bytes == 0) ? 100.0 :
        100.0 * real'(win_delivered_bytes) / real'(win_offered_bytes);
    cmp_free_mean = cmp_model_mean;
    if (model_valid) sb_model_compare(quantum, first_slot, slot_i, 1, 0);
    bud_counts(win_first, win_end, deferred, refused);
    $display(
        "  measured: offered %0d bytes, delivered %0.3f%%, mean first-stage delay %0.4f slots against model %0.4f (%0.4f following the read budget), %0d out of order, %0d duplicated",
        win_offered_bytes, offered_pct, cmp_obs_mean, cmp_free_mean, cmp_model_mean, n_order,
        n_dup);
    $display("  measured: read budget deferred %0d group-slots and refused a pick in %0d stagings in the window",
             deferred, refused);
    if (measure_small) begin
      crd_ctrl_report();
      return;
    end
    check(offered_pct >= 99.0, $sformatf(
          "target: delivered %0.3f%% of offered, need 99%%", offered_pct));
    check(cmp_obs_mean <= 1.1 * cmp_free_mean && cmp_obs_mean >= 0.9 * cmp_free_mean, $sformatf(
          "target: mean first-stage delay %0.4f not within 10%% of the model's %0.4f",
          cmp_obs_mean,
          cmp_free_mean
          ));
    pwr_measure_report();
  endfunction

  task automatic test_latency();
    set_sinks(100, 100);
    credit_settle();
    for (int s = 0; s < cores_n; s++) begin
      for (int k = 0; k < cores_n; k++)
      lone_packet(s, (s + k) % NumChans, (s + k) % NumCores, k, k % NumCls, 64 + 37 * k);
    end
    // Multi-cell packets leave in consecutive slots
    lone_packet(2, 5, 6, 1, 0, 5 * PayloadBytes);
    lone_packet(7, 0, 7, 7, 3, MaxPktBytes);
    lone_packet(4, 3, 1, 2, 1, 3 * PayloadBytes + 1);
    drain(2_000, 500);
    finish_checks(0);
  endtask

  task automatic test_lengths();
    int lengths[$];
    int n;
    int max_cells;
    max_cells = MaxPktCellsOf();
    lengths   = {1, 2, 3, 4, 5, 6};
    for (int b = 1; b <= beats_of(MaxPktBytes); b++) begin
      lengths.push_back(b * BeatBytes - 1);
      lengths.push_back(b * BeatBytes);
      if (b * BeatBytes + 1 <= MaxPktBytes) lengths.push_back(b * BeatBytes + 1);
    end
    for (int c = 1; c <= max_cells; c++) begin
      lengths.push_back(c * PayloadBytes - 1);
      lengths.push_back(c * PayloadBytes);
      if (c * PayloadBytes + 1 <= MaxPktBytes) lengths.push_back(c * PayloadBytes + 1);
    end
    lengths.push_back(MaxPktBytes);
    set_sinks(100, 100);
    commit_all();
    first_slot = slot_i;

    // Every length from every core, over all channels and destinations
    n = 0;
    foreach (lengths[k]) begin
      int src;
      src = k % NumCores;
      void'(sb_offer(
          src,
          (n / NumCores) % NumChans,
          (n / 3) % NumCores,
          (n / 5) % NumChans,
          n % NumCls,
          lengths[k]
      ));
      n++;
      if (k % 16 == 15) wait_slots(60);
    end
    // Cell boundaries back to back on one channel to one VOQ
    for (int c = 1; c <= max_cells; c++) begin
      void'(sb_offer(5, 2, 3, 6, 1, c * PayloadBytes - 1));
      void'(sb_offer(5, 2, 3, 6, 1, c * PayloadBytes));
      if (c * PayloadBytes + 1 <= MaxPktBytes) void'(sb_offer(5, 2, 3, 6, 1, c * PayloadBytes + 1));
    end
    drain(20_000, 2_000);
    finish_checks(0);
  endtask

  function automatic int MaxPktCellsOf();
    return cells_of(MaxPktBytes);
  endfunction

  task automatic test_ingress_drops();
    int            chan;
    longint        stall_before[NumCores][NumChans];
    logic   [31:0] irq_status;

    set_sinks(100, 100);
    commit_all();
    first_slot = slot_i;
    foreach (src_stall_cycles[c, ch]) stall_before[c][ch] = src_stall_cycles[c][ch];

    // tkeep and length faults between good packets, on every core
    for (int c = 0; c < cores_n; c++) begin
      chan = (c * 3) % NumChans;
      void'(sb_offer(c, chan, (c + 1) % NumCores, 1, 0, 300));
      void'(sb_offer(c, chan, (c + 1) % NumCores, 1, 0, 500, ErrKeepMid, 2));
      void'(sb_offer(c, chan, (c + 1) % NumCores, 1, 0, 200));
      void'(sb_offer(c, chan, (c + 2) % NumCores, 2, 1, 130, ErrKeepHole));
      void'(sb_offer(c, chan, (c + 2) % NumCores, 2, 1, 64, ErrKeepZero));
      void'(sb_offer(c, chan, (c + 2) % NumCores, 2, 1, 1));
      void'(sb_offer(c, chan, (c + 3) % NumCores, 3, 2, MaxPktBytes + 1, ErrOversize));
      void'(sb_offer(c, chan, (c + 3) % NumCores, 3, 2, MaxPktBytes));
      void'(sb_offer(c, chan, (c + 3) % NumCores, 3, 2, MaxPktBytes + 64, ErrOversize));
      void'(sb_offer(c, chan, (c + 4) % NumCores, 4, 3, 12_000, ErrOversize));
      void'(sb_offer(c, chan, (c + 4) % NumCores, 4, 3, 1000, ErrKeepMid, 0));
      void'(sb_offer(c, chan, (c + 4) % NumCores, 4, 3, 64, ErrKeepHole));
      void'(sb_offer(c, chan, (c + 4) % NumCores, 4, 3, 77));
    end
    drain(2_000, 500);
    for (int c = 0; c < cores_n; c++) begin
      chan = (c * 3) % NumChans;
      check_eq(src_stall_cycles[c][chan] - stall_before[c][chan], 0, $sformatf(
               "core %0d channel %0d: cycles with tready low around dropped packets", c, chan));
    end

    // Admission: a one-cell VOQ threshold on class 3 of core 6; a second
    // packet for the VOQ that starts while the first is still arriving is
    // refused on its first beat.
    apb_write(6, RegVoqThresh + 12'hC, 32'd1);
    commit_all();
    void'(sb_offer(6, 0, 2, 5, 3, MaxPktBytes));
    wait_cycles(40);
    void'(sb_offer(6, 1, 2, 5, 3, 2000));
    void'(sb_offer(6, 2, 2, 5, 3, 700));
    // The 40-cell packet leaves at the pace of its grants, so the last packet
    // waits until the VOQ is empty again
    drain(2_000, 500);
    void'(sb_offer(6, 1, 2, 5, 3, 480));
    drain(2_000, 500);
    sb_final_accounting(0);
    for (int ch = 1; ch <= 2; ch++)
      check_eq(acc_no_tx[6][ch], 1, $sformatf("admission drops on core 6 channel %0d", ch));
    check_eq(acc_no_tx[6][0], 0, "admission drops on core 6 channel 0");
    finish_checks(0, 7'h40, 7'h00);
    for (int c = 0; c < cores_n; c++) begin
      apb_read(c, RegIrqStatus, irq_status);
      check(irq_status[5], $sformatf("core %0d: IRQ_STATUS bit 5 not set by ingress drops", c));
    end
  endtask

  task automatic test_crc();
    set_sinks(100, 100);
    apb_write_all(RegReasmTimeout, 32'd200);
    commit_all();
    traffic_setup(PatUniform, 0.3, 64, 1200);
    first_slot = slot_i;
    traffic_run(400);

    // Corrupt single, first and middle cells, an IDLE cell and a framing cut
    fe_corrupt_sel[1][3]  = HitSingle;
    fe_corrupt_data[1][3] = 2;
    fe_corrupt_sel[2][5]  = HitMiddle;
    fe_corrupt_data[2][5] = 2;
    fe_corrupt_sel[6][0]  = HitFirst;
    fe_corrupt_data[6][0] = 1;
    fe_corrupt_idle[4][4] = 3;
    fe_truncate[7][2]     = 1;
    traffic_run(600);
    check(
        fe_corrupt_data[1][3] == 0 && fe_corrupt_data[2][5] == 0 && fe_corrupt_data[6][0] == 0 &&
          fe_corrupt_idle[4][4] == 0 && fe_truncate[7][2] == 0,
        "every requested corruption was made");

    // Light random corruption, then clean traffic so every hole is skipped
    fe_corrupt_ppm = 300;
    traffic_run(1000);
    fe_corrupt_ppm = 0;
    traffic_run(600);
    drain(6_000, 1_500);
    finish_checks(1, 7'h40, 7'h00);
  endtask

  // Every outage restarts the static pair of its link at both ends, so the
  // losses and counters are those of a link-up restart
  task automatic test_link_down();
    rst_begin();
    set_sinks(80, 100);
    apb_write_all(RegReasmTimeout, 32'd300);
    commit_all();
    traffic_setup(PatUniform, 0.4, 64, 2000);
    first_slot = slot_i;
    traffic_run(300);

    // PHY down on one output, a black hole on another, then a CRC burst
    rst_link_up(6, 3);
    rst_link_up(2, 0);
    fe_down_from[3][6] = slot_i + 20;
    fe_down_to[3][6]   = slot_i + 80;
    fe_drop_from[5][1] = slot_i + 30;
    fe_drop_to[5][1]   = slot_i + 90;
    fe_down_from[0][2] = slot_i + 40;
    fe_down_to[0][2]   = slot_i + 41;
    fe_drop_from[0][2] = slot_i + 40;
    fe_drop_to[0][2]   = slot_i + 100;
    traffic_run(200);
    // Six bad cells in a row take the link down on the fourth
    rst_link_up(4, 2);
    fe_corrupt_cells[2][4] = 6;
    traffic_run(200);

    // Good DATA cells between the bad IDLE cells may keep this link up, so
    // its restart is expected only if the link went down
    fe_corrupt_idle[6][7] = 5;
    traffic_run(800);
    drain(6_000, 1_500);
    if (fe_down_events[6][7] != 0) begin
      rst_expect(7, 1, 1, 1);
      rst_expect(1, 7, 1, 1);
    end
    $display("  link 6 of core 7 seen down %0d times", fe_down_events[6][7]);
    check_eq(fe_down_events[3][6], 1, "fabric: link 3 of core 6 seen down once");
    check_eq(fe_down_events[0][2], 1, "fabric: link 0 of core 2 seen down once");
    check_eq(fe_down_events[2][4], 1, "fabric: link 2 of core 4 seen down once");
    check_eq(fe_down_events[5][1], 0, "fabric: black hole on link 5 of core 1 keeps it up");
    rst_final();

    // The delay and row models know no pair restart, so they only report
    compare_with_model(0);
  endtask

  task automatic test_reset_chassis();
    logic [31:0] value;
    set_sinks(70, 100);
    commit_all();
    traffic_setup(PatUniform, 0.5, 64, 3000);
    traffic_run(600);

    // Reset in mid-traffic; sources keep presenting and an APB read of ID waits
    // Reset falls between edges, so no transfer straddles it
    @(negedge clk_i);
    core_rst_no = '0;
    fe_rst_no   = 1'b0;
    sb_chassis_reset();
    for (int c = 0; c < cores_n; c++) begin
      fabric_tally_clear(c);
      apb_cmd_q[c].delete();
      for (int p = 0; p < ports_n; p++) quantum[c][p] = 240;
    end
    traffic_run(10);
    for (int c = 0; c < cores_n; c++) begin
      apb_cmd_t cmd;
      cmd.write = 0;
      cmd.addr  = RegId;
      cmd.data  = '0;
      apb_cmd_q[c].push_back(cmd);
    end
    release_at_safe_cycle('1);
    for (int c = 0; c < cores_n; c++) begin
      apb_res_t res;
      apb_wait(c, res);
      check_eq(res.rdata, IdValue, $sformatf("core %0d: ID read held through reset", c));
    end
    first_slot = slot_i;
    traffic_run(800);
    drain(10_000, 2_000);
    finish_checks(0, 7'h40, 7'h00, 0);
    apb_read(0, RegId, value);
    check_eq(value, IdValue, "ID after the run");
  endtask

  task automatic test_reset_core(int victim);
    longint        delivered_before;
    logic   [31:0] value;
    set_sinks(70, 100);
    apb_write_all(RegReasmTimeout, 32'd300);
    commit_all();
    traffic_setup(PatUniform, 0.4, 64, 2000);
    traffic_run(600);
    delivered_before = n_delivered;

    // One core alone, in mid-traffic, with an APB access held across it
    @(negedge clk_i);
    core_rst_no[victim] = 1'b0;
    sb_core_reset(victim);
    fabric_tally_clear(victim);
    apb_cmd_q[victim].delete();
    traffic_run(5);
    begin
      apb_cmd_t cmd;
      cmd.write = 0;
      cmd.addr  = RegStatus;
      cmd.data  = '0;
      apb_cmd_q[victim].push_back(cmd);
    end
    release_at_safe_cycle(8'(1 << victim));
    begin
      apb_res_t res;
      apb_wait(victim, res);
      check(!res.slverr && res.rdata[6:4] == 3'(victim), $sformatf(
            "core %0d: STATUS read held through reset %08h", victim, res.rdata));
    end
    traffic_run(1000);
    drain(10_000, 2_000);

    // Only integrity is promised after a lone reset in this release
    check_eq(n_dup, 0, "duplicated deliveries");
    check_eq(n_corrupt, 0, "corrupt or unknown deliveries");
    check_eq(n_order, 0, "out-of-order deliveries");
    sb_final_accounting(1, 1);
    $display(
        "  packets offered %0d, delivered %0d (%0d before the reset), excluded %0d (%0d of them delivered)",
        n_offered, n_delivered, delivered_before, acc_excluded, n_excluded_delivered);
    apb_read(victim, RegId, value);
    check_eq(value, IdValue, "ID of the reset core after the run");
  endtask

  task automatic test_registers();
    logic [31:0] value;
    // Identity, status and an address outside the map
    for (int c = 0; c < cores_n; c++) begin
      apb_read(c, RegId, value);
      check_eq(value, IdValue, $sformatf("core %0d: ID", c));
      apb_write(c, RegId, 32'h1234_5678);
      apb_read(c, RegId, value);
      check_eq(value, IdValue, $sformatf("core %0d: ID after a write", c));
      apb_read(c, 12'h0FC, value, 1);
      apb_write(c, 12'hFFC, 32'h0, 1);
    end

    // Shadow registers read back, reset values
    apb_read(1, RegVoqThresh, value);
    check_eq(value[13:0], 1024, "VOQ_THRESH[0] reset");
    apb_read(1, RegSharedThresh + 12'hC, value);
    check_eq(value[13:0], 6144, "SHARED_THRESH[3] reset");
    apb_read(1, RegLossTimeout, value);
    check_eq(value[9:0], 48, "LOSS_TIMEOUT reset");
    apb_read(1, RegLinkErr, value);
    check_eq(value[11:0], 12'h404, "LINK_ERR reset");
    apb_write(1, RegDrrQuantum + 12'h8, 32'd999);
    apb_read(1, RegDrrQuantum + 12'h8, value);
    check_eq(value[13:0], 999, "DRR_QUANTUM[2] shadow read back");
    quantum[1][2] = 999;

    // Commit raises status bit 6 and, when enabled, the interrupt
    apb_write(1, RegIrqEnable, 32'h40);
    apb_write(1, RegCommit, 32'h0);
    wait_slots(3);
    apb_read(1, RegIrqStatus, value);
    check(value[6], "IRQ_STATUS bit 6 after a commit");
    check(irq_i[1], "irq_o with bit 6 enabled");
    check(!irq_i[0], "irq_o of a core with nothing enabled");
    apb_write(1, RegIrqStatus, 32'h40);
    wait_cycles(4);
    apb_read(1, RegIrqStatus, value);
    check(!value[6], "IRQ_STATUS bit 6 cleared by writing 1");
    check(!irq_i[1], "irq_o falls after the clear");

    // A pulse at phase 0 of slot 64 of the period is off schedule, and so is
    // the next regular pulse, which finds the low slot bits at 64.
    do @(posedge clk_i); while (phase_i != 2 || (slot_i + 1) % SyncSlots != SyncSlots / 2);
    sync_extra_o <= 1'b1;
    @(posedge clk_i);
    sync_extra_o <= 1'b0;
    for (int c = 0; c < cores_n; c++) sync_errors[c] += 2;
    wait_slots(SyncSlots + 4);
    for (int c = 0; c < cores_n; c++) begin
      apb_read(c, RegIrqStatus, value);
      check(value[0], $sformatf("core %0d: IRQ_STATUS bit 0 after an off-schedule pulse", c));
      apb_write(c, RegIrqStatus, 32'h01);
    end
    // The realigned cores no longer match the chassis slot count
    for (int c = 0; c < cores_n; c++) sync_base[c] = 0;

    // Traffic still flows after the realignment
    first_slot = slot_i;
    traffic_setup(PatUniform, 0.2, 64, 600);
    traffic_run(300);
    drain(4_000, 1_000);
    finish_checks(0, 7'h41, 7'h00, 0);
  endtask

  // Discharge tests
  `include "dv/tb/mqv_tb_dis_tests.sv"
  `include "dv/tb/mqv_tb_power_tests.sv"
  `include "dv/tb/mqv_tb_credit_tests.sv"
  `include "dv/tb/mqv_tb_restart_tests.sv"
  `include "dv/tb/mqv_tb_egress_tests.sv"
  `include "dv/tb/mqv_tb_lost_tests.sv"
  `include "dv/tb/mqv_tb_bank_tests.sv"
  `include "dv/tb/mqv_tb_master_tests.sv"
  `include "dv/tb/mqv_tb_report_tests.sv"

  // ==========================================================================
  // Measurement on the small egress buffer
  // ==========================================================================

  // Cells appended toward a port at every IM, less those that reached its
  // egress buffer or were lost on the way
  function automatic longint port_appended(int om, int port);
    longint total;
    total = 0;
    for (int x = 0; x < cores_n; x++)
      for (int c = 0; c < NumCls; c++) total += im_appended[x][crd_index(om, port, c)];
    return total;
  endfunction

  function automatic longint port_settled(int om, int port);
    longint total;
    total = 0;
    for (int x = 0; x < cores_n; x++)
      for (int c = 0; c < NumCls; c++)
        total += om_arrived[om][crd_index(x, port, c)] + om_lost[om][crd_index(x, port, c)];
    return total;
  endfunction

  // The check of crd_progress_run at any load. A port counts as backlogged
  // in a window when a cell appended before the previous window began has
  // still not arrived, and such a port must receive a cell in the window.
  task automatic backlog_progress_run(int slots);
    longint appended_before[NumCores][NumChans];
    longint arrived_before [NumCores][NumChans];
    longint bytes_before   [NumCores][NumChans];
    bit     backlog        [NumCores][NumChans];
    longint windows;
    longint checked;
    windows = 0;
    checked = 0;
    for (int c = 0; c < cores_n; c++)
      for (int p = 0; p < ports_n; p++) appended_before[c][p] = port_appended(c, p);
    for (int n = 0; n < slots / CrdProgressSlots; n++) begin
      for (int c = 0; c < cores_n; c++) begin
        for (int p = 0; p < ports_n; p++) begin
          arrived_before[c][p]  = crd_port_arrived(c, p);
          bytes_before[c][p]    = deliv_bytes[c][p];
          backlog[c][p]         = appended_before[c][p] > port_settled(c, p) &&
              sink_ready_pct[c][p] > 0;
          appended_before[c][p] = port_appended(c, p);
        end
      end
      crd_window_mark(slot_i);
      traffic_run(CrdProgressSlots);
      windows++;
      for (int c = 0; c < cores_n; c++) begin
        for (int p = 0; p < ports_n; p++) begin
          if (!backlog[c][p]) continue;
          checked++;
          check(crd_port_arrived(c, p) > arrived_before[c][p], $sformatf(
                "core %0d port %0d: backlogged, no cell received in slots %0d to %0d", c, p,
                slot_i - CrdProgressSlots, slot_i));
          if (crd_port_arrived(c, p) == arrived_before[c][p]) begin
            $display("    host port %0d of core %0d: tready %0d%%, %0d bytes sent to the host in the window",
                     p, c, sink_ready_pct[c][p], deliv_bytes[c][p] - bytes_before[c][p]);
            crd_starve_show(c, p, slot_i);
          end
        end
      end
    end
    $display("  measured: %0d windows of %0d slots, %0d port windows backlogged and checked",
             windows, CrdProgressSlots, checked);
  endtask

  // Small egress buffer: random host backpressure and the progress check of
  // every backlogged port over the measured slots
  task automatic test_measure_small(pattern_e pat, real load);
    if (pat == PatTransDiag) dis_prepare();
    set_sinks(SmallReadyLow, 100);
    apb_write_all(RegReasmTimeout, 32'd4095);
    commit_all();
    traffic_setup(pat, load, 64, 1500);
    first_slot = slot_i;
    win_first  = slot_i + warm_slots;
    win_end    = slot_i + warm_slots + measure_slots;
    traffic_run(warm_slots);
    backlog_progress_run(measure_slots);
    drain(40_000, 3_000);
    crd_expect_built();
    finish_checks(0);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    string    pattern;
    real      load;
    pattern_e traffic_pat;
    real      traffic_load;
    int       traffic_min;
    int       traffic_max;

    tally_reset();
    sb_init();
    fabric_defaults();
    dis_defaults();
    for (int c = 0; c < NumCores; c++) begin
      fabric_tally_clear(c);
      sync_base[c]   = 0;
      sync_errors[c] = 0;
      for (int p = 0; p < NumChans; p++) begin
        quantum[c][p]           = 240;
        sink_ready_pct[c][p]    = 100;
        src_stall_cycles[c][p]  = 0;
        src_stall_run[c][p]     = 0;
        src_stall_longest[c][p] = 0;
      end
    end
    core_rst_no  = '1;
    arbiter_en_o = NumCores'(1) << arb_core;
    cores_n      = NumCores;
    ports_n      = NumChans;
    final_run    = 0;
    src_gap_pct  = 0;
    tx_gaps_ok   = 0;
    sync_en_o    = 1'b1;
    sync_extra_o = 1'b0;
    fe_rst_no    = 1'b0;

    if (!$value$plusargs("test=%s", test_name)) test_name = "ci_uniform_30";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("slots=%d", run_slots)) run_slots = 1500;
    if (!$value$plusargs("gap=%d", src_gap_pct)) src_gap_pct = 10;
    if (!$value$plusargs("warm=%d", warm_slots)) warm_slots = WarmSlots;
    if (!$value$plusargs("measured=%d", measure_slots)) measure_slots = MeasureSlots;
    measure_small = EbufCells < 4096;
    void'($urandom(seed));
    $display("%s: seed %0d, %0d slots", test_name, seed, run_slots);

    // Watchdog in cycles, generous for the drain
    if (test_name == "measure")
      watchdog_cycles = 64'(warm_slots + measure_slots + 60_000) * CyclesPerSlot;
    else watchdog_cycles = 64'(run_slots + 40_000) * CyclesPerSlot;
    if ($test$plusargs("watchdog")) void'($value$plusargs("watchdog=%d", watchdog_cycles));

    // Fabric latency is fixed for the run: 4 slots on the first hop, 4 to 36
    // on the second, so links differ by up to 32 slots and none exceeds 40
    fe_first_hop_slots = 4;
    fabric_skew(4, MaxSkew);

    // Reset falls just after time 0, so every core sees an edge of it
    #1 core_rst_no = '0;

    wait_cycles(10);
    release_at_safe_cycle('1);
    egr_early(test_name);
    bank_early(test_name);
    lost_early(test_name);
    wait_synced();

    // Each test task is called from one place only, because every call site
    // gets its own inlined copy in the generated model
    case (test_name)
      "ci_uniform_30", "ci_uniform_70", "ci_uniform_95", "ci_bursty_30", "ci_bursty_60",
          "ci_transdiag_30": begin
        traffic_params(test_name, traffic_pat, traffic_load, traffic_min, traffic_max);
        test_traffic(traffic_pat, traffic_load, traffic_min, traffic_max);
      end
      "measure": begin
        if (!$value$plusargs("pattern=%s", pattern)) pattern = "uniform";
        if (!$value$plusargs("load=%f", load)) load = 0.5;
        $display("measure: %s traffic at load %0.2f, %0d warm-up and %0d measured slots%s",
                 pattern, load, warm_slots, measure_slots,
                 measure_small ? $sformatf(", %0d-cell egress buffer", EbufCells) : "");
        pwr_measure_links(pattern);
        // transdiag_free provisions credits so that they never bind
        if (measure_small) begin
          test_measure_small(pattern == "bursty" ? PatBursty :
                             pattern == "transdiag" ? PatTransDiag : PatUniform, load);
        end else if (pattern == "transdiag" || pattern == "transdiag_free") begin
          run_slots    = warm_slots + measure_slots;
          dis_crd_free = pattern == "transdiag_free";
          pwr_measure_start(PatTransDiag, load);
          test_dis_transdiag(load, warm_slots);
        end else begin
          test_measure(pattern == "bursty" ? PatBursty : PatUniform, load);
        end
        pwr_measure_wait();
        if (measure_small) crd_read_ctrl_cells(load);
        pwr_measure_wake();
      end
      "dir_latency":                 test_latency();
      "dir_lengths":                 test_lengths();
      "dir_ingress_drops":           test_ingress_drops();
      "dir_crc":                     test_crc();
      "dir_link_down":               test_link_down();
      "dir_registers":               test_registers();
      "reset_chassis":               test_reset_chassis();
      "reset_core", "reset_arbiter", "dis_reset_arbiter", "dis_reset_order", "rst_quiet",
          "rst_reserve",
          "rst_link_short", "rst_link_long", "rst_crc_rate", "rst_crc_burst", "rst_dis_drop",
          "rst_core", "rst_arb", "rst_reset_down", "rst_fabric", "pwr_reset":
      rst_select(test_name);
      "pwr_banks", "pwr_banks_burst", "pwr_regs", "pwr_sleep_uniform", "pwr_sleep_arbiter", "pwr_sleep_oneway",
          "pwr_sleep_rx", "pwr_sleep_rxdown":
      pwr_select(test_name);
      "crd_small_uniform", "crd_small_bursty", "crd_small_transdiag", "crd_stall", "crd_one_om",
          "crd_short_pkts", "crd_deep_voq", "crd_dis_skew", "crd_fill", "crd_lost_grant",
          "crd_td_free":
      crd_select(test_name);
      "crd_lend_stall", "crd_nobuf_stall", "crd_lost_tail", "crd_lost_64", "pwr_banks_nogrant",
          "egr_short_rate":
      egr_select(test_name);
      "crd_lost_tail_allow", "crd_lost_owner", "crd_lost_crc", "crd_lost_64_allow",
          "crd_lost_busy_pair", "crd_lost_end", "crd_lost_end_allow", "crd_lost_end_first",
          "crd_lost_end_restart", "crd_lost_end_open":
      lost_select(test_name);
      "pwr_banks_mixed", "pwr_banks_random", "pwr_banks_idle_burst", "pwr_banks_six_burst",
          "pwr_banks_six_held", "pwr_banks_wake_sweep", "pwr_banks_six_stage", "pwr_banks_six_off",
          "pwr_banks_gather_static", "pwr_banks_gather_stage":
      bank_select(test_name);
      "egr_prio_mix", "egr_tready_edge", "egr_short_all": mst_select(test_name);
      "rpt_restart_flush", "rpt_busy_voq", "rpt_owner_64", "rpt_settle_same":
      report_select(test_name);
      default:                       dis_select(test_name);
    endcase
    if (final_run) run_final_checks();

    // A cell that credits held back departs later than the model without
    // credit rules, which crd_free_target compared last
    if (test_name == "measure" && dis_crd_free)
      $display("  measured: %0d of %0d cells depart in another slot than the model without credit rules",
               cmp_mismatch, cmp_obs);
    if (test_name == "measure" && !dis_measure_on) measure_report();
    finish_test();
  end

  always @(posedge clk_i) begin
    if (cycle_i > watchdog_cycles) begin
      fail($sformatf("watchdog: %0d cycles", watchdog_cycles));
      finish_test();
    end
  end

endmodule
