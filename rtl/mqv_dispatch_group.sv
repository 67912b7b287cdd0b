// ============================================================================
// mqv_dispatch_group.sv : scheduler of one group of 32 VOQs
// ============================================================================

module mqv_dispatch_group
  import mqv_pkg::*;
#(
    parameter mqv_cfg_t Cfg = MqvDefaultCfg,
    localparam int unsigned EnqLanes = 2,
    localparam int unsigned GroupVoqs = Cfg.NumPorts * Cfg.NumClasses,
    localparam int unsigned VoqBits = $clog2(GroupVoqs),
    localparam int unsigned AgeBits = $clog2(Cfg.EligLagSlots + 1),
    localparam int unsigned CellsBits = $clog2(Cfg.MaxPktCells + 1),
    localparam int unsigned CountBits = $clog2(Cfg.IbufCells + 1),
    localparam int unsigned RoomBits = $clog2(DischargeCells + 1)
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic     [          Cfg.NumPorts-1:0][         13:0] quantum_i,
    input  logic                                                 join_shift_i,
    input  logic                                                 snapshot_i,
    input  logic                                                 select_i,
    input  logic                                                 permit_i,
    output logic                                                 want_o,
    output logic                                                 stage_busy_o,
    input  logic     [              RoomBits-1:0]                stage_room_i,
    input  logic                                                 hold_i,
    input  logic                                                 stage_i,
    input  target_t                                              stage_target_i,
    input  logic     [          Cfg.NumLinks-1:0]                stage_links_i,
    input  logic     [              EnqLanes-1:0]                lane_valid_i,
    input  logic     [              EnqLanes-1:0][  VoqBits-1:0] lane_voq_i,
    input  logic     [              EnqLanes-1:0][CellsBits-1:0] lane_cells_i,
    input  logic     [              EnqLanes-1:0][  AgeBits-1:0] lane_age_i,
    input  logic     [             GroupVoqs-1:0][CountBits-1:0] balance_i,
    input  logic                                                 depart_i,
    output logic                                                 due_o,
    output logic                                                 deq_valid_o,
    input  logic                                                 deq_ready_i,
    output port_id_t                                             deq_port_o,
    output cls_t                                                 deq_cls_o,
    output logic                                                 deq_dis_o,
    output link_id_t                                             deq_link_o,
    output target_t                                              deq_target_o,
    output logic     [             GroupVoqs-1:0][CountBits-1:0] waiting_o,
    output logic     [             GroupVoqs-1:0][CountBits-1:0] credit_o,
    output logic                                                 eligible_o,
    output logic     [$clog2(Cfg.NumLinks+1)-1:0]                stage_owed_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned NumPorts = Cfg.NumPorts;
  localparam int unsigned NumClasses = Cfg.NumClasses;
  localparam int unsigned DeficitBits = 15;
  localparam int unsigned WideBits = DeficitBits + 2;
  localparam int signed DeficitMax = 16383;
  localparam int signed DeficitMin = -16384;
  localparam int signed CellCost = PayloadBytes;
  localparam int unsigned OutBits = $clog2(Cfg.TxStaticDepth + 1);
  localparam int unsigned NumLinks = Cfg.NumLinks;
  localparam int unsigned StageCells = DischargeCells;
  localparam int unsigned RemBits = $clog2(StageCells + 1);
  localparam int unsigned RankBits = $clog2(NumLinks + 1);
  localparam int unsigned DueStages = Cfg.PickLeadSlots - 2;

  typedef logic signed [DeficitBits-1:0] deficit_t;
  typedef logic signed [WideBits-1:0] wide_t;

  function automatic deficit_t clamp(wide_t value);
    if (value > wide_t'(DeficitMax)) begin
      return deficit_t'(DeficitMax);
    end else if (value < wide_t'(DeficitMin)) begin
      return deficit_t'(DeficitMin);
    end
    return deficit_t'(value);
  endfunction

  // ==========================================================================
  // Join delay and visible counts
  // ==========================================================================

  logic                     pick_valid_q;
  port_id_t                 pick_port_q;
  cls_t                     pick_cls_q;
  logic                     pick_renew_q;
  logic                     pick_last_q;
  logic     [GroupVoqs-1:0] nonzero;
  logic     [GroupVoqs-1:0] single;
  logic                     stage_pick;
  port_id_t                 stage_port;
  cls_t                     stage_cls;
  logic                     staging;
  logic                     stage_keep;
  deficit_t                 stage_deficit;

  mqv_dispatch_join #(
      .Cfg(Cfg)
  ) u_join (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .shift_i     (join_shift_i),
      .lane_valid_i(lane_valid_i),
      .lane_voq_i  (lane_voq_i),
      .lane_cells_i(lane_cells_i),
      .lane_age_i  (lane_age_i),
      .dec_valid_i (pick_valid_q || stage_pick),
      .dec_voq_i   (stage_pick ? {stage_port, stage_cls} : {pick_port_q, pick_cls_q}),
      .nonzero_o   (nonzero),
      .single_o    (single),
      .count_o     (waiting_o)
  );

  // ==========================================================================
  // Credit
  // ==========================================================================

  // The balance counts a pick two cycles after its handshake, while the
  // visible count drops one cycle after the pick. The pick handshaken in the
  // previous cycle and a request still waiting for its handshake are taken
  // off the balance, so that both counts leave out the same picks. A static
  // request is in the visible count only in its first cycle.
  logic                                fired_q;
  logic [  VoqBits-1:0]                fired_voq_q;
  logic                                held_off;
  logic [GroupVoqs-1:0][CountBits-1:0] credit;
  logic [GroupVoqs-1:0]                credit_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fired_q     <= 1'b0;
      fired_voq_q <= '0;
    end else begin
      fired_q     <= deq_valid_o && deq_ready_i;
      fired_voq_q <= {deq_port_o, deq_cls_o};
    end
  end

  assign held_off = deq_valid_o && !pick_valid_q;

  always_comb begin
    for (int v = 0; v < GroupVoqs; v++) begin
      logic [1:0] uncounted;
      uncounted = 2'(fired_q && fired_voq_q == VoqBits'(v))
          + 2'(held_off && {deq_port_o, deq_cls_o} == VoqBits'(v));
      credit[v] = (balance_i[v] > CountBits'(uncounted)) ? balance_i[v] - CountBits'(uncounted)
                                                         : '0;
      credit_ok[v] = (credit[v] != '0);
    end
  end

  assign credit_o = credit;

  // ==========================================================================
  // Eligibility snapshot (phase 1)
  // ==========================================================================

  // The last staging pick of a discharge two slots ahead falls in the
  // snapshot cycle. It counts in the staging slot, so it is taken off here.
  logic [GroupVoqs-1:0] elig_q;
  logic [GroupVoqs-1:0] single_q;
  logic [GroupVoqs-1:0] stage_hit;
  logic [GroupVoqs-1:0] elig_now;
  logic [GroupVoqs-1:0] single_now;

  always_comb begin
    for (int v = 0; v < GroupVoqs; v++) begin
      stage_hit[v] = stage_pick && ({stage_port, stage_cls} == VoqBits'(v));
      if (stage_hit[v]) begin
        elig_now[v]   = (waiting_o[v] > CountBits'(1)) && (credit[v] > CountBits'(1));
        single_now[v] = (waiting_o[v] == CountBits'(2));
      end else begin
        elig_now[v]   = nonzero[v] && credit_ok[v];
        single_now[v] = single[v];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elig_q   <= '0;
      single_q <= '0;
    end else if (snapshot_i) begin
      elig_q   <= elig_now;
      single_q <= single_now;
    end
  end

  assign eligible_o = |elig_q;

  // ==========================================================================
  // Class and port selection (phase 2)
  // ==========================================================================

  logic     [NumClasses-1:0][NumPorts-1:0] class_ports;
  logic     [NumClasses-1:0]               class_any;
  logic     [  NumPorts-1:0]               port_mask;
  cls_t                                    sel_cls;
  port_id_t                                sel_ptr;
  port_id_t                                sel_next;
  port_id_t                                sel_port;
  logic                                    sel_keep;
  logic                                    sel_found;

  port_id_t                                ptr_q         [NumClasses];
  deficit_t                                deficit_q     [NumClasses] [NumPorts];
  logic     [   OutBits-1:0]               outstanding_q;
  logic                                    deq_valid_q;
  port_id_t                                deq_port_q;
  cls_t                                    deq_cls_q;
  logic                                    room;
  logic                                    can_pick;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      for (int p = 0; p < NumPorts; p++) begin
        class_ports[c][p] = elig_q[p*NumClasses+c];
      end
      class_any[c] = |class_ports[c];
    end

    // Strict priority, class 0 first
    sel_cls = '0;
    for (int c = NumClasses - 1; c >= 0; c--) begin
      if (class_any[c]) begin
        sel_cls = cls_t'(c);
      end
    end
    port_mask = class_ports[sel_cls];

    // Stay on the pointer while it has credit, else the next eligible port
    sel_ptr   = ptr_q[sel_cls];
    sel_keep  = port_mask[sel_ptr] && (deficit_q[sel_cls][sel_ptr] > deficit_t'(0));
    sel_next  = sel_ptr;
    sel_found = 1'b0;
    for (int k = 1; k <= NumPorts; k++) begin
      if (!sel_found && port_mask[sel_ptr+port_id_t'(k)]) begin
        sel_found = 1'b1;
        sel_next  = sel_ptr + port_id_t'(k);
      end
    end
    sel_port = sel_keep ? sel_ptr : sel_next;
  end

  assign room = (outstanding_q < OutBits'(Cfg.TxStaticDepth));
  assign want_o = select_i && !hold_i && !staging && (|class_any) && room &&
      (!deq_valid_q || deq_ready_i);
  assign can_pick = want_o && permit_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_port_q  <= '0;
      pick_cls_q   <= '0;
      pick_renew_q <= 1'b0;
      pick_last_q  <= 1'b0;
    end else begin
      pick_valid_q <= can_pick;
      if (can_pick) begin
        pick_port_q  <= sel_port;
        pick_cls_q   <= sel_cls;
        pick_renew_q <= !sel_keep;
        pick_last_q  <= single_q[{sel_port, sel_cls}];
      end
    end
  end

  // ==========================================================================
  // Dequeue request
  // ==========================================================================

  logic     deq_dis_q;
  link_id_t deq_link_q;
  target_t  deq_target_q;
  link_id_t stage_link;
  target_t  stage_target_q;

  // Static and staging picks share the request register, one per cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deq_valid_q  <= 1'b0;
      deq_port_q   <= '0;
      deq_cls_q    <= '0;
      deq_dis_q    <= 1'b0;
      deq_link_q   <= '0;
      deq_target_q <= '0;
    end else if (can_pick) begin
      deq_valid_q  <= 1'b1;
      deq_port_q   <= sel_port;
      deq_cls_q    <= sel_cls;
      deq_dis_q    <= 1'b0;
      deq_link_q   <= '0;
      deq_target_q <= '0;
    end else if (stage_pick) begin
      deq_valid_q  <= 1'b1;
      deq_port_q   <= stage_port;
      deq_cls_q    <= stage_cls;
      deq_dis_q    <= 1'b1;
      deq_link_q   <= stage_link;
      deq_target_q <= stage_target_q;
    end else if (deq_ready_i) begin
      deq_valid_q <= 1'b0;
    end
  end

  assign deq_valid_o  = deq_valid_q;
  assign deq_port_o   = deq_port_q;
  assign deq_cls_o    = deq_cls_q;
  assign deq_dis_o    = deq_dis_q;
  assign deq_link_o   = deq_link_q;
  assign deq_target_o = deq_target_q;

  // Cells picked for the static link and not yet taken by it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OutBits'(can_pick) - OutBits'(depart_i);
    end
  end

  // ==========================================================================
  // Departure release
  // ==========================================================================

  // The link sends a static cell only when its pick is released, at the slot
  // start PickLeadSlots - 1 slots after the pick slot, so the cell departs
  // exactly PickLeadSlots slots after its pick. The bank read has until then.
  logic                 picked_q;
  logic [DueStages-1:0] due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      picked_q <= 1'b0;
      due_q    <= '0;
    end else if (join_shift_i) begin
      picked_q <= can_pick;
      due_q[0] <= picked_q;
      for (int s = 1; s < DueStages; s++) begin
        due_q[s] <= due_q[s-1];
      end
    end else begin
      picked_q <= picked_q || can_pick;
    end
  end

  assign due_o = join_shift_i && due_q[DueStages-1];

  // ==========================================================================
  // Deficit update (phase 3)
  // ==========================================================================

  deficit_t deficit_now;
  wide_t    quantum;
  deficit_t deficit_credited;
  deficit_t deficit_charged;
  deficit_t deficit_next;

  always_comb begin
    deficit_now      = deficit_q[pick_cls_q][pick_port_q];
    quantum          = wide_t'(quantum_i[pick_port_q]);
    deficit_credited = pick_renew_q ? clamp(wide_t'(deficit_now) + quantum) : deficit_now;
    deficit_charged  = clamp(wide_t'(deficit_credited) - wide_t'(CellCost));
    deficit_next     = pick_last_q ? deficit_t'(0) : deficit_charged;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumClasses; c++) begin
        ptr_q[c] <= '0;
        for (int p = 0; p < NumPorts; p++) begin
          deficit_q[c][p] <= '0;
        end
      end
    end else if (stage_pick) begin
      deficit_q[stage_cls][stage_port] <= stage_deficit;
      if (!stage_keep) begin
        ptr_q[stage_cls] <= stage_port;
      end
    end else if (pick_valid_q) begin
      deficit_q[pick_cls_q][pick_port_q] <= deficit_next;
      if (pick_renew_q) begin
        ptr_q[pick_cls_q] <= pick_port_q;
      end
    end
  end

  // ==========================================================================
  // Discharge staging
  // ==========================================================================

  // The snapshot cycle (phase 1 of the staging slot) loads the cells joined
  // by the slot start and the enabled links in order. A count saturates at
  // nine, so that eight picks of one VOQ never read as its last cell.
  // The next eight cycles make one pick each. A pick only touches the
  // deficit of the chosen class, so the eight credited values of that class
  // are formed beside the port search and the loop closes in one cycle.
  logic     [GroupVoqs-1:0][RemBits-1:0] rem_q;
  logic     [GroupVoqs-1:0][RemBits-1:0] crem_q;
  logic     [GroupVoqs-1:0]              avail_q;
  link_id_t [ NumLinks-1:0]              rank_link_q;
  logic     [ RankBits-1:0]              links_q;
  logic     [ RankBits-1:0]              picks_q;
  logic     [  RemBits-1:0]              cycles_q;

  link_id_t [ NumLinks-1:0]              rank_link;
  logic     [ RankBits-1:0]              rank_count;

  always_comb begin
    rank_link  = '0;
    rank_count = '0;
    for (int l = 0; l < NumLinks; l++) begin
      if (stage_links_i[l]) begin
        rank_link[rank_count[$clog2(NumLinks)-1:0]] = link_id_t'(l);
        rank_count = rank_count + RankBits'(1);
      end
    end
  end

  assign staging = (cycles_q != '0);
  assign stage_busy_o = staging;

  // Class and port search over the staging counts
  logic     [NumClasses-1:0][NumPorts-1:0] stage_ports;
  logic     [NumClasses-1:0]               stage_any;
  logic     [  NumPorts-1:0]               stage_mask;
  port_id_t                                stage_ptr;
  port_id_t                                stage_next;
  logic                                    stage_found;

  logic                                    stage_last;
  logic                                    stage_spent;
  wide_t    [  NumPorts-1:0]               stage_sum;
  deficit_t [  NumPorts-1:0]               stage_renewed;
  deficit_t                                stage_kept;


  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      for (int p = 0; p < NumPorts; p++) begin
        stage_ports[c][p] = avail_q[p*NumClasses+c];
      end
      stage_any[c] = |stage_ports[c];
    end

    stage_cls = '0;
    for (int c = NumClasses - 1; c >= 0; c--) begin
      if (stage_any[c]) begin
        stage_cls = cls_t'(c);
      end
    end
    stage_mask  = stage_ports[stage_cls];

    stage_ptr   = ptr_q[stage_cls];
    stage_keep  = stage_mask[stage_ptr] && (deficit_q[stage_cls][stage_ptr] > deficit_t'(0));
    stage_next  = stage_ptr;
    stage_found = 1'b0;
    for (int k = 1; k <= NumPorts; k++) begin
      if (!stage_found && stage_mask[stage_ptr+port_id_t'(k)]) begin
        stage_found = 1'b1;
        stage_next  = stage_ptr + port_id_t'(k);
      end
    end
    stage_port  = stage_keep ? stage_ptr : stage_next;
    stage_last  = (rem_q[{stage_port, stage_cls}] == RemBits'(1));
    stage_spent = (crem_q[{stage_port, stage_cls}] == RemBits'(1));

    // Deficit after the pick for every port of the class, chosen at the end.
    // The credit saturates before the charge, as in the static pick, which
    // one bound of DeficitMax - CellCost on the sum gives in one adder.
    for (int p = 0; p < NumPorts; p++) begin
      stage_sum[p] = wide_t'(deficit_q[stage_cls][p]) + wide_t'(quantum_i[p]) - wide_t'(CellCost);
      if (stage_sum[p] > wide_t'(DeficitMax - CellCost)) begin
        stage_renewed[p] = deficit_t'(DeficitMax - CellCost);
      end else begin
        stage_renewed[p] = clamp(stage_sum[p]);
      end
    end
    stage_kept = clamp(wide_t'(deficit_q[stage_cls][stage_ptr]) - wide_t'(CellCost));
    if (stage_last) begin
      stage_deficit = '0;
    end else if (stage_keep) begin
      stage_deficit = stage_kept;
    end else begin
      stage_deficit = stage_renewed[stage_port];
    end
  end

  // A staging pick is made only while its read can finish in time, and the
  // first pick refused ends the staging
  logic stage_stop_q;
  logic stage_fits;
  logic stage_refused;

  assign stage_fits = RemBits'(StageCells) - cycles_q < stage_room_i;
  assign stage_refused = staging && !stage_stop_q && !hold_i && !stage_fits;

  assign stage_link = rank_link_q[picks_q[$clog2(NumLinks)-1:0]];
  assign stage_pick = staging && !stage_stop_q && !hold_i && stage_fits && (|stage_any) &&
      (picks_q < links_q) && (!deq_valid_q || deq_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rem_q          <= '0;
      crem_q         <= '0;
      avail_q        <= '0;
      rank_link_q    <= '0;
      links_q        <= '0;
      picks_q        <= '0;
      cycles_q       <= '0;
      stage_target_q <= '0;
      stage_stop_q   <= 1'b0;
    end else if (stage_i && !hold_i) begin
      for (int v = 0; v < GroupVoqs; v++) begin
        rem_q[v]   <= (waiting_o[v] > CountBits'(StageCells)) ? RemBits'(StageCells + 1) :
            RemBits'(waiting_o[v]);
        crem_q[v]  <= (credit[v] > CountBits'(StageCells)) ? RemBits'(StageCells + 1) :
            RemBits'(credit[v]);
        avail_q[v] <= nonzero[v] && credit_ok[v];
      end
      rank_link_q    <= rank_link;
      links_q        <= (rank_count > RankBits'(StageCells)) ? RankBits'(StageCells) : rank_count;
      picks_q        <= '0;
      cycles_q       <= RemBits'(StageCells);
      stage_target_q <= stage_target_i;
      stage_stop_q   <= 1'b0;
    end else if (staging && hold_i) begin
      cycles_q <= '0;
    end else if (staging) begin
      cycles_q <= cycles_q - RemBits'(1);
      if (stage_refused) begin
        stage_stop_q <= 1'b1;
      end
      if (stage_pick) begin
        rem_q[{stage_port, stage_cls}]   <= rem_q[{stage_port, stage_cls}] - RemBits'(1);
        crem_q[{stage_port, stage_cls}]  <= crem_q[{stage_port, stage_cls}] - RemBits'(1);
        avail_q[{stage_port, stage_cls}] <= !stage_last && !stage_spent;
        picks_q                          <= picks_q + RankBits'(1);
      end
    end
  end

  // ==========================================================================
  // Staging picks still to come
  // ==========================================================================

  // The row counts every pick of a discharge in its staging slot, but the
  // picks run into the next two slots. The number still to come is reported
  // so that the load monitor can take it off its sample. Picks stop at the
  // link count or when the snapshot runs out of cells or credit, so the
  // total is known from the snapshot, and it drops to the picks made when a
  // hold or the read budget ends the staging. The sum over the snapshot is
  // split over the first two staging cycles for timing. The load monitor
  // takes the count in phase 1 only, so the two cycles in which it reads 0
  // are never seen.
  localparam int unsigned PartVoqs = 8;
  localparam int unsigned NumParts = GroupVoqs / PartVoqs;
  localparam int unsigned PartBits = $clog2(PartVoqs * (StageCells + 1) + 1);
  localparam int unsigned RemSumBits = $clog2(GroupVoqs * (StageCells + 1) + 1);

  logic [  NumParts-1:0][PartBits-1:0] part;
  logic [  NumParts-1:0][PartBits-1:0] part_q;
  logic [RemSumBits-1:0]               rem_sum;
  logic [  RankBits-1:0]               stage_total_q;

  always_comb begin
    for (int k = 0; k < NumParts; k++) begin
      part[k] = '0;
      for (int v = k * PartVoqs; v < (k + 1) * PartVoqs; v++) begin
        if (avail_q[v]) begin
          part[k] = part[k] + PartBits'((crem_q[v] < rem_q[v]) ? crem_q[v] : rem_q[v]);
        end
      end
    end
    rem_sum = '0;
    for (int k = 0; k < NumParts; k++) begin
      rem_sum = rem_sum + RemSumBits'(part_q[k]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_q <= '0;
    end else if (staging && cycles_q == RemBits'(StageCells)) begin
      part_q <= part;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_total_q <= '0;
    end else if (stage_i && !hold_i) begin
      stage_total_q <= '0;
    end else if (staging && (hold_i || stage_refused)) begin
      stage_total_q <= picks_q;
    end else if (staging && !stage_stop_q && cycles_q == RemBits'(StageCells - 1)) begin
      stage_total_q <= (rem_sum < RemSumBits'(links_q)) ? RankBits'(rem_sum) : links_q;
    end
  end

  assign stage_owed_o = (stage_total_q > picks_q) ? stage_total_q - picks_q : '0;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_stage_total_reached :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !staging |-> picks_q == stage_total_q);

  a_stage_owed_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !staging || cycles_q < RemBits'(StageCells - 1) |-> picks_q <= stage_total_q);

  a_deq_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      deq_valid_o && !deq_ready_i |=> deq_valid_o && $stable(
      deq_port_o
  ) && $stable(
      deq_cls_o
  ));

  a_outstanding_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      outstanding_q <= OutBits'(Cfg.TxStaticDepth));

  a_depart_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) depart_i |-> outstanding_q != '0);

  a_pick_eligible :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_valid_q |-> nonzero[{
    pick_port_q, pick_cls_q
  }]);

  a_no_pick_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i |-> !can_pick && !stage_pick);

  a_one_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) can_pick |=> !can_pick);

  // Staging never overlaps a static pick, another staging or a held request
  a_stage_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) staging |-> !can_pick && !pick_valid_q);

  a_stage_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_i |-> !staging);

  a_stage_no_stall :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      staging && (|stage_any) && (picks_q < links_q) |-> !deq_valid_q || deq_ready_i);

  a_stage_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      picks_q <= links_q && links_q <= RankBits'(StageCells));

  a_stage_in_snapshot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_pick |-> rem_q[{stage_port, stage_cls}] != '0 && nonzero[{stage_port, stage_cls}]);

  // Every release belongs to a cell picked and not yet departed
  a_due_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) due_o |-> outstanding_q != '0);

  a_one_pick_per_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) picked_q && !join_shift_i |-> !can_pick);
`endif

endmodule
