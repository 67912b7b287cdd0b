// ============================================================================
// mqv_dispatch.sv : static dispatcher with eight group schedulers
// ============================================================================

module mqv_dispatch
  import mqv_pkg::*;
#(
    parameter mqv_cfg_t Cfg = MqvDefaultCfg,
    localparam int unsigned EnqLanes = 2,
    localparam int unsigned NumGroups = Cfg.NumCores,
    localparam int unsigned NumLinks = Cfg.NumLinks,
    localparam int unsigned CountBits = $clog2(Cfg.IbufCells + 1),
    localparam int unsigned OwedBits = $clog2(Cfg.NumLinks + 1),
    localparam int unsigned QueuedBits = $clog2(Cfg.NumCores * 8 + 1)
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the DRR quanta, TX enables and the low seven slot bits are used
    input  mqv_rt_cfg_t                                   cfg_i,
    input  slot_t                                         slot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  core_id_t                                      core_id_i,
    input  logic                                          synced_i,
    input  logic                                          slot_start_i,
    input  logic          [  EnqLanes-1:0]                enq_valid_i,
    input  mqv_enq_ev_t   [  EnqLanes-1:0]                enq_i,
    output logic          [ NumGroups-1:0]                deq_valid_o,
    input  logic          [ NumGroups-1:0]                deq_ready_i,
    output mqv_deq_req_t  [ NumGroups-1:0]                deq_o,
    input  logic          [QueuedBits-1:0]                deq_queued_i,
    input  logic          [  NumLinks-1:0]                tx_static_depart_i,
    output logic          [  NumLinks-1:0]                tx_static_due_o,
    input  logic          [  NumLinks-1:0]                tx_dis_depart_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The depart view belongs to the TX links
    input  mqv_dec_view_t                                 dec_view_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                          pick_hold_i,
    input  logic          [ NumGroups-1:0]                peer_restart_i,
    input  logic          [ NumGroups-1:0]                peer_quiet_i,
    input  logic          [   NumVoqs-1:0][CountBits-1:0] voq_balance_i,
    output logic          [   NumVoqs-1:0][CountBits-1:0] voq_waiting_o,
    output logic          [   NumVoqs-1:0][CountBits-1:0] voq_credit_o,
    output logic          [ NumGroups-1:0]                group_eligible_o,
    output logic          [ NumGroups-1:0][ OwedBits-1:0] stage_owed_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned GroupVoqs = Cfg.NumPorts * Cfg.NumClasses;
  localparam int unsigned VoqBits = $clog2(GroupVoqs);
  localparam int unsigned AgeBits = $clog2(Cfg.EligLagSlots + 1);
  localparam int unsigned CellsBits = $clog2(Cfg.MaxPktCells + 1);

  // ==========================================================================
  // Append intake
  // ==========================================================================

  logic        [EnqLanes-1:0]                enq_valid_q;
  mqv_enq_ev_t [EnqLanes-1:0]                enq_q;
  target_t     [EnqLanes-1:0]                lane_delay;
  logic        [EnqLanes-1:0][  VoqBits-1:0] lane_voq;
  logic        [EnqLanes-1:0][CellsBits-1:0] lane_cells;
  logic        [EnqLanes-1:0][  AgeBits-1:0] lane_age;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enq_valid_q <= '0;
      enq_q       <= '0;
    end else begin
      enq_valid_q <= enq_valid_i;
      enq_q       <= enq_i;
    end
  end

  // The age is taken in the cycle the append is applied. A slot start in that
  // cycle ages the bins at the same edge, so age a lands in bin a either way.
  always_comb begin
    for (int l = 0; l < EnqLanes; l++) begin
      lane_delay[l] = slot_i[TargetBits-1:0] - enq_q[l].slot;
      lane_voq[l]   = {enq_q[l].voq.port, enq_q[l].voq.cls};
      lane_cells[l] = CellsBits'(enq_q[l].cells);
      if (!synced_i || lane_delay[l] >= target_t'(Cfg.EligLagSlots)) begin
        lane_age[l] = AgeBits'(Cfg.EligLagSlots);
      end else begin
        lane_age[l] = AgeBits'(lane_delay[l]);
      end
    end
  end

  // ==========================================================================
  // Pick phases
  // ==========================================================================

  // A slot start that cuts a pick short (sync realignment) starts no pick,
  // so the snapshot never sees a count before the previous decrement.
  logic snapshot_q;
  logic select_q;
  logic update_q;
  logic pick_start;

  assign pick_start = slot_start_i && !(snapshot_q || select_q || update_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snapshot_q <= 1'b0;
      select_q   <= 1'b0;
      update_q   <= 1'b0;
    end else begin
      snapshot_q <= pick_start;
      select_q   <= snapshot_q;
      update_q   <= select_q;
    end
  end

  // ==========================================================================
  // Discharge slots
  // ==========================================================================

  // The staging group of slot p + 6 starts at the snapshot, and no group
  // makes a static pick for a departure slot that is a discharge slot.
  core_id_t stage_group;
  target_t  stage_target;
  logic     stage_start;
  logic     pick_blocked;

  assign stage_group  = core_id_i + core_id_t'(dec_view_i.stage.shift);
  assign stage_target = slot_i[TargetBits-1:0] + target_t'(StageLeadSlots);
  assign stage_start  = snapshot_q && dec_view_i.stage.discharge;
  assign pick_blocked = dec_view_i.pick.discharge;

  // ==========================================================================
  // Read budget
  // ==========================================================================

  // The buffer issues the oldest waiting dequeue in every cycle, and a static
  // read of slot p is on time up to phase 2 of slot p + 2, seven cycles after
  // its request. A static request therefore finds at most seven older
  // requests waiting. The budget is formed in phase 2, from flops only, so
  // that the reads of phase 1 are already off the queue count. A staged read
  // is on time up to phase 2 of slot T - 2, 15 cycles after the first
  // staging request. The staging limit takes the queue count of the cycle
  // before, with the requests of both cycles, because the count arrives
  // late and the limit gates the decrement of the visible counts.
  localparam int unsigned ReadBudget = 8;
  localparam int unsigned StageReads = 16;
  localparam int unsigned RoomBits = $clog2(DischargeCells + 1);
  localparam int unsigned BudgetBits = $clog2(ReadBudget + 1);
  localparam int unsigned AheadBits = QueuedBits + 1;
  localparam int unsigned RankBits = $clog2(NumGroups);

  logic     [ NumGroups-1:0]                 stage_busy;
  logic     [ NumGroups-1:0]                 want;
  logic     [ NumGroups-1:0]                 permit;
  logic     [ NumGroups-1:0]                 deferred;
  logic     [ AheadBits-1:0]                 ahead;
  logic     [ AheadBits-1:0]                 presented;
  logic     [ AheadBits-1:0]                 staging;
  logic     [ AheadBits-1:0]                 prior_q;
  logic     [ AheadBits-1:0]                 stage_ahead;
  logic     [BudgetBits-1:0]                 budget;
  logic     [  RoomBits-1:0]                 stage_room;
  core_id_t                                  first_q;
  core_id_t                                  first_deferred;
  logic     [ NumGroups-1:0][  RankBits-1:0] order;
  logic     [ NumGroups-1:0][BudgetBits-1:0] rank;

  // Queued requests, requests on the request registers, and one more for
  // every staging group, which can present one in phase 3
  always_comb begin
    presented = '0;
    staging   = '0;
    for (int g = 0; g < NumGroups; g++) begin
      presented = presented + AheadBits'(deq_valid_o[g]);
      staging   = staging + AheadBits'(stage_busy[g]);
    end
    ahead = AheadBits'(deq_queued_i) + presented + staging;
    budget = (ahead >= AheadBits'(ReadBudget)) ? '0 : BudgetBits'(AheadBits'(ReadBudget) - ahead);

    stage_ahead = prior_q + presented + staging;
    if (stage_ahead + AheadBits'(DischargeCells) <= AheadBits'(StageReads + 1)) begin
      stage_room = RoomBits'(DischargeCells);
    end else if (stage_ahead > AheadBits'(StageReads)) begin
      stage_room = '0;
    end else begin
      stage_room = RoomBits'(AheadBits'(StageReads + 1) - stage_ahead);
    end
  end

  // Queued and presented requests of the cycle before
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prior_q <= '0;
    end else begin
      prior_q <= AheadBits'(deq_queued_i) + presented;
    end
  end

  // Groups that would pick are ranked from the first group deferred last
  always_comb begin
    for (int g = 0; g < NumGroups; g++) begin
      order[g] = RankBits'(g) - RankBits'(first_q);
    end
    for (int g = 0; g < NumGroups; g++) begin
      rank[g] = '0;
      for (int h = 0; h < NumGroups; h++) begin
        if (want[h] && order[h] < order[g]) begin
          rank[g] = rank[g] + BudgetBits'(1);
        end
      end
      permit[g] = rank[g] < budget;
    end
    deferred       = want & ~permit;
    first_deferred = first_q;
    for (int k = NumGroups - 1; k >= 0; k--) begin
      if (deferred[RankBits'(k)+RankBits'(first_q)]) begin
        first_deferred = core_id_t'(RankBits'(k) + RankBits'(first_q));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= '0;
    end else if (select_q && deferred != '0) begin
      first_q <= first_deferred;
    end
  end

  // ==========================================================================
  // Group schedulers
  // ==========================================================================

  logic [NumGroups-1:0] group_due;

  for (genvar g = 0; g < NumGroups; g++) begin : g_group
    logic     [EnqLanes-1:0] lane_hit;
    link_id_t                link;
    port_id_t                port;
    cls_t                    cls;
    logic                    dis;
    link_id_t                dis_link;
    target_t                 target;

    for (genvar l = 0; l < EnqLanes; l++) begin : g_lane
      assign lane_hit[l] = enq_valid_q[l] && (enq_q[l].voq.om == core_id_t'(g));
    end

    // Static link of group g is (g - core_id) mod 8
    assign link = link_id_t'(g) - link_id_t'(core_id_i);

    mqv_dispatch_group #(
        .Cfg(Cfg)
    ) u_group (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .quantum_i     (cfg_i.drr_quantum),
        .join_shift_i  (slot_start_i),
        .snapshot_i    (snapshot_q),
        .select_i      (select_q && cfg_i.tx_enable[link] && !pick_blocked && !pick_hold_i),
        .permit_i      (permit[g]),
        .want_o        (want[g]),
        .stage_busy_o  (stage_busy[g]),
        .stage_room_i  (stage_room),
        .hold_i        (peer_restart_i[g] || peer_quiet_i[g]),
        .stage_i       (stage_start && stage_group == core_id_t'(g)),
        .stage_target_i(stage_target),
        .stage_links_i (cfg_i.tx_enable),
        .lane_valid_i  (lane_hit),
        .lane_voq_i    (lane_voq),
        .lane_cells_i  (lane_cells),
        .lane_age_i    (lane_age),
        .balance_i     (voq_balance_i[g*32+:32]),
        .depart_i      (tx_static_depart_i[link]),
        .due_o         (group_due[g]),
        .deq_valid_o   (deq_valid_o[g]),
        .deq_ready_i   (deq_ready_i[g]),
        .deq_port_o    (port),
        .deq_cls_o     (cls),
        .deq_dis_o     (dis),
        .deq_link_o    (dis_link),
        .deq_target_o  (target),
        .waiting_o     (voq_waiting_o[g*32+:32]),
        .credit_o      (voq_credit_o[g*32+:32]),
        .eligible_o    (group_eligible_o[g]),
        .stage_owed_o  (stage_owed_o[g])
    );

    assign deq_o[g].voq.om    = core_id_t'(g);
    assign deq_o[g].voq.port  = port;
    assign deq_o[g].voq.cls   = cls;
    assign deq_o[g].link      = dis ? dis_link : link;
    assign deq_o[g].discharge = dis;
    assign deq_o[g].target    = target;
  end

  // Releases to the static link of each group
  always_comb begin
    tx_static_due_o = '0;
    for (int g = 0; g < NumGroups; g++) begin
      tx_static_due_o[link_id_t'(g)-link_id_t'(core_id_i)] = group_due[g];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Requests go out by phase 3 of the pick slot
  for (genvar g = 0; g < NumGroups; g++) begin : g_check
    a_deq_phase :
    assert property (@(posedge clk_i) disable iff (!rst_ni) deq_valid_o[g] && !$past(
        deq_valid_o[g]
    ) |-> update_q);

    a_deq_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        deq_valid_o[g] && !deq_ready_i[g] |=> $stable(
        deq_o[g]
    ));
  end

  // No static pick for a departure in a discharge slot held at the pick
  for (genvar g = 0; g < NumGroups; g++) begin : g_check_dis
    a_no_pick_reserved :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        g_group[g].u_group.can_pick |-> !dec_view_i.pick.discharge);
  end

  // Staged requests not yet gone from their link stay within the discharge
  // queue, counted from the request so that a lost cell shows too
  localparam int unsigned HeldBits = $clog2(Cfg.TxDischargeDepth + NumGroups + 1) + 1;
  logic [NumLinks-1:0][HeldBits-1:0] dis_held_q;
  logic [NumLinks-1:0][HeldBits-1:0] dis_add;

  always_comb begin
    dis_add = '0;
    for (int g = 0; g < NumGroups; g++) begin
      if (deq_valid_o[g] && deq_ready_i[g] && deq_o[g].discharge) begin
        dis_add[deq_o[g].link] = dis_add[deq_o[g].link] + HeldBits'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dis_held_q <= '0;
    end else begin
      for (int l = 0; l < NumLinks; l++) begin
        dis_held_q[l] <= dis_held_q[l] + dis_add[l] - HeldBits'(tx_dis_depart_i[l]);
      end
    end
  end

  for (genvar l = 0; l < NumLinks; l++) begin : g_check_held
    a_dis_queue_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        dis_held_q[l] <= HeldBits'(Cfg.TxDischargeDepth));
  end

  // Static picks of a slot stay within the read budget
  logic [RankBits:0] picks;
  always_comb begin
    picks = '0;
    for (int g = 0; g < NumGroups; g++) begin
      picks = picks + (RankBits + 1)'(want[g] && permit[g]);
    end
  end

  a_read_budget :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      select_q |-> picks <= (RankBits + 1)'(budget));

  a_pick_phases :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {snapshot_q, select_q, update_q}
  ));
`endif

endmodule
