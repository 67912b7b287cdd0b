// ============================================================================
// mqv_ecs.sv : egress credit scheduler, flow counts and grant messages
// ============================================================================

module mqv_ecs
  import mqv_pkg::*;
#(
    parameter mqv_cfg_t Cfg = MqvDefaultCfg,
    localparam int unsigned NumCores = Cfg.NumCores,
    localparam int unsigned NumLinks = Cfg.NumLinks,
    localparam int unsigned NumPorts = Cfg.NumPorts,
    localparam int unsigned RelLanes = 2,
    localparam int unsigned DropLanes = 2,
    localparam int unsigned LostBits = $clog2(Cfg.WindowCells) + 1,
    localparam int unsigned CellCountBits = $clog2(Cfg.EbufCells + 1),
    localparam int unsigned LentBits = $clog2(LendCells + 1)
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  mqv_credit_cfg_t                                        ccfg_i,
    input  core_id_t                                               core_id_i,
    input  logic                                                   slot_start_i,
    // Per-peer restart
    input  logic            [     NumCores-1:0]                    peer_restart_i,
    input  logic            [     NumCores-1:0]                    peer_quiet_i,
    // Request intake
    input  logic            [     NumLinks-1:0]                    rx_hdr_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the type, src and request field of a header are read
    input  mqv_hdr_t        [     NumLinks-1:0]                    rx_hdr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  mqv_credit_msg_t                                        int_req_i,
    // Grant fields, one per source
    output mqv_credit_msg_t [     NumCores-1:0]                    gnt_o,
    input  logic            [     NumCores-1:0]                    tx_sent_i,
    output logic            [     NumCores-1:0]                    wake_o,
    // Resequencer
    input  logic            [     NumLinks-1:0]                    acc_valid_i,
    input  mqv_acc_ev_t     [     NumLinks-1:0]                    acc_i,
    input  logic            [     NumCores-1:0]                    lost_valid_i,
    input  logic            [     NumCores-1:0][     LostBits-1:0] lost_cells_i,
    input  logic            [     RelLanes-1:0]                    rel_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Payload address, length and skip count of a release are not needed
    input  mqv_rel_cell_t   [     RelLanes-1:0]                    rel_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  pair_seq_t       [     NumCores-1:0]                    head_i,
    input  logic            [     NumCores-1:0]                    drained_i,
    input  logic            [     NumCores-1:0]                    report_valid_i,
    input  mqv_report_t     [     NumCores-1:0]                    report_i,
    input  logic            [     NumCores-1:0]                    restart_wait_i,
    // Egress buffer
    input  logic            [     NumPorts-1:0]                    out_free_i,
    input  logic            [    DropLanes-1:0]                    drop_free_i,
    input  port_id_t        [    DropLanes-1:0]                    drop_port_i,
    input  logic                                                   timeout_valid_i,
    input  mqv_flow_t                                              timeout_flow_i,
    input  logic            [CellCountBits-1:0]                    ebuf_free_i,
    // Grants and space
    output mqv_grant_t      [     NumPorts-1:0][              1:0] grant_o,
    output logic            [     NumCores-1:0][CellCountBits-1:0] inflight_o,
    output logic            [     NumPorts-1:0][CellCountBits-1:0] port_used_o,
    output logic            [     NumPorts-1:0][     LentBits-1:0] port_lent_o,
    output logic            [CellCountBits-1:0]                    free_o,
    output mqv_ecs_ev_t                                            ev_o
);

  localparam int unsigned NumFlows = NumVoqs;
  localparam int unsigned FlowBits = $clog2(NumFlows);
  localparam int unsigned TotalBits = CellCountBits + 2;
  localparam int unsigned UnreleasedBits = $clog2(Cfg.WindowCells) + 2;
  localparam int unsigned ReleasedBits = $clog2(RelLanes + 1);

  typedef logic [CreditCountBits-1:0] msg_count_t;
  typedef logic [CreditEntryBits-1:0] entry_t;
  typedef logic [FlowBits-1:0] flow_idx_t;
  typedef logic [CellCountBits-1:0] cells_t;

  // ==========================================================================
  // Flow table, index {source, port, class}
  // ==========================================================================

  msg_count_t   [NumFlows-1:0] heard_q;
  msg_count_t   [NumFlows-1:0] granted_q;
  msg_count_t   [NumFlows-1:0] sent_q;
  logic         [NumFlows-1:0] mark_old_q;
  logic         [NumFlows-1:0] mark_new_q;
  stamp_count_t [NumFlows-1:0] expect_q;
  logic         [NumFlows-1:0] open_q;

  // ==========================================================================
  // Slot phases
  // ==========================================================================

  logic                        take_q;
  logic                        choose_q;
  logic                        second_q;
  logic                        apply_q;
  logic                        loaded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q   <= 1'b0;
      choose_q <= 1'b0;
      second_q <= 1'b0;
      apply_q  <= 1'b0;
      loaded_q <= 1'b0;
    end else begin
      take_q   <= slot_start_i;
      choose_q <= take_q;
      second_q <= choose_q;
      apply_q  <= second_q;
      if (second_q) begin
        loaded_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Per-peer restart
  // ==========================================================================

  // A pulse clears the source's state one cycle later, after the events of
  // the pulse cycle. Requests, sent reports and grants of the source are
  // ignored from the cycle after the pulse until its quiet period ends.
  // Losses, releases and reports of the source are ignored through the
  // resequencer's restart wait, because its flush of the old window can
  // outlast the quiet period.
  logic [NumCores-1:0] restart_q;
  logic [NumCores-1:0] hold;
  logic [NumCores-1:0] hold_old;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_q <= '0;
    end else begin
      restart_q <= peer_restart_i;
    end
  end

  assign hold     = peer_quiet_i | restart_q;
  assign hold_old = hold | restart_wait_i;

  // ==========================================================================
  // Request intake
  // ==========================================================================

  // Source x is heard on its static path, RX link (i - x) mod 8, or
  // internally when x is this core. One source gives at most one request in
  // four cycles, so the held count already includes the previous one.
  logic       [NumCores-1:0] src_hdr_valid;
  mqv_hdr_t   [NumCores-1:0] src_hdr;
  logic       [NumCores-1:0] req_valid_d;
  entry_t     [NumCores-1:0] req_entry_d;
  msg_count_t [NumCores-1:0] req_count_d;
  msg_count_t [NumCores-1:0] req_delta_d;
  logic       [NumCores-1:0] req_take_q;
  logic       [NumCores-1:0] req_repeat_q;
  logic       [NumCores-1:0] req_stale_q;
  entry_t     [NumCores-1:0] req_entry_q;
  msg_count_t [NumCores-1:0] req_count_q;

  always_comb begin
    for (int unsigned x = 0; x < NumCores; x++) begin
      link_id_t link;
      link             = link_id_t'(core_id_i - core_id_t'(x));
      src_hdr[x]       = rx_hdr_i[link];
      src_hdr_valid[x] = rx_hdr_valid_i[link] && (rx_hdr_i[link].src == core_id_t'(x));
    end
  end

  always_comb begin
    for (int unsigned x = 0; x < NumCores; x++) begin
      if (core_id_t'(x) == core_id_i) begin
        req_valid_d[x] = slot_start_i && int_req_i.valid && !hold[x];
        req_entry_d[x] = int_req_i.entry;
        req_count_d[x] = int_req_i.count;
      end else begin
        req_valid_d[x] = src_hdr_valid[x] && src_hdr[x].req_valid && !hold[x];
        req_entry_d[x] = src_hdr[x].req_voq;
        req_count_d[x] = src_hdr[x].req_count;
      end
      req_delta_d[x] = req_count_d[x] - heard_q[{core_id_t'(x), req_entry_d[x]}];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_take_q   <= '0;
      req_repeat_q <= '0;
      req_stale_q  <= '0;
      req_entry_q  <= '0;
      req_count_q  <= '0;
    end else begin
      for (int unsigned x = 0; x < NumCores; x++) begin
        req_take_q[x]   <= req_valid_d[x] && (req_delta_d[x] != '0) && !req_delta_d[x][6];
        req_repeat_q[x] <= req_valid_d[x] && (req_delta_d[x] == '0);
        req_stale_q[x]  <= req_valid_d[x] && req_delta_d[x][6];
        req_entry_q[x]  <= req_entry_d[x];
        req_count_q[x]  <= req_count_d[x];
      end
    end
  end

  // ==========================================================================
  // Accepts, losses and frees
  // ==========================================================================

  logic [NumPorts-1:0][         3:0]      nobuf_q;
  logic [NumPorts-1:0][        14:0]      refund_q;
  logic [NumPorts-1:0][         1:0]      freed_q;
  logic [NumCores-1:0][         3:0]      acc_src_q;
  logic [NumCores-1:0][NumPorts-1:0][3:0] acc_pair_q;
  logic [NumCores-1:0][LostBits-1:0]      lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nobuf_q    <= '0;
      refund_q   <= '0;
      freed_q    <= '0;
      acc_src_q  <= '0;
      acc_pair_q <= '0;
      lost_q     <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        logic [ 3:0] nobuf;
        logic [14:0] refund;
        logic [ 1:0] freed;
        nobuf  = '0;
        refund = '0;
        freed  = 2'(out_free_i[p]);
        for (int unsigned l = 0; l < NumLinks; l++) begin
          if (acc_valid_i[l] && acc_i[l].flow.port == port_id_t'(p)) begin
            nobuf  = nobuf + 4'(!acc_i[l].stored);
            refund = refund + 15'({8'(PayloadBytes) - acc_i[l].len, 4'b0000});
          end
        end
        for (int unsigned l = 0; l < DropLanes; l++) begin
          freed = freed + 2'(drop_free_i[l] && drop_port_i[l] == port_id_t'(p));
        end
        nobuf_q[p]  <= nobuf;
        refund_q[p] <= refund;
        freed_q[p]  <= freed;
      end
      for (int unsigned x = 0; x < NumCores; x++) begin
        logic [3:0] accepted;
        accepted = '0;
        for (int unsigned l = 0; l < NumLinks; l++) begin
          accepted = accepted + 4'(acc_valid_i[l] && acc_i[l].flow.src == core_id_t'(x));
        end
        for (int unsigned p = 0; p < NumPorts; p++) begin
          logic [3:0] pair;
          pair = '0;
          for (int unsigned l = 0; l < NumLinks; l++) begin
            pair = pair + 4'(acc_valid_i[l] && acc_i[l].flow.src == core_id_t'(x)
                && acc_i[l].flow.port == port_id_t'(p));
          end
          acc_pair_q[x][p] <= pair;
        end
        acc_src_q[x] <= accepted;
        lost_q[x]    <= (lost_valid_i[x] && !hold_old[x]) ? lost_cells_i[x] : '0;
      end
    end
  end

  // ==========================================================================
  // Releases: expected counts, open packets and skipped cells
  // ==========================================================================

  // Lane results are formed from the table with the writes of the lanes and
  // of a resolved report one stage ahead forwarded, and a second lane of the
  // same flow follows the first. The later lane wins the table write.
  logic         [RelLanes-1:0] rel_live;
  logic         [RelLanes-1:0] rel_valid_q;
  flow_idx_t    [RelLanes-1:0] rel_flow_q;
  flow_seq_t    [RelLanes-1:0] rel_gap_q;
  stamp_count_t [RelLanes-1:0] rel_expect_q;
  logic         [RelLanes-1:0] rel_open_q;

  flow_idx_t    [RelLanes-1:0] rel_flow_d;
  flow_seq_t    [RelLanes-1:0] rel_gap_d;
  stamp_count_t [RelLanes-1:0] rel_expect_d;
  logic         [RelLanes-1:0] rel_open_d;
  stamp_count_t [RelLanes-1:0] count_before;
  flow_seq_t    [RelLanes-1:0] expect_before;
  logic         [RelLanes-1:0] open_before;

  // Resolved report, applied in the cycle after its resolution
  logic                        res_valid_q;
  flow_idx_t                   res_flow_q;
  stamp_count_t                res_count_q;
  stamp_count_t                res_cells_q;

  // Timeout drop of an open packet
  logic                        close_valid;
  flow_idx_t                   close_flow;
  logic         [RelLanes-1:0] rel_prev_valid_q;
  flow_idx_t    [RelLanes-1:0] rel_prev_flow_q;

  // Open after a release: a loss notice closes, a sop opens unless it is also
  // eop, and any other cell keeps the packet only when in sequence
  function automatic logic open_after(logic lost, logic sop, logic eop, logic open, flow_seq_t gap);
    if (lost) begin
      return 1'b0;
    end
    if (sop) begin
      return !eop;
    end
    return open && (gap == '0) && !eop;
  endfunction

  always_comb begin
    for (int unsigned l = 0; l < RelLanes; l++) begin
      rel_live[l]     = rel_valid_i[l] && !rel_i[l].notice && !hold_old[rel_i[l].flow.src];
      rel_flow_d[l]   = rel_i[l].flow;
      count_before[l] = expect_q[rel_flow_d[l]];
      open_before[l]  = open_q[rel_flow_d[l]] && !(close_valid && close_flow == rel_flow_d[l]);
      if (res_valid_q && res_flow_q == rel_flow_d[l]) begin
        count_before[l] = res_count_q;
      end
      for (int unsigned k = 0; k < RelLanes; k++) begin
        if (rel_valid_q[k] && rel_flow_q[k] == rel_flow_d[l]) begin
          count_before[l] = rel_expect_q[k];
          open_before[l]  = rel_open_q[k];
        end
      end
      expect_before[l] = flow_seq_t'(count_before[l]);
    end
    // A release with gap g adds g + 1 to the expected count
    rel_gap_d[0] = rel_i[0].flow_seq - expect_before[0];
    rel_expect_d[0] = count_before[0] + stamp_count_t'(rel_gap_d[0]) + stamp_count_t'(1);
    rel_open_d[0] =
        open_after(rel_i[0].lost, rel_i[0].sop, rel_i[0].eop, open_before[0], rel_gap_d[0]);
    if (rel_live[0] && rel_flow_d[0] == rel_flow_d[1]) begin
      rel_gap_d[1] = rel_i[1].flow_seq - flow_seq_t'(rel_expect_d[0]);
      rel_expect_d[1] = rel_expect_d[0] + stamp_count_t'(rel_gap_d[1]) + stamp_count_t'(1);
      rel_open_d[1] =
          open_after(rel_i[1].lost, rel_i[1].sop, rel_i[1].eop, rel_open_d[0], rel_gap_d[1]);
    end else begin
      rel_gap_d[1] = rel_i[1].flow_seq - expect_before[1];
      rel_expect_d[1] = count_before[1] + stamp_count_t'(rel_gap_d[1]) + stamp_count_t'(1);
      rel_open_d[1] =
          open_after(rel_i[1].lost, rel_i[1].sop, rel_i[1].eop, open_before[1], rel_gap_d[1]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_valid_q  <= '0;
      rel_flow_q   <= '0;
      rel_gap_q    <= '0;
      rel_expect_q <= '0;
      rel_open_q   <= '0;
      rel_prev_valid_q <= '0;
      rel_prev_flow_q  <= '0;
    end else begin
      rel_valid_q  <= rel_live;
      rel_flow_q   <= rel_flow_d;
      rel_gap_q    <= rel_gap_d;
      rel_expect_q <= rel_expect_d;
      rel_open_q   <= rel_open_d;
      rel_prev_valid_q <= rel_valid_q;
      rel_prev_flow_q  <= rel_flow_q;
    end
  end

  // The timeout scan of reassembly reads the flow two cycles before its drop
  // reaches this unit. A release that passed the handshake in those two
  // cycles follows the drop, so it keeps its own open state. The release in
  // the lane registers writes after the close, and the one before is checked
  // here.
  always_comb begin
    close_valid = timeout_valid_i && !hold_old[timeout_flow_i.src];
    close_flow  = timeout_flow_i;
    for (int unsigned l = 0; l < RelLanes; l++) begin
      if (rel_prev_valid_q[l] && rel_prev_flow_q[l] == close_flow) begin
        close_valid = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Ports
  // ==========================================================================

  logic       [ NumFlows-1:0]               cand;
  logic       [ NumFlows-1:0]               cand2;
  logic       [ NumFlows-1:0]               lend_cand;
  logic       [ NumFlows-1:0]               lend_cand2;
  cells_t     [ NumPorts-1:0]               release_d;
  mqv_grant_t [ NumPorts-1:0][         1:0] grant;
  mqv_grant_t [ NumPorts-1:0][         1:0] decided;
  cells_t     [ NumPorts-1:0]               excess;
  logic       [ NumPorts-1:0]               no_space;
  logic                                     pool_ok;
  logic                                     pool_ok_q;
  logic                                     free_ok;
  logic       [TotalBits-1:0]               inflight_total_q;
  cells_t     [ NumCores-1:0]               inflight_q;
  cells_t     [ NumCores-1:0]               inflight_next;
  cells_t     [ NumCores-1:0]               inflight_kept;
  cells_t     [ NumCores-1:0]               inflight_granted;
  cells_t     [ NumCores-1:0][NumPorts-1:0] charged_q;
  cells_t     [ NumCores-1:0][NumPorts-1:0] charged_seen;
  cells_t     [ NumCores-1:0][NumPorts-1:0] charged_granted;
  cells_t     [ NumCores-1:0][NumPorts-1:0] charged_next;
  logic       [ NumCores-1:0]               settled;

  // Room for one and for two grants, D = (R + A - G) mod 128 in 1..63, and
  // the same without the allowance for loans
  always_comb begin
    for (int unsigned f = 0; f < NumFlows; f++) begin
      msg_count_t room;
      msg_count_t asked;
      room          = heard_q[f] + msg_count_t'(ccfg_i.allow[f%4]) - granted_q[f];
      asked         = heard_q[f] - granted_q[f];
      cand[f]       = (room != '0) && !room[6] && !hold[f/PairEntries];
      cand2[f]      = (room > 7'd1) && !room[6] && !hold[f/PairEntries];
      lend_cand[f]  = (asked != '0) && !asked[6] && !hold[f/PairEntries];
      lend_cand2[f] = (asked > 7'd1) && !asked[6] && !hold[f/PairEntries];
    end
  end

  // Grants per source and port before the hold. The hold of a source
  // follows its quiet input in the same cycle, so every count of the source
  // is formed with and without its grants, and the hold picks one at the end.
  logic [NumCores-1:0][NumPorts-1:0][1:0] decided_pair;
  logic [NumCores-1:0][         4:0]      decided_src;

  always_comb begin
    for (int unsigned x = 0; x < NumCores; x++) begin
      decided_src[x] = '0;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        decided_pair[x][p] = '0;
        for (int unsigned k = 0; k < 2; k++) begin
          decided_pair[x][p] = decided_pair[x][p]
              + 2'(decided[p][k].valid && decided[p][k].src == core_id_t'(x));
        end
        decided_src[x] = decided_src[x] + 5'(decided_pair[x][p]);
      end
    end
  end

  // Cells charged to each port per source, so that a restart of the source
  // can take back those that will never arrive or be counted as a gap. A
  // settled source has no accept, gap or report in the cycle, so its charge
  // starts again from the grants alone.
  always_comb begin
    for (int unsigned x = 0; x < NumCores; x++) begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        charged_seen[x][p] = (settled[x] ? '0 : charged_q[x][p]) - cells_t'(acc_pair_q[x][p]);
        for (int unsigned l = 0; l < RelLanes; l++) begin
          if (rel_valid_q[l] && rel_flow_q[l][7:5] == core_id_t'(x)
              && rel_flow_q[l][4:2] == port_id_t'(p)) begin
            charged_seen[x][p] = charged_seen[x][p] - cells_t'(rel_gap_q[l]);
          end
        end
        if (res_valid_q && res_flow_q[7:5] == core_id_t'(x) && res_flow_q[4:2] == port_id_t'(p))
        begin
          charged_seen[x][p] = charged_seen[x][p] - cells_t'(res_cells_q);
        end
        charged_granted[x][p] = charged_seen[x][p] + cells_t'(decided_pair[x][p]);
        charged_next[x][p] = hold[x] ? charged_seen[x][p] : charged_granted[x][p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charged_q <= '0;
    end else begin
      for (int unsigned x = 0; x < NumCores; x++) begin
        for (int unsigned p = 0; p < NumPorts; p++) begin
          charged_q[x][p] <= restart_q[x] ? '0 : charged_next[x][p];
        end
      end
    end
  end

  // ==========================================================================
  // Settled sources: losses that no gap can show
  // ==========================================================================

  // With no reservation in flight, every grant to the source has been used
  // and resolved, so what is still charged was lost. The charge is released
  // and each flow expects flow_seq G_f next, so no later gap counts it again.
  // Releases of the source must all be in, or one of them would meet the
  // new expected value. The test is made on the next counts and registered,
  // to keep it off the path through the port release sum.
  logic [NumCores-1:0][UnreleasedBits-1:0] unreleased_q;
  logic [NumCores-1:0][UnreleasedBits-1:0] unreleased_next;
  logic [NumCores-1:0][  ReleasedBits-1:0] src_released;
  logic [NumCores-1:0]                     settle_kept;
  logic [NumCores-1:0]                     settle_granted;
  logic [NumCores-1:0]                     settled_d;

  always_comb begin
    for (int unsigned x = 0; x < NumCores; x++) begin
      src_released[x] = '0;
      for (int unsigned l = 0; l < RelLanes; l++) begin
        src_released[x] += ReleasedBits'(rel_valid_q[l] && rel_flow_q[l][7:5] == core_id_t'(x));
      end
      unreleased_next[x] = unreleased_q[x] + UnreleasedBits'(acc_src_q[x])
          - UnreleasedBits'(src_released[x]);
      settle_kept[x] = (inflight_kept[x] == '0) && (|charged_seen[x]);
      settle_granted[x] = (inflight_granted[x] == '0) && (|charged_granted[x]);
      settled_d[x] = !restart_q[x] && !peer_restart_i[x] && (unreleased_next[x] == '0)
          && (hold[x] ? settle_kept[x] : settle_granted[x]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unreleased_q <= '0;
      settled      <= '0;
    end else begin
      for (int unsigned x = 0; x < NumCores; x++) begin
        unreleased_q[x] <= restart_q[x] ? '0 : unreleased_next[x];
      end
      settled <= settled_d;
    end
  end

  // ==========================================================================
  // Sequence reports
  // ==========================================================================

  // Each source holds one report. The resequencer decodes the reports of x
  // outside its restart wait, and one is not taken while x is held nor in
  // the cycle in which x settles. A restart pulse and a settle drop the one
  // held. The resolution in cycle
  // c sees head and drain flag as registered from cycle c - 1, and reads the
  // expected count with the releases presented in c - 1 forwarded from the
  // release lanes. Its counts are applied in c + 1, as a release's are.
  logic         [NumCores-1:0] report_q;
  entry_t       [NumCores-1:0] report_entry_q;
  stamp_count_t [NumCores-1:0] report_count_q;
  pair_seq_t    [NumCores-1:0] report_pos_q;
  pair_seq_t    [NumCores-1:0] rsq_head_q;
  logic         [NumCores-1:0] rsq_drained_q;
  logic         [NumCores-1:0] report_in;
  entry_t       [NumCores-1:0] report_in_entry;
  stamp_count_t [NumCores-1:0] report_in_count;
  pair_seq_t    [NumCores-1:0] report_in_pos;
  logic         [NumCores-1:0] report_ready;
  logic         [NumCores-1:0] report_behind;
  logic         [NumCores-1:0] resolve;
  stamp_count_t [NumCores-1:0] report_lost;

  always_comb begin
    logic taken;
    for (int unsigned x = 0; x < NumCores; x++) begin
      pair_seq_t    offset;
      flow_idx_t    flow;
      stamp_count_t expected;
      report_in[x] = report_valid_i[x] && !hold[x] && !settled_d[x];
      report_in_entry[x] = {report_i[x].port, report_i[x].cls};
      report_in_count[x] = report_i[x].count;
      report_in_pos[x] = report_i[x].pos;

      offset = report_pos_q[x] - rsq_head_q[x];
      report_ready[x] = report_q[x] && offset == '0 && rsq_drained_q[x];
      report_behind[x] = report_q[x] && offset[PairSeqBits-1];

      flow = {core_id_t'(x), report_entry_q[x]};
      expected = expect_q[flow];
      for (int unsigned l = 0; l < RelLanes; l++) begin
        if (rel_valid_q[l] && rel_flow_q[l] == flow) begin
          expected = rel_expect_q[l];
        end
      end
      report_lost[x] = report_count_q[x] - expected;
    end

    // One report resolves per cycle, the lowest source first
    taken = 1'b0;
    for (int unsigned x = 0; x < NumCores; x++) begin
      resolve[x] = report_ready[x] && !settled_d[x] && !peer_restart_i[x] && !taken;
      taken      = taken || resolve[x];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_q       <= '0;
      report_entry_q <= '0;
      report_count_q <= '0;
      report_pos_q   <= '0;
      rsq_head_q     <= '0;
      rsq_drained_q  <= '0;
      res_valid_q    <= 1'b0;
      res_flow_q     <= '0;
      res_count_q    <= '0;
      res_cells_q    <= '0;
    end else begin
      rsq_head_q    <= head_i;
      rsq_drained_q <= drained_i;
      for (int unsigned x = 0; x < NumCores; x++) begin
        if (!report_q[x]) begin
          if (report_in[x]) begin
            report_q[x]       <= 1'b1;
            report_entry_q[x] <= report_in_entry[x];
            report_count_q[x] <= report_in_count[x];
            report_pos_q[x]   <= report_in_pos[x];
          end
        end else if (peer_restart_i[x] || settled_d[x] || resolve[x] || report_behind[x]) begin
          report_q[x] <= 1'b0;
        end
      end
      res_valid_q <= |resolve;
      for (int unsigned x = 0; x < NumCores; x++) begin
        if (resolve[x]) begin
          res_flow_q  <= {core_id_t'(x), report_entry_q[x]};
          res_count_q <= report_count_q[x];
          res_cells_q <= report_lost[x];
        end
      end
    end
  end

  // A restart or a settle of x takes from the port what x has charged to
  // it. The charge of a restarting source is taken as registered, less its
  // accepts, with its gaps and report of the cycle left out, which is the
  // same sum with the grants and the charge update off the path.
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      release_d[p] = cells_t'(nobuf_q[p]) + cells_t'(freed_q[p]);
      for (int unsigned x = 0; x < NumCores; x++) begin
        release_d[p] = release_d[p]
            + (charged_q[x][p] & {CellCountBits{restart_q[x] || settled[x]}})
            - (cells_t'(acc_pair_q[x][p]) & {CellCountBits{restart_q[x]}});
      end
      for (int unsigned l = 0; l < RelLanes; l++) begin
        release_d[p] = release_d[p] + (cells_t'(rel_gap_q[l]) & {CellCountBits{rel_valid_q[l]
            && rel_flow_q[l][4:2] == port_id_t'(p) && !restart_q[rel_flow_q[l][7:5]]}});
      end
      release_d[p] = release_d[p] + (cells_t'(res_cells_q) & {CellCountBits{res_valid_q
          && res_flow_q[4:2] == port_id_t'(p) && !restart_q[res_flow_q[7:5]]}});
    end
  end

  // Pool use is the sum of the ports' excess over their share. The excess is
  // taken from the phase 1 snapshot in phase 2 and the sum is registered for
  // the grants of phase 3, to keep the eight-way add off the grant path.
  always_comb begin
    logic signed [TotalBits+1:0] pool_size;
    logic        [TotalBits-1:0] pool_used;
    logic signed [TotalBits+1:0] free_left;
    pool_size =
        $signed((TotalBits + 2)'(Cfg.EbufCells)) - $signed((TotalBits + 2)'(NumPorts * LendCells)) -
        $signed((TotalBits + 2)'(NumPorts) * (TotalBits + 2)'(ccfg_i.port_min));
    pool_used = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      pool_used = pool_used + TotalBits'(excess[p]);
    end
    pool_ok   = $signed({2'b00, pool_used}) + (TotalBits + 2)'(GrantMargin) <= pool_size;
    free_left = $signed({2'b00, TotalBits'(ebuf_free_i)}) - $signed({2'b00, inflight_total_q});
    free_ok   = free_left >= (TotalBits + 2)'(FreeMargin);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_ok_q <= 1'b0;
    end else begin
      pool_ok_q <= pool_ok;
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    logic     [PairEntries-1:0] port_cand;
    logic     [PairEntries-1:0] port_cand2;
    logic     [PairEntries-1:0] port_open;
    logic     [PairEntries-1:0] port_lend_cand;
    logic     [PairEntries-1:0] port_lend_cand2;
    logic     [   RelLanes-1:0] port_rel_valid;
    core_id_t [   RelLanes-1:0] port_rel_src;
    cls_t     [   RelLanes-1:0] port_rel_cls;

    for (genvar x = 0; x < NumCores; x++) begin : g_src
      for (genvar c = 0; c < 4; c++) begin : g_cls
        assign port_cand[x*4+c]       = cand[x*32+p*4+c];
        assign port_cand2[x*4+c]      = cand2[x*32+p*4+c];
        assign port_open[x*4+c]       = open_q[x*32+p*4+c];
        assign port_lend_cand[x*4+c]  = lend_cand[x*32+p*4+c];
        assign port_lend_cand2[x*4+c] = lend_cand2[x*32+p*4+c];
      end
    end

    for (genvar l = 0; l < RelLanes; l++) begin : g_rel
      assign port_rel_valid[l] = rel_valid_q[l] && rel_flow_q[l][4:2] == port_id_t'(p);
      assign port_rel_src[l]   = rel_flow_q[l][7:5];
      assign port_rel_cls[l]   = rel_flow_q[l][1:0];
    end

    logic port_res_valid;
    assign port_res_valid = res_valid_q && res_flow_q[4:2] == port_id_t'(p);

    mqv_ecs_port #(
        .Cfg     (Cfg),
        .RelLanes(RelLanes)
    ) u_port (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .ccfg_i      (ccfg_i),
        .rate_i      (ccfg_i.rate[p]),
        .take_i      (take_q),
        .choose_i    (choose_q),
        .second_i    (second_q),
        .apply_i     (apply_q),
        .cand_i      (port_cand),
        .cand2_i     (port_cand2),
        .open_i      (port_open),
        .lend_cand_i (port_lend_cand),
        .lend_cand2_i(port_lend_cand2),
        .free_ok_i   (free_ok),
        .pool_ok_i   (pool_ok_q),
        .hold_i      (hold),
        .settle_i    (settled),
        .release_i   (release_d[p]),
        .refund_i    (refund_q[p]),
        .rel_valid_i (port_rel_valid),
        .rel_src_i   (port_rel_src),
        .rel_cls_i   (port_rel_cls),
        .rel_gap_i   (rel_gap_q),
        .res_valid_i (port_res_valid),
        .res_src_i   (res_flow_q[7:5]),
        .res_cls_i   (res_flow_q[1:0]),
        .res_cells_i (res_cells_q),
        .grant_o     (grant[p]),
        .decided_o   (decided[p]),
        .excess_o    (excess[p]),
        .used_o      (port_used_o[p]),
        .lent_o      (port_lent_o[p]),
        .no_space_o  (no_space[p])
    );
  end

  assign grant_o = grant;

  // ==========================================================================
  // Reservations in flight per source
  // ==========================================================================

  // A restart takes out the reservations of its source, which hold no grant
  // of the cycle because the source is held.
  logic [    TotalBits-1:0]      retired;
  logic [     NumCores-1:0][4:0] granted_src;
  logic [              4:0]      granted_total;
  logic [CellCountBits-1:0]      free_q;

  always_comb begin
    granted_total = '0;
    retired       = '0;
    for (int unsigned x = 0; x < NumCores; x++) begin
      granted_src[x] = hold[x] ? '0 : decided_src[x];
      granted_total = granted_total + granted_src[x];
      inflight_kept[x] = inflight_q[x] - cells_t'(acc_src_q[x]) - cells_t'(lost_q[x]);
      inflight_granted[x] = inflight_kept[x] + cells_t'(decided_src[x]);
      inflight_next[x] = hold[x] ? inflight_kept[x] : inflight_granted[x];
      retired = retired + TotalBits'(acc_src_q[x]) + TotalBits'(lost_q[x])
          + (TotalBits'(inflight_kept[x]) & {TotalBits{restart_q[x]}});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q       <= '0;
      inflight_total_q <= '0;
      free_q           <= '0;
    end else begin
      // A restart releases the source's reservations in flight
      for (int unsigned x = 0; x < NumCores; x++) begin
        inflight_q[x] <= restart_q[x] ? '0 : inflight_next[x];
      end
      inflight_total_q <= inflight_total_q - retired + TotalBits'(granted_total);
      if (take_q) begin
        free_q <= (ebuf_free_i > CellCountBits'(inflight_total_q)) ?
            ebuf_free_i - CellCountBits'(inflight_total_q) : '0;
      end
    end
  end

  assign inflight_o = inflight_q;
  assign free_o     = free_q;

  // ==========================================================================
  // Message pending state and control wake, phase 1
  // ==========================================================================

  logic [NumFlows-1:0] pending;
  logic [NumFlows-1:0] pending_q;
  logic [NumCores-1:0] fire;
  logic [NumCores-1:0] sent_seen_q;
  logic [NumCores-1:0] wake_q;
  logic [NumCores-1:0][7:0] wait_q;
  logic [NumCores-1:0] sent;

  always_comb begin
    for (int unsigned f = 0; f < NumFlows; f++) begin
      pending[f] = mark_old_q[f] || mark_new_q[f] || (granted_q[f] != sent_q[f]);
    end
    for (int unsigned x = 0; x < NumCores; x++) begin
      fire[x] = take_q && (core_id_t'(x) != core_id_i) && (ccfg_i.ctrl_wait != '0)
          && (|pending[x*PairEntries+:PairEntries]) && !sent_seen_q[x]
          && (wait_q[x] + 8'd1 == ccfg_i.ctrl_wait);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q   <= '0;
      sent_seen_q <= '0;
      wait_q      <= '0;
    end else begin
      if (slot_start_i) begin
        sent_seen_q <= sent;
      end
      if (take_q) begin
        pending_q <= pending;
        for (int unsigned x = 0; x < NumCores; x++) begin
          if (core_id_t'(x) == core_id_i || ccfg_i.ctrl_wait == '0 || fire[x]
              || !(|pending[x*PairEntries+:PairEntries]) || sent_seen_q[x]) begin
            wait_q[x] <= '0;
          end else begin
            wait_q[x] <= wait_q[x] + 8'd1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Message choice, phases 2 and 3
  // ==========================================================================

  entry_t          [NumCores-1:0] pointer_q;
  entry_t          [NumCores-1:0] chosen_d;
  entry_t          [NumCores-1:0] chosen_q;
  mqv_credit_msg_t [NumCores-1:0] gnt_q;

  always_comb begin
    for (int unsigned x = 0; x < NumCores; x++) begin
      logic [CreditEntryBits:0] first;
      first       = first_from(pending_q[x*PairEntries+:PairEntries], pointer_q[x]);
      chosen_d[x] = first[CreditEntryBits] ? first[CreditEntryBits-1:0] : pointer_q[x];
    end
  end

  // Grant counts change only when grants are applied in phase 0, so the
  // count read in phase 3 is the one of the phase 1 snapshot. A restart may
  // clear them in between, and its source ignores the field meanwhile.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chosen_q <= '0;
      gnt_q    <= '0;
    end else begin
      if (choose_q) begin
        chosen_q <= chosen_d;
      end
      if (second_q) begin
        for (int unsigned x = 0; x < NumCores; x++) begin
          gnt_q[x].valid <= 1'b1;
          gnt_q[x].entry <= chosen_q[x];
          gnt_q[x].count <= granted_q[{core_id_t'(x), chosen_q[x]}];
        end
      end
    end
  end

  assign gnt_o = gnt_q;

  always_comb begin
    for (int unsigned x = 0; x < NumCores; x++) begin
      sent[x] = slot_start_i && loaded_q && ((core_id_t'(x) == core_id_i) || tx_sent_i[x])
          && !hold[x];
    end
  end

  // ==========================================================================
  // Flow table update
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      heard_q   <= '0;
      granted_q <= '0;
      sent_q    <= '0;
      mark_old_q <= '0;
      mark_new_q <= '0;
      expect_q  <= '0;
      open_q    <= '0;
      pointer_q <= '0;
      wake_q    <= '0;
    end else begin
      for (int unsigned f = 0; f < NumFlows; f++) begin
        int unsigned x;
        int unsigned p;
        entry_t      e;
        logic        clear;
        logic        repeat_hit;
        msg_count_t  added;
        x          = f / PairEntries;
        p          = (f / 4) % NumPorts;
        e          = entry_t'(f % PairEntries);
        clear      = sent[x] && (gnt_q[x].entry == e);
        repeat_hit = req_repeat_q[x] && (req_entry_q[x] == e);
        if (req_take_q[x] && req_entry_q[x] == e) begin
          heard_q[f] <= req_count_q[x];
        end
        // A mark set after the choice is kept apart, so that sending clears
        // only the marks that the message answered.
        if (take_q) begin
          mark_old_q[f] <= mark_old_q[f] || mark_new_q[f];
          mark_new_q[f] <= repeat_hit;
        end else begin
          mark_old_q[f] <= mark_old_q[f] && !clear;
          mark_new_q[f] <= mark_new_q[f] || repeat_hit;
        end
        if (sent[x] && gnt_q[x].entry == e) begin
          sent_q[f] <= gnt_q[x].count;
        end
        added = '0;
        for (int unsigned k = 0; k < 2; k++) begin
          if (decided[p][k].valid
              && {decided[p][k].src, decided[p][k].cls} == {core_id_t'(x), cls_t'(f % 4)}) begin
            added = added + msg_count_t'(1);
          end
        end
        if (!hold[x]) begin
          granted_q[f] <= granted_q[f] + added;
        end
      end
      // A settle that moves the count by a multiple of 64 may cover a loss
      // that a later in-sequence release already passed, so it keeps the
      // open state
      for (int unsigned f = 0; f < NumFlows; f++) begin
        if (settled[f/PairEntries]) begin
          expect_q[f] <= granted_q[f];
          open_q[f]   <= open_q[f] && (flow_seq_t'(expect_q[f]) == flow_seq_t'(granted_q[f]));
        end
      end
      if (res_valid_q) begin
        expect_q[res_flow_q] <= res_count_q;
      end
      if (close_valid) begin
        open_q[close_flow] <= 1'b0;
      end
      for (int unsigned l = 0; l < RelLanes; l++) begin
        if (rel_valid_q[l]) begin
          expect_q[rel_flow_q[l]] <= rel_expect_q[l];
          open_q[rel_flow_q[l]]   <= rel_open_q[l];
        end
      end

      // Restart of a source, after every other write of the cycle
      for (int unsigned f = 0; f < NumFlows; f++) begin
        if (restart_q[f/PairEntries]) begin
          heard_q[f]    <= '0;
          granted_q[f]  <= '0;
          sent_q[f]     <= '0;
          mark_old_q[f] <= 1'b0;
          mark_new_q[f] <= 1'b0;
          expect_q[f]   <= '0;
          open_q[f]     <= 1'b0;
        end
      end
      for (int unsigned x = 0; x < NumCores; x++) begin
        if (sent[x]) begin
          pointer_q[x] <= gnt_q[x].entry + entry_t'(1);
        end
        if (fire[x]) begin
          wake_q[x] <= 1'b1;
        end else if (sent[x]) begin
          wake_q[x] <= 1'b0;
        end
      end
    end
  end

  assign wake_o = wake_q;

  // ==========================================================================
  // Counter events
  // ==========================================================================

  logic [NumPorts-1:0] second_grant_q;
  logic [NumPorts-1:0] second_lent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_grant_q <= '0;
      second_lent_q  <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        second_grant_q[p] <= grant[p][1].valid;
        second_lent_q[p]  <= grant[p][1].valid && grant[p][1].lent;
      end
    end
  end

  // A second grant of a slot is counted one cycle after the first
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      ev_o.grants[p] = grant[p][0].valid || second_grant_q[p];
      ev_o.lent[p]   = (grant[p][0].valid && grant[p][0].lent) || second_lent_q[p];
    end
    ev_o.no_space = no_space;
    ev_o.stale_rx = req_stale_q;
    ev_o.wake     = fire;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (NumFlows == NumCores * NumPorts * 4 && NumLinks == NumCores && RelLanes == 2)
    else $fatal(1, "the flow table is sized for 8 sources, 8 ports and 4 classes");
  end

  for (genvar x = 0; x < NumCores; x++) begin : g_check
    a_request_rate :
    assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_d[x] |=> !req_valid_d[x]);

    // Accepts and losses never run ahead of grants
    a_inflight_floor :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        {1'b0, inflight_q[x]} + (CellCountBits + 1)'(granted_src[x])
        >= (CellCountBits + 1)'(acc_src_q[x]) + (CellCountBits + 1)'(lost_q[x]));
  end

  // A settled source has every release in, and none on the way
  for (genvar x = 0; x < NumCores; x++) begin : g_settled
    a_unreleased_floor :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        {1'b0, unreleased_q[x]} + (UnreleasedBits + 1)'(acc_src_q[x])
        >= (UnreleasedBits + 1)'(src_released[x]));

    a_settled_quiet :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        settled[x] |-> acc_src_q[x] == '0 && lost_q[x] == '0 && src_released[x] == '0
        && !(rel_live[0] && rel_i[0].flow.src == core_id_t'(x))
        && !(rel_live[1] && rel_i[1].flow.src == core_id_t'(x)));
  end

  // The resequencer takes no cell of a source from the cycle after its
  // restart pulse until its quiet period ends. A cell accepted in the pulse
  // cycle itself is counted as usual.
  logic [NumCores-1:0] quiet_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_seen_q <= '1;
    end else begin
      quiet_seen_q <= peer_quiet_i;
    end
  end

  for (genvar l = 0; l < NumLinks; l++) begin : g_quiet
    a_quiet_accept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        acc_valid_i[l] |-> !restart_q[acc_i[l].flow.src]
        && !(peer_quiet_i[acc_i[l].flow.src] && quiet_seen_q[acc_i[l].flow.src]));
  end

  // Accepts and gaps never run ahead of the cells charged per source
  for (genvar x = 0; x < NumCores; x++) begin : g_charged
    for (genvar p = 0; p < NumPorts; p++) begin : g_port
      a_charged_floor :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          {1'b0, charged_next[x][p]} <= {1'b0, charged_q[x][p]} + (CellCountBits + 1)'(2));
    end
  end

  // A report resolves only at its position with nothing on its way, releases
  // no more than the cells charged, and meets no release of its flow
  for (genvar x = 0; x < NumCores; x++) begin : g_report
    a_report_position :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        resolve[x] |-> report_q[x] && rsq_head_q[x] == report_pos_q[x] && rsq_drained_q[x]);

    a_report_charge :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        resolve[x] |-> cells_t'(report_lost[x]) <= charged_seen[x][report_entry_q[x][4:2]]);

    a_report_release :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        resolve[x] |-> !(rel_live[0] && rel_i[0].flow == {core_id_t'(x), report_entry_q[x]})
        && !(rel_live[1] && rel_i[1].flow == {core_id_t'(x), report_entry_q[x]}));

    // The pulse that drops the report may come with the quiet level
    a_report_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        report_q[x] && !peer_restart_i[x] |-> !hold[x] && !restart_wait_i[x]);
  end

  a_report_apply :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      res_valid_q |-> !(rel_valid_q[0] && rel_flow_q[0] == res_flow_q)
      && !(rel_valid_q[1] && rel_flow_q[1] == res_flow_q));

  // Every port is charged at least the cells in flight to it that the
  // scheduler counts, the rest being stored cells
  for (genvar p = 0; p < NumPorts; p++) begin : g_used
    logic [CellCountBits+2:0] inflight_sum;
    always_comb begin
      inflight_sum = '0;
      for (int unsigned x = 0; x < NumCores; x++) begin
        inflight_sum = inflight_sum + (CellCountBits + 3)'(charged_q[x][p]);
      end
    end

    a_used_floor :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (CellCountBits + 3)'(port_used_o[p]) >= inflight_sum);
  end

  // Grants sit in the cycle after phase 3
  logic [NumPorts-1:0] grant_any;
  for (genvar p = 0; p < NumPorts; p++) begin : g_any
    assign grant_any[p] = grant[p][0].valid || grant[p][1].valid;
  end

  a_grant_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_any != '0 |-> apply_q);
`endif

endmodule
