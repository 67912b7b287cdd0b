// ============================================================================
// mqv_ecs_port.sv : grant decision, pacing and space of one port
// ============================================================================

module mqv_ecs_port
  import mqv_pkg::*;
#(
    parameter mqv_cfg_t Cfg = MqvDefaultCfg,
    localparam int unsigned NumCores = Cfg.NumCores,
    localparam int unsigned CellCountBits = $clog2(Cfg.EbufCells + 1),
    parameter int unsigned RelLanes = 2,
    localparam int unsigned LentBits = $clog2(LendCells + 1)
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // Weights, share and cap are read here, the rest elsewhere
    input  mqv_credit_cfg_t                     ccfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            [             15:0] rate_i,
    // Slot phases
    input  logic                                take_i,
    input  logic                                choose_i,
    input  logic                                second_i,
    input  logic                                apply_i,
    // Flows of the port by index 4 x source + class, valid with take_i
    input  logic            [  PairEntries-1:0] cand_i,
    input  logic            [  PairEntries-1:0] cand2_i,
    input  logic            [  PairEntries-1:0] open_i,
    // Flows whose request covers one and two grants beyond G, valid with take_i
    input  logic            [  PairEntries-1:0] lend_cand_i,
    input  logic            [  PairEntries-1:0] lend_cand2_i,
    input  logic                                free_ok_i,
    // Pool state, valid with second_i
    input  logic                                pool_ok_i,
    // Sources whose grants are dropped at apply
    input  logic            [     NumCores-1:0] hold_i,
    // Sources that settle, every cycle
    input  logic            [     NumCores-1:0] settle_i,
    // Cells taken off the port and refunds, every cycle
    input  logic            [CellCountBits-1:0] release_i,
    input  logic            [             14:0] refund_i,
    // Releases of the port's flows and the grants each one uses, every cycle
    input  logic            [     RelLanes-1:0] rel_valid_i,
    input  core_id_t        [     RelLanes-1:0] rel_src_i,
    input  cls_t            [     RelLanes-1:0] rel_cls_i,
    input  flow_seq_t       [     RelLanes-1:0] rel_gap_i,
    // Resolved report of one of the port's flows and its lost cells
    input  logic                                res_valid_i,
    input  core_id_t                            res_src_i,
    input  cls_t                                res_cls_i,
    input  stamp_count_t                        res_cells_i,
    // Grants of the slot, valid with apply_i, and the same before the hold
    output mqv_grant_t      [              1:0] grant_o,
    output mqv_grant_t      [              1:0] decided_o,
    output logic            [CellCountBits-1:0] excess_o,
    output logic            [CellCountBits-1:0] used_o,
    output logic            [     LentBits-1:0] lent_o,
    output logic                                no_space_o
);

  typedef logic [CellCountBits-1:0] cells_t;
  typedef logic [LentBits-1:0] lent_t;
  typedef logic signed [PaceBits-1:0] pace_t;
  typedef logic signed [PaceBits+1:0] pace_sum_t;
  typedef logic [CreditEntryBits-1:0] entry_t;

  localparam int PaceMax = 2 ** (PaceBits - 1) - 1;

  // Class and source round robin with weights
  typedef struct packed {
    cls_t            pc;
    logic [3:0]      nc;
    core_id_t [3:0]  ps;
    logic [3:0][3:0] ns;
  } wrr_t;

  typedef struct packed {
    logic   valid;
    entry_t entry;
    wrr_t   next;
  } pick_t;

  // ==========================================================================
  // Weighted choice
  // ==========================================================================

  function automatic logic [3:0] weight_of(logic [3:0] weight);
    return (weight == '0) ? 4'd1 : weight;
  endfunction

  // First set bit of vec in the order from, from + 1, ... (wraps)
  function automatic cls_t first_class(logic [3:0] vec, cls_t from);
    cls_t result;
    result = from;
    for (int k = 3; k >= 0; k--) begin
      if (vec[from+cls_t'(k)]) begin
        result = from + cls_t'(k);
      end
    end
    return result;
  endfunction

  function automatic core_id_t first_source(logic [7:0] vec, core_id_t from);
    core_id_t result;
    result = from;
    for (int k = 7; k >= 0; k--) begin
      if (vec[from+core_id_t'(k)]) begin
        result = from + core_id_t'(k);
      end
    end
    return result;
  endfunction

  function automatic pick_t weighted_pick(logic [PairEntries-1:0] cand, wrr_t state,
                                          logic [3:0][3:0] class_weight,
                                          logic [7:0][3:0] src_weight);
    pick_t          pick;
    logic     [3:0] classes;
    logic     [7:0] sources;
    cls_t           cls;
    core_id_t       src;
    classes = '0;
    for (int unsigned x = 0; x < 8; x++) begin
      for (int unsigned c = 0; c < 4; c++) begin
        classes[c] = classes[c] | cand[x*4+c];
      end
    end
    pick.valid = |classes;
    pick.next  = state;

    // Class
    if (classes[state.pc] && state.nc < weight_of(class_weight[state.pc])) begin
      cls          = state.pc;
      pick.next.nc = state.nc + 4'd1;
    end else begin
      cls          = first_class(classes, state.pc + cls_t'(1));
      pick.next.pc = cls;
      pick.next.nc = 4'd1;
    end

    // Source within the class
    for (int unsigned x = 0; x < 8; x++) begin
      sources[x] = cand[x*4+int'(cls)];
    end
    if (sources[state.ps[cls]] && state.ns[cls] < weight_of(src_weight[state.ps[cls]])) begin
      src               = state.ps[cls];
      pick.next.ns[cls] = state.ns[cls] + 4'd1;
    end else begin
      src               = first_source(sources, state.ps[cls] + core_id_t'(1));
      pick.next.ps[cls] = src;
      pick.next.ns[cls] = 4'd1;
    end
    pick.entry = {src, cls};
    if (!pick.valid) begin
      pick.next = state;
    end
    return pick;
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================

  cells_t                   ord_q;
  lent_t                    lent_q;
  pace_t                    pace_q;
  logic   [           17:0] refund_acc_q;
  wrr_t                     wrr_q;
  logic                     owner_valid_q;
  entry_t                   owner_q;
  entry_t                   lend_ptr_q;
  cells_t [PairEntries-1:0] owed_q;
  cells_t                   due_q;

  // ==========================================================================
  // Snapshot, phase 1
  // ==========================================================================

  logic   [PairEntries-1:0] cand_q;
  logic   [PairEntries-1:0] cand2_q;
  logic   [PairEntries-1:0] open_q;
  logic   [PairEntries-1:0] lend_cand_q;
  logic   [PairEntries-1:0] lend_cand2_q;
  logic                     due_any_q;
  logic                     own1_q;
  logic                     own2_q;
  logic                     cap1_q;
  logic                     cap2_q;
  logic                     lend1_q;
  logic                     lend2_q;
  logic                     pace1_q;
  logic                     pace2_q;
  logic                     free_ok_q;
  cells_t                   excess_q;

  cells_t                   used;
  assign used = ord_q + cells_t'(lent_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_q       <= '0;
      cand2_q      <= '0;
      open_q       <= '0;
      lend_cand_q  <= '0;
      lend_cand2_q <= '0;
      due_any_q    <= 1'b0;
      own1_q       <= 1'b0;
      own2_q       <= 1'b0;
      cap1_q       <= 1'b0;
      cap2_q       <= 1'b0;
      lend1_q      <= 1'b0;
      lend2_q      <= 1'b0;
      pace1_q      <= 1'b0;
      pace2_q      <= 1'b0;
      free_ok_q    <= 1'b0;
      excess_q     <= '0;
    end else begin
      excess_q <= (ord_q > ccfg_i.port_min) ? ord_q - ccfg_i.port_min : '0;
      if (take_i) begin
        cand_q       <= cand_i;
        cand2_q      <= cand2_i;
        open_q       <= open_i;
        lend_cand_q  <= lend_cand_i;
        lend_cand2_q <= lend_cand2_i;
        due_any_q    <= due_q != '0;
        own1_q       <= {1'b0, ord_q} + 1 <= {1'b0, ccfg_i.port_min};
        own2_q       <= {1'b0, ord_q} + 2 <= {1'b0, ccfg_i.port_min};
        cap1_q       <= {1'b0, used} + 1 <= {1'b0, ccfg_i.port_cap};
        cap2_q       <= {1'b0, used} + 2 <= {1'b0, ccfg_i.port_cap};
        lend1_q      <= int'(lent_q) + 1 <= LendCells;
        lend2_q      <= int'(lent_q) + 2 <= LendCells;
        pace1_q      <= pace_q > 0;
        pace2_q      <= pace_q > pace_t'(PaceCharge);
        free_ok_q    <= free_ok_i;
      end
    end
  end

  assign excess_o = excess_q;

  // ==========================================================================
  // Ordinary pick and lend candidate, phase 2
  // ==========================================================================

  logic                      any;
  logic                      keep_owner;
  logic  [CreditEntryBits:0] new_owner;
  logic                      lend_ok;
  pick_t                     pick1;
  pick_t                     pick1_q;
  logic                      keep_owner_q;
  logic  [CreditEntryBits:0] new_owner_q;
  logic                      lend_ok_q;

  // The owner stays until its packet is closed and every grant up to its
  // last loan is released, because a lent grant used after the eop starts
  // the flow's next packet in the lent part.
  assign any        = |cand_q;
  assign keep_owner = owner_valid_q && (open_q[owner_q] || due_any_q);
  assign new_owner  = first_from(open_q & lend_cand_q, lend_ptr_q);
  assign lend_ok    = keep_owner ? lend_cand_q[owner_q] : new_owner[CreditEntryBits];
  assign pick1      = weighted_pick(cand_q, wrr_q, ccfg_i.class_weight, ccfg_i.src_weight);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick1_q      <= '0;
      keep_owner_q <= 1'b0;
      new_owner_q  <= '0;
      lend_ok_q    <= 1'b0;
    end else if (choose_i) begin
      pick1_q      <= pick1;
      keep_owner_q <= keep_owner;
      new_owner_q  <= new_owner;
      lend_ok_q    <= lend_ok;
    end
  end

  // ==========================================================================
  // Both grants, phase 3
  // ==========================================================================

  // The pool sum arrives registered in this phase, so the space checks and
  // the choice between an ordinary grant and a loan are made here.
  logic                     ord1;
  logic                     ord2;
  logic                     lending;
  logic                     lend_any;
  entry_t                   lend_entry;
  logic   [PairEntries-1:0] cand_left;
  pick_t                    pick2;
  logic                     grant1_valid_q;
  logic                     grant1_lent_q;
  entry_t                   grant1_entry_q;
  logic                     grant2_valid_q;
  logic                     grant2_lent_q;
  entry_t                   grant2_entry_q;
  wrr_t                     wrr2_q;
  logic                     owner_valid2_q;
  entry_t                   owner2_q;
  entry_t                   lend_ptr2_q;

  assign ord1       = cap1_q && (own1_q || pool_ok_i) && free_ok_q;
  assign ord2       = cap2_q && (own2_q || pool_ok_i);
  assign lending    = any && pace1_q && !ord1;
  assign lend_any   = lend_ok_q;
  assign lend_entry = keep_owner_q ? owner_q : new_owner_q[CreditEntryBits-1:0];

  always_comb begin
    cand_left                = cand_q;
    cand_left[pick1_q.entry] = cand2_q[pick1_q.entry];
  end

  assign pick2 = weighted_pick(cand_left, pick1_q.next, ccfg_i.class_weight, ccfg_i.src_weight);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant1_valid_q <= 1'b0;
      grant1_lent_q  <= 1'b0;
      grant1_entry_q <= '0;
      grant2_valid_q <= 1'b0;
      grant2_lent_q  <= 1'b0;
      grant2_entry_q <= '0;
      wrr2_q         <= '0;
      owner_valid2_q <= 1'b0;
      owner2_q       <= '0;
      lend_ptr2_q    <= '0;
    end else if (second_i) begin
      grant1_valid_q <= 1'b0;
      grant1_lent_q  <= 1'b0;
      grant1_entry_q <= pick1_q.entry;
      grant2_valid_q <= 1'b0;
      grant2_lent_q  <= 1'b0;
      grant2_entry_q <= pick1_q.entry;
      wrr2_q         <= wrr_q;
      owner_valid2_q <= owner_valid_q;
      owner2_q       <= owner_q;
      lend_ptr2_q    <= lend_ptr_q;

      // Ordinary grants
      if (pick1_q.valid && pace1_q && ord1) begin
        grant1_valid_q <= 1'b1;
        wrr2_q         <= pick1_q.next;
        if (ord2 && pace2_q && pick2.valid) begin
          grant2_valid_q <= 1'b1;
          grant2_entry_q <= pick2.entry;
          wrr2_q         <= pick2.next;
        end
      end

      // Loans to the owner
      if (lending) begin
        grant1_lent_q <= 1'b1;
        grant2_lent_q <= 1'b1;
        grant1_entry_q <= lend_entry;
        grant2_entry_q <= lend_entry;
        grant1_valid_q <= lend_any && lend1_q && free_ok_q;
        grant2_valid_q <= lend_any && lend1_q && free_ok_q && lend2_q && pace2_q
            && lend_cand2_q[lend_entry];
        if (!keep_owner_q) begin
          owner_valid2_q <= new_owner_q[CreditEntryBits];
          owner2_q       <= new_owner_q[CreditEntryBits-1:0];
          if (new_owner_q[CreditEntryBits]) begin
            lend_ptr2_q <= new_owner_q[CreditEntryBits-1:0] + entry_t'(1);
          end
        end
      end
    end
  end

  assign no_space_o = second_i && any && pace1_q && !(ord1 || (lending && lend_any && lend1_q
      && free_ok_q));

  // ==========================================================================
  // Apply, phase 0 of the next slot
  // ==========================================================================

  logic             grant1_decided;
  logic             grant2_decided;
  logic             grant1_live;
  logic             grant2_live;
  logic      [ 1:0] ord_grants;
  logic      [ 1:0] lent_grants;
  logic             release_over;
  cells_t           ord_kept;
  lent_t            lent_kept;
  pace_sum_t        refill;
  pace_sum_t        refill_q;
  pace_sum_t        pace_sum;
  logic      [18:0] refund_sum;

  // A grant to a source that restarted during the decision is dropped. The
  // hold follows the quiet input of the same cycle, so the counts are formed
  // from the grants before the hold and the hold selects at the end.
  assign grant1_decided = apply_i && grant1_valid_q;
  assign grant2_decided = apply_i && grant2_valid_q;
  assign grant1_live    = grant1_decided && !hold_i[grant1_entry_q[4:2]];
  assign grant2_live    = grant2_decided && !hold_i[grant2_entry_q[4:2]];

  always_comb begin
    ord_grants = 2'(grant1_live && !grant1_lent_q) + 2'(grant2_live && !grant2_lent_q);
    lent_grants = 2'(grant1_live && grant1_lent_q) + 2'(grant2_live && grant2_lent_q);
    // Releases come off the lent part first
    release_over = release_i > cells_t'(lent_q);
    ord_kept = release_over ? used - release_i : ord_q;
    lent_kept = release_over ? '0 : lent_q - lent_t'(release_i);
    refund_sum = {1'b0, refund_acc_q} + 19'(refund_i);
    // The refill stops at the cap, refunds count in full
    refill = pace_sum_t'(PaceCap) - pace_sum_t'(pace_q);
    if (refill < 0) begin
      refill = '0;
    end else if (refill > pace_sum_t'({1'b0, rate_i})) begin
      refill = pace_sum_t'({1'b0, rate_i});
    end
    pace_sum = pace_sum_t'(pace_q) + refill_q + pace_sum_t'({1'b0, refund_sum})
        - pace_sum_t'(PaceCharge) * pace_sum_t'(2'(ord_grants + lent_grants));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ord_q         <= '0;
      lent_q        <= '0;
      pace_q        <= pace_t'(PaceCap);
      refund_acc_q  <= '0;
      wrr_q         <= '0;
      owner_valid_q <= 1'b0;
      owner_q       <= '0;
      lend_ptr_q    <= '0;
      refill_q      <= '0;
    end else begin
      // The level moves only on apply, so the refill is ready a cycle ahead
      refill_q <= refill;
      ord_q <= ord_kept + cells_t'(ord_grants);
      lent_q <= lent_kept + lent_t'(lent_grants);
      if (apply_i) begin
        pace_q        <= (pace_sum > pace_sum_t'(PaceMax)) ? pace_t'(PaceMax) : pace_t'(pace_sum);
        refund_acc_q  <= '0;
        wrr_q         <= wrr2_q;
        owner_valid_q <= owner_valid2_q;
        owner_q       <= owner2_q;
        lend_ptr_q    <= lend_ptr2_q;
      end else begin
        // Refunds of one slot fit; only a core that runs no slots saturates
        refund_acc_q <= refund_sum[18] ? '1 : refund_sum[17:0];
      end
    end
  end

  // ==========================================================================
  // Grants owed per flow and the owner's due
  // ==========================================================================

  // A flow owes the grants that no release of it has used yet, and a
  // release uses the grant of its own cell and those of the cells skipped.
  // A resolved report uses those of the lost cells that it counts.
  // Due counts the owner's grants up to its last lent grant not yet used.
  // A settling source has used or lost every grant, so its counts restart
  // from the grants of the cycle, as its charge does.
  function automatic cells_t released_of(entry_t entry);
    cells_t count;
    count = '0;
    for (int unsigned l = 0; l < RelLanes; l++) begin
      if (rel_valid_i[l] && {rel_src_i[l], rel_cls_i[l]} == entry) begin
        count = count + cells_t'(rel_gap_i[l]) + cells_t'(1);
      end
    end
    if (res_valid_i && {res_src_i, res_cls_i} == entry) begin
      count = count + cells_t'(res_cells_i);
    end
    return count;
  endfunction

  function automatic cells_t taken_down(cells_t count, cells_t less);
    return (count > less) ? count - less : '0;
  endfunction

  // Both grants of a loan go to one flow, so one hold decides whether the
  // loan sets the due. A held source clears its own counts, which makes its
  // dropped grants count for nothing there.
  logic   [PairEntries-1:0][1:0] grants_to;
  cells_t [PairEntries-1:0]      owed_kept;
  logic   [            1:0]      lent_decided;
  logic                          lent_applied;
  cells_t                        lent_due;
  cells_t                        owner_released;
  cells_t                        due_kept;

  always_comb begin
    for (int unsigned e = 0; e < PairEntries; e++) begin
      grants_to[e] = 2'(grant1_decided && grant1_entry_q == entry_t'(e))
          + 2'(grant2_decided && grant2_entry_q == entry_t'(e));
      owed_kept[e] = settle_i[e/4] ? '0 : owed_q[e];
    end
    lent_decided = 2'(grant1_decided && grant1_lent_q) + 2'(grant2_decided && grant2_lent_q);
    lent_applied = (lent_decided != '0) && !hold_i[grant1_entry_q[4:2]];
    lent_due =
        taken_down(owed_kept[grant1_entry_q] + cells_t'(lent_decided), released_of(grant1_entry_q));
    owner_released = released_of(owner_q);
    if (hold_i[owner_q[4:2]] || settle_i[owner_q[4:2]]) begin
      due_kept = '0;
    end else begin
      due_kept = taken_down(due_q, owner_released);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
      due_q  <= '0;
    end else begin
      for (int unsigned e = 0; e < PairEntries; e++) begin
        if (hold_i[e/4]) begin
          owed_q[e] <= '0;
        end else begin
          owed_q[e] <= taken_down(owed_kept[e] + cells_t'(grants_to[e]), released_of(entry_t'(e)));
        end
      end
      due_q <= lent_applied ? lent_due : due_kept;
    end
  end

  always_comb begin
    grant_o[0].valid = grant1_live;
    grant_o[0].src   = grant1_entry_q[4:2];
    grant_o[0].cls   = grant1_entry_q[1:0];
    grant_o[0].lent  = grant1_lent_q;
    grant_o[1].valid = grant2_live;
    grant_o[1].src   = grant2_entry_q[4:2];
    grant_o[1].cls   = grant2_entry_q[1:0];
    grant_o[1].lent  = grant2_lent_q;
  end

  always_comb begin
    decided_o = grant_o;
    decided_o[0].valid = grant1_decided;
    decided_o[1].valid = grant2_decided;
  end

  assign used_o = used;
  assign lent_o = lent_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_release_covered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_i <= used);

  a_lent_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(lent_q) <= LendCells);

  a_pace_floor :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pace_q > -pace_t'(PaceCharge));

  a_phases :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({take_i, choose_i, second_i}));

  // The owner's due is a part of what its flow owes
  a_due_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) due_q <= owed_q[owner_q]);

  a_second_after_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant2_valid_q |-> grant1_valid_q);
`endif

endmodule
