// ============================================================================
// mqv_pair_seq.sv : pair and flow sequence stamps for TX queues
// ============================================================================

module mqv_pair_seq
  import mqv_pkg::*;
#(
    parameter mqv_pkg::mqv_cfg_t Cfg = mqv_pkg::MqvDefaultCfg
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic         [Cfg.NumCores-1:0] restart_i,
    input  logic         [Cfg.NumLinks-1:0] stamp_i,
    input  mqv_voq_t     [Cfg.NumLinks-1:0] voq_i,
    output pair_seq_t    [Cfg.NumLinks-1:0] pair_seq_o,
    output flow_seq_t    [Cfg.NumLinks-1:0] flow_seq_o,
    input  mqv_voq_t     [Cfg.NumLinks-1:0] report_voq_i,
    output pair_seq_t    [Cfg.NumLinks-1:0] report_pair_o,
    output stamp_count_t [Cfg.NumLinks-1:0] report_count_o
);

  localparam int unsigned NumLinks = Cfg.NumLinks;
  localparam int unsigned NumDst = Cfg.NumCores;

  pair_seq_t    [ NumDst-1:0] pair_q;
  stamp_count_t [NumVoqs-1:0] count_q;
  logic         [ NumDst-1:0] pair_inc;
  logic         [NumVoqs-1:0] count_inc;

  // ==========================================================================
  // Stamps and reports, read before the increment
  // ==========================================================================

  always_comb begin
    for (int unsigned l = 0; l < NumLinks; l++) begin
      pair_seq_o[l] = pair_q[voq_i[l].om];
      flow_seq_o[l] = count_q[voq_index(voq_i[l])][FlowSeqBits-1:0];
    end
  end

  // Report read ports
  always_comb begin
    for (int unsigned l = 0; l < NumLinks; l++) begin
      report_pair_o[l]  = pair_q[report_voq_i[l].om];
      report_count_o[l] = count_q[voq_index(report_voq_i[l])];
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  // One cell per group per cycle over all lanes, so no counter sees two
  // increments in one cycle. A restarted pair starts its pair and flow
  // sequences again at 0, and the link stamps no cell toward it in that cycle.
  always_comb begin
    pair_inc  = '0;
    count_inc = '0;
    for (int unsigned l = 0; l < NumLinks; l++) begin
      if (stamp_i[l]) begin
        pair_inc[voq_i[l].om]          = 1'b1;
        count_inc[voq_index(voq_i[l])] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q <= '0;
    end else begin
      for (int unsigned d = 0; d < NumDst; d++) begin
        if (restart_i[d]) begin
          pair_q[d] <= '0;
        end else if (pair_inc[d]) begin
          pair_q[d] <= pair_q[d] + pair_seq_t'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int unsigned v = 0; v < NumVoqs; v++) begin
        if (restart_i[v/(NumVoqs/NumDst)]) begin
          count_q[v] <= '0;
        end else if (count_inc[v]) begin
          count_q[v] <= count_q[v] + stamp_count_t'(1);
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (NumDst * Cfg.NumPorts * Cfg.NumClasses == NumVoqs)
    else $fatal(1, "VOQ count does not match the configuration");
  end

  for (genvar a = 0; a < NumLinks; a++) begin : g_one_per_group
    for (genvar b = a + 1; b < NumLinks; b++) begin : g_pair
      a_one_stamp_per_group :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        stamp_i[a] && stamp_i[b] |-> voq_i[a].om != voq_i[b].om);
    end
  end
  a_no_stamp_on_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pair_inc & restart_i) == '0);

  // A cell stamped in the cycle of a report read takes the values read
  for (genvar r = 0; r < NumLinks; r++) begin : g_report
    for (genvar l = 0; l < NumLinks; l++) begin : g_stamp
      a_report_pair :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        stamp_i[l] && voq_i[l].om == report_voq_i[r].om |-> pair_seq_o[l] == report_pair_o[r]);

      a_report_count :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        stamp_i[l] && voq_i[l] == report_voq_i[r]
        |-> flow_seq_o[l] == report_count_o[r][FlowSeqBits-1:0]);
    end
  end
`endif

endmodule
