// ============================================================================
// mqv_ing_admit.sv : ingress cell counts and admission lookups
// ============================================================================

module mqv_ing_admit
  import mqv_pkg::*;
#(
    parameter mqv_cfg_t Cfg = MqvDefaultCfg,
    localparam int unsigned CountBits = $clog2(Cfg.MaxPktCells + 1)
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */  // thresholds only
    input  mqv_rt_cfg_t                                    cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  mqv_voq_t     [Cfg.NumPorts-1:0]                lookup_voq_i,
    output logic         [Cfg.NumPorts-1:0]                admit_o,
    input  mqv_voq_t     [Cfg.NumPorts-1:0]                open_voq_i,
    input  logic         [Cfg.NumPorts-1:0][CountBits-1:0] open_cells_i,
    input  logic         [Cfg.NumPorts-1:0]                commit_valid_i,
    input  mqv_voq_t     [Cfg.NumPorts-1:0]                commit_voq_i,
    input  logic         [Cfg.NumPorts-1:0][CountBits-1:0] commit_cells_i,
    input  logic         [Cfg.NumCores-1:0]                deq_valid_i,
    input  mqv_deq_req_t [Cfg.NumCores-1:0]                deq_i
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned NumChannels = Cfg.NumPorts;
  localparam int unsigned NumGroups = Cfg.NumCores;
  localparam int unsigned CommitLanes = 2;
  localparam int unsigned VoqCntBits = $clog2(Cfg.IbufCells + 1);
  localparam int unsigned SumBits = VoqCntBits + 1;
  localparam int unsigned NumClasses = Cfg.NumClasses;
  localparam int unsigned GroupVoqs = NumVoqs / NumGroups;
  localparam int unsigned GroupVoqBits = $clog2(GroupVoqs);

  typedef logic [VoqCntBits-1:0] voq_cnt_t;
  typedef logic [SumBits-1:0] sum_t;
  typedef logic [CountBits-1:0] count_t;
  typedef logic [GroupVoqBits-1:0] group_voq_t;

  // cells of open packets and of commits in flight, at most one packet each
  localparam int unsigned PendTerms = NumChannels + CommitLanes;
  localparam int unsigned PendBits = CountBits + $clog2(PendTerms);

  typedef logic [PendBits-1:0] pend_t;

  function automatic pend_t tree_sum(input pend_t [PendTerms-1:0] terms);
    for (int step = 1; step < PendTerms; step *= 2) begin
      for (int i = 0; i + step < PendTerms; i += 2 * step) begin
        terms[i] = terms[i] + terms[i+step];
      end
    end
    return terms[0];
  endfunction

  // ==========================================================================
  // Event stage
  // ==========================================================================

  // The end arbiter lets at most two commits through per cycle, so two lanes
  // carry them in channel order.
  logic       [CommitLanes-1:0] lane_valid_d;
  mqv_voq_t   [CommitLanes-1:0] lane_voq_d;
  count_t     [CommitLanes-1:0] lane_cells_d;
  logic       [CommitLanes-1:0] lane_valid_q;
  mqv_voq_t   [CommitLanes-1:0] lane_voq_q;
  count_t     [CommitLanes-1:0] lane_cells_q;

  logic       [  NumGroups-1:0] deq_valid_q;
  group_voq_t [  NumGroups-1:0] deq_voq_q;

  always_comb begin
    lane_valid_d = '0;
    lane_voq_d   = '0;
    lane_cells_d = '0;
    for (int c = NumChannels - 1; c >= 0; c--) begin
      if (commit_valid_i[c]) begin
        lane_valid_d[1] = lane_valid_d[0];
        lane_voq_d[1]   = lane_voq_d[0];
        lane_cells_d[1] = lane_cells_d[0];
        lane_valid_d[0] = 1'b1;
        lane_voq_d[0]   = commit_voq_i[c];
        lane_cells_d[0] = commit_cells_i[c];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q <= '0;
      lane_voq_q   <= '0;
      lane_cells_q <= '0;
      deq_valid_q  <= '0;
      deq_voq_q    <= '0;
    end else begin
      lane_valid_q <= lane_valid_d;
      lane_voq_q   <= lane_voq_d;
      lane_cells_q <= lane_cells_d;
      deq_valid_q  <= deq_valid_i;
      for (int g = 0; g < NumGroups; g++) begin
        deq_voq_q[g] <= {deq_i[g].voq.port, deq_i[g].voq.cls};
      end
    end
  end

  // ==========================================================================
  // Committed cell counts per VOQ
  // ==========================================================================

  voq_cnt_t [NumVoqs-1:0] count_q;
  voq_cnt_t [NumVoqs-1:0] count_d;
  voq_cnt_t               total_q;
  voq_cnt_t               total_d;

  always_comb begin
    for (int v = 0; v < NumVoqs; v++) begin
      count_d[v] = count_q[v];
      for (int l = 0; l < CommitLanes; l++) begin
        if (lane_valid_q[l] && (lane_voq_q[l] == mqv_voq_t'(v))) begin
          count_d[v] = count_d[v] + VoqCntBits'(lane_cells_q[l]);
        end
      end
      if (deq_valid_q[v/GroupVoqs] && (deq_voq_q[v/GroupVoqs] == group_voq_t'(v % GroupVoqs))) begin
        count_d[v] = count_d[v] - VoqCntBits'(1);
      end
    end
    total_d = total_q;
    for (int l = 0; l < CommitLanes; l++) begin
      if (lane_valid_q[l]) begin
        total_d = total_d + VoqCntBits'(lane_cells_q[l]);
      end
    end
    for (int g = 0; g < NumGroups; g++) begin
      total_d = total_d - VoqCntBits'(deq_valid_q[g]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      total_q <= '0;
    end else begin
      count_q <= count_d;
      total_q <= total_d;
    end
  end

  // ==========================================================================
  // Shared threshold check
  // ==========================================================================

  // Written cells of open packets and the commits still in the event stage
  // are added to the committed total, so nothing is missed between stages.
  // The small terms are summed in a tree beside the count lookup.
  sum_t                  buffer_total;
  logic [NumClasses-1:0] shared_ok_q;

  always_comb begin
    automatic pend_t [PendTerms-1:0] terms;
    for (int c = 0; c < NumChannels; c++) begin
      terms[c] = pend_t'(open_cells_i[c]);
    end
    for (int l = 0; l < CommitLanes; l++) begin
      terms[NumChannels+l] = lane_valid_q[l] ? pend_t'(lane_cells_q[l]) : '0;
    end
    buffer_total = sum_t'(total_q) + sum_t'(tree_sum(terms));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shared_ok_q <= '0;
    end else begin
      for (int k = 0; k < NumClasses; k++) begin
        shared_ok_q[k] <= buffer_total < sum_t'(cfg_i.shared_thresh[k]);
      end
    end
  end

  // ==========================================================================
  // Per-channel VOQ lookups
  // ==========================================================================

  sum_t [NumChannels-1:0] voq_total;

  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      automatic pend_t [PendTerms-1:0] terms;
      for (int o = 0; o < NumChannels; o++) begin
        terms[o] = (open_voq_i[o] == lookup_voq_i[c]) ? pend_t'(open_cells_i[o]) : '0;
      end
      for (int l = 0; l < CommitLanes; l++) begin
        terms[NumChannels+l] = (lane_valid_q[l] && (lane_voq_q[l] == lookup_voq_i[c])) ?
            pend_t'(lane_cells_q[l]) : '0;
      end
      voq_total[c] = sum_t'(count_q[voq_index(lookup_voq_i[c])]) + sum_t'(tree_sum(terms));
      admit_o[c] = (voq_total[c] < sum_t'(cfg_i.voq_thresh[lookup_voq_i[c].cls]))
                   && shared_ok_q[lookup_voq_i[c].cls];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(commit_valid_i) <= CommitLanes)
  else $error("more commits than event lanes");

  for (genvar g = 0; g < NumGroups; g++) begin : gen_deq_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        deq_valid_i[g] |-> deq_i[g].voq.om == core_id_t'(g))
    else $error("dequeue on a lane of another group");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        deq_valid_q[g] |-> count_q[g*GroupVoqs+int'(deq_voq_q[g])] != '0)
    else $error("dequeue from an empty VOQ count");
  end

  int unsigned count_sum;

  always_comb begin
    count_sum = 0;
    for (int v = 0; v < NumVoqs; v++) begin
      count_sum += int'(count_q[v]);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) count_sum == int'(total_q))
  else $error("committed total differs from the VOQ counts");

  assert property (@(posedge clk_i) disable iff (!rst_ni) total_q <= VoqCntBits'(Cfg.IbufCells))
  else $error("committed cells exceed the buffer");
`endif

endmodule
