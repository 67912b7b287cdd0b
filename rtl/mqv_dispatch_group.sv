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
    localparam int unsigned CountBits = $clog2(Cfg.IbufCells + 1)
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic     [Cfg.NumPorts-1:0][         13:0] quantum_i,
    input  logic                                       join_shift_i,
    input  logic                                       snapshot_i,
    input  logic                                       select_i,
    input  logic     [    EnqLanes-1:0]                lane_valid_i,
    input  logic     [    EnqLanes-1:0][  VoqBits-1:0] lane_voq_i,
    input  logic     [    EnqLanes-1:0][CellsBits-1:0] lane_cells_i,
    input  logic     [    EnqLanes-1:0][  AgeBits-1:0] lane_age_i,
    input  logic                                       depart_i,
    output logic                                       due_o,
    output logic                                       deq_valid_o,
    input  logic                                       deq_ready_i,
    output port_id_t                                   deq_port_o,
    output cls_t                                       deq_cls_o,
    output logic     [   GroupVoqs-1:0][CountBits-1:0] waiting_o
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
      .dec_valid_i (pick_valid_q),
      .dec_voq_i   ({pick_port_q, pick_cls_q}),
      .nonzero_o   (nonzero),
      .single_o    (single),
      .count_o     (waiting_o)
  );

  // ==========================================================================
  // Eligibility snapshot (phase 1)
  // ==========================================================================

  logic [GroupVoqs-1:0] elig_q;
  logic [GroupVoqs-1:0] single_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elig_q   <= '0;
      single_q <= '0;
    end else if (snapshot_i) begin
      elig_q   <= nonzero;
      single_q <= single;
    end
  end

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

  assign room     = (outstanding_q < OutBits'(Cfg.TxStaticDepth));
  assign can_pick = select_i && (|class_any) && room && !deq_valid_q;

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

  // The discharge picks of a later release will share this register, one
  // request per cycle, with the link taken from the staging plan.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deq_valid_q <= 1'b0;
      deq_port_q  <= '0;
      deq_cls_q   <= '0;
    end else if (can_pick) begin
      deq_valid_q <= 1'b1;
      deq_port_q  <= sel_port;
      deq_cls_q   <= sel_cls;
    end else if (deq_ready_i) begin
      deq_valid_q <= 1'b0;
    end
  end

  assign deq_valid_o = deq_valid_q;
  assign deq_port_o  = deq_port_q;
  assign deq_cls_o   = deq_cls_q;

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
    end else if (pick_valid_q) begin
      deficit_q[pick_cls_q][pick_port_q] <= deficit_next;
      if (pick_renew_q) begin
        ptr_q[pick_cls_q] <= pick_port_q;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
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

  a_one_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) can_pick |=> !can_pick);

  // Every release belongs to a cell picked and not yet departed
  a_due_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) due_o |-> outstanding_q != '0);

  a_one_pick_per_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) picked_q && !join_shift_i |-> !can_pick);
`endif

endmodule
