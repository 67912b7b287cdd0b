// ============================================================================
// mqv_dispatch_join.sv : join delay and visible counts of one group
// ============================================================================

module mqv_dispatch_join
  import mqv_pkg::*;
#(
    parameter mqv_cfg_t Cfg = MqvDefaultCfg,
    localparam int unsigned EnqLanes = 2,
    localparam int unsigned GroupVoqs = Cfg.NumPorts * Cfg.NumClasses,
    localparam int unsigned VoqBits = $clog2(GroupVoqs),
    localparam int unsigned JoinBins = Cfg.EligLagSlots,
    localparam int unsigned AgeBits = $clog2(JoinBins + 1),
    localparam int unsigned CellsBits = $clog2(Cfg.MaxPktCells + 1),
    localparam int unsigned CountBits = $clog2(Cfg.IbufCells + 1)
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                shift_i,
    input  logic [ EnqLanes-1:0]                lane_valid_i,
    input  logic [ EnqLanes-1:0][  VoqBits-1:0] lane_voq_i,
    input  logic [ EnqLanes-1:0][CellsBits-1:0] lane_cells_i,
    input  logic [ EnqLanes-1:0][  AgeBits-1:0] lane_age_i,
    input  logic                                dec_valid_i,
    input  logic [  VoqBits-1:0]                dec_voq_i,
    output logic [GroupVoqs-1:0]                nonzero_o,
    output logic [GroupVoqs-1:0]                single_o,
    output logic [GroupVoqs-1:0][CountBits-1:0] count_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned MergedBits = CellsBits + 1;

  // A channel can end one long packet and SlotBeats - 1 one-beat packets in a
  // slot, which bounds the cells of one VOQ with one arrival stamp.
  localparam int unsigned BinCells = Cfg.NumPorts * (Cfg.MaxPktCells + SlotBeats - 1);
  localparam int unsigned BinBits = $clog2(BinCells + 1);

  // ==========================================================================
  // Lane merge
  // ==========================================================================

  // Two appends for one VOQ and one age are summed on lane 0, so every bin
  // takes at most one add per cycle.
  logic [EnqLanes-1:0]                 lane_live;
  logic [EnqLanes-1:0][MergedBits-1:0] lane_amount;

  always_comb begin
    lane_live = lane_valid_i;
    for (int l = 0; l < EnqLanes; l++) begin
      lane_amount[l] = MergedBits'(lane_cells_i[l]);
    end
    if (&lane_valid_i && lane_voq_i[0] == lane_voq_i[1] && lane_age_i[0] == lane_age_i[1]) begin
      lane_amount[0] = MergedBits'(lane_cells_i[0]) + MergedBits'(lane_cells_i[1]);
      lane_live[1]   = 1'b0;
    end
  end

  // ==========================================================================
  // Per-VOQ bins and visible count
  // ==========================================================================

  // Bin k holds the cells that arrived k slots ago. At a slot start the bins
  // age by one and the oldest joins the visible count. Age JoinBins means
  // the cells are visible at once (late append or core not synchronised).
  // The pick arrives late in the cycle, so it only flips the bits of the
  // sum that a decrement would borrow through, which are known beforehand.
  for (genvar v = 0; v < GroupVoqs; v++) begin : g_voq
    logic [   JoinBins:0][MergedBits-1:0] add;
    logic [  BinBits-1:0]                 bin_q     [JoinBins];
    logic [CountBits-1:0]                 count_q;
    logic [CountBits-1:0]                 count_add;
    logic [CountBits-1:0]                 count_sum;
    logic [CountBits-1:0]                 borrow;
    logic                                 dec;

    always_comb begin
      add = '0;
      for (int l = 0; l < EnqLanes; l++) begin
        if (lane_live[l] && lane_voq_i[l] == VoqBits'(v)) begin
          add[lane_age_i[l]] = lane_amount[l];
        end
      end
    end

    assign dec = dec_valid_i && (dec_voq_i == VoqBits'(v));
    assign count_add = shift_i ? CountBits'(bin_q[JoinBins-1]) + CountBits'(add[JoinBins])
                               : CountBits'(add[JoinBins]);
    assign count_sum = count_q + count_add;

    assign borrow[0] = 1'b1;
    for (genvar b = 1; b < CountBits; b++) begin : g_borrow
      assign borrow[b] = !(|count_sum[b-1:0]);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int k = 0; k < JoinBins; k++) begin
          bin_q[k] <= '0;
        end
        count_q <= '0;
      end else begin
        if (shift_i) begin
          bin_q[0] <= BinBits'(add[0]);
          for (int k = 1; k < JoinBins; k++) begin
            bin_q[k] <= bin_q[k-1] + BinBits'(add[k]);
          end
        end else begin
          for (int k = 0; k < JoinBins; k++) begin
            bin_q[k] <= bin_q[k] + BinBits'(add[k]);
          end
        end
        count_q <= count_sum ^ (borrow & {CountBits{dec}});
      end
    end

    assign nonzero_o[v] = (count_q != '0);
    assign single_o[v]  = (count_q == CountBits'(1));
    assign count_o[v]   = count_q;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  for (genvar v = 0; v < GroupVoqs; v++) begin : g_check
    logic [BinBits:0] bin_sum;
    logic             bin_over;

    // Bins and count never wrap
    always_comb begin
      bin_over = 1'b0;
      for (int k = 0; k < JoinBins; k++) begin
        if (!shift_i) begin
          bin_sum = (BinBits + 1)'(g_voq[v].bin_q[k]);
        end else if (k > 0) begin
          bin_sum = (BinBits + 1)'(g_voq[v].bin_q[k-1]);
        end else begin
          bin_sum = '0;
        end
        bin_sum  = bin_sum + (BinBits + 1)'(g_voq[v].add[k]);
        bin_over = bin_over || (bin_sum > (BinBits + 1)'(BinCells));
      end
    end

    a_bin_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !bin_over);

    a_count_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (CountBits + 1)'(g_voq[v].count_q) + (CountBits + 1)'(g_voq[v].count_add)
        <= (CountBits + 1)'(Cfg.IbufCells));

    // Never pick an empty VOQ
    a_dec_nonempty :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        g_voq[v].dec |-> g_voq[v].count_q != '0);
  end
`endif

endmodule
