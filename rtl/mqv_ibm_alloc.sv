// ============================================================================
// mqv_ibm_alloc.sv : channel to bank write allocator
// ============================================================================

module mqv_ibm_alloc #(
    parameter mqv_pkg::mqv_cfg_t Cfg = mqv_pkg::MqvDefaultCfg,
    localparam int unsigned NumChans = Cfg.NumPorts,
    localparam int unsigned NumBanks = Cfg.IbufBanks,
    localparam int unsigned ChanBits = $clog2(NumChans),
    localparam int unsigned BankBits = $clog2(NumBanks)
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic [NumChans-1:0]               req_i,
    input  logic [NumBanks-1:0]               bank_ok_i,
    output logic [NumChans-1:0]               grant_o,
    output logic [NumChans-1:0][BankBits-1:0] grant_bank_o,
    output logic [NumChans-1:0][NumBanks-1:0] grant_onehot_o,
    output logic [NumBanks-1:0]               bank_v_o,
    output logic [NumBanks-1:0][ChanBits-1:0] bank_chan_o
);

  // ==========================================================================
  // Parameters and rotation state
  // ==========================================================================

  localparam int unsigned RankBits = BankBits + 1;
  localparam int unsigned ChanRankBits = ChanBits + 1;

  // The k-th requesting channel from chan_start_q gets the k-th usable bank
  // from bank_start_q, so a request waits only when every usable bank is
  // taken. The bank pointer moves past the last bank used, which stripes
  // consecutive cells over the banks. The active set of bank sleep only
  // changes bank_ok_i, apart from the gathering of writes below.
  logic [ChanBits-1:0] chan_start_q;
  logic [BankBits-1:0] bank_start_q;
  logic [BankBits-1:0] bank_start_d;

  // ==========================================================================
  // Ranks
  // ==========================================================================

  // Counts are balanced trees, and the masks of the channels or banks ahead
  // in rotation order come from the rotation registers alone
  function automatic logic [ChanRankBits-1:0] count_chans(input logic [NumChans-1:0] bits);
    logic [NumChans-1:0][ChanRankBits-1:0] level;
    for (int unsigned k = 0; k < NumChans; k++) begin
      level[k] = ChanRankBits'(bits[k]);
    end
    for (int unsigned span = 1; span < NumChans; span = span * 2) begin
      for (int unsigned k = 0; k + span < NumChans; k = k + 2 * span) begin
        level[k] = level[k] + level[k+span];
      end
    end
    return level[0];
  endfunction

  function automatic logic [RankBits-1:0] count_banks(input logic [NumBanks-1:0] bits);
    logic [NumBanks-1:0][RankBits-1:0] level;
    for (int unsigned k = 0; k < NumBanks; k++) begin
      level[k] = RankBits'(bits[k]);
    end
    for (int unsigned span = 1; span < NumBanks; span = span * 2) begin
      for (int unsigned k = 0; k + span < NumBanks; k = k + 2 * span) begin
        level[k] = level[k] + level[k+span];
      end
    end
    return level[0];
  endfunction

  logic [    NumChans-1:0][    NumChans-1:0] chan_ahead;
  logic [    NumBanks-1:0][    NumBanks-1:0] bank_ahead;
  logic [    NumChans-1:0][ChanRankBits-1:0] chan_rank;
  logic [    NumBanks-1:0][    RankBits-1:0] bank_rank;
  logic [ChanRankBits-1:0]                   req_count;
  logic [    RankBits-1:0]                   ok_count;

  always_comb begin
    for (int unsigned c = 0; c < NumChans; c++) begin
      for (int unsigned k = 0; k < NumChans; k++) begin
        chan_ahead[c][k] = (ChanBits'(k) - chan_start_q) < (ChanBits'(c) - chan_start_q);
      end
      chan_rank[c] = count_chans(req_i & chan_ahead[c]);
    end
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned k = 0; k < NumBanks; k++) begin
        bank_ahead[b][k] = (BankBits'(k) - bank_start_q) < (BankBits'(b) - bank_start_q);
      end
      bank_rank[b] = count_banks(bank_ok_i & bank_ahead[b]);
    end
    req_count = count_chans(req_i);
    ok_count  = count_banks(bank_ok_i);
  end

  // ==========================================================================
  // Matching by rank
  // ==========================================================================

  // A channel is granted when its rank is below the number of usable banks,
  // so the grant waits on one count and one compare. The bank of each rank
  // comes from registered state and is ready early.
  logic [NumBanks-1:0][BankBits-1:0] bank_of_rank;
  logic [NumChans-1:0][ChanBits-1:0] chan_of_rank;
  logic [RankBits-1:0]               used_count;

  always_comb begin
    for (int unsigned r = 0; r < NumBanks; r++) begin
      logic [NumBanks-1:0][BankBits-1:0] level;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        level[b] = BankBits'(b) & {BankBits{bank_ok_i[b] && int'(bank_rank[b]) == r}};
      end
      for (int unsigned span = 1; span < NumBanks; span = span * 2) begin
        for (int unsigned k = 0; k + span < NumBanks; k = k + 2 * span) begin
          level[k] = level[k] | level[k+span];
        end
      end
      bank_of_rank[r] = level[0];
    end
    for (int unsigned r = 0; r < NumChans; r++) begin
      logic [NumChans-1:0][ChanBits-1:0] level;
      for (int unsigned c = 0; c < NumChans; c++) begin
        level[c] = ChanBits'(c) & {ChanBits{req_i[c] && int'(chan_rank[c]) == r}};
      end
      for (int unsigned span = 1; span < NumChans; span = span * 2) begin
        for (int unsigned k = 0; k + span < NumChans; k = k + 2 * span) begin
          level[k] = level[k] | level[k+span];
        end
      end
      chan_of_rank[r] = level[0];
    end

    for (int unsigned c = 0; c < NumChans; c++) begin
      grant_o[c]      = req_i[c] && (int'(chan_rank[c]) < int'(ok_count));
      grant_bank_o[c] = bank_of_rank[chan_rank[c][ChanBits-1:0]];
    end

    // The same match as one bit per bank, for the write address, which
    // then needs no select by rank
    for (int unsigned c = 0; c < NumChans; c++) begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        grant_onehot_o[c][b] = req_i[c] && bank_ok_i[b] && (int'(chan_rank[c]) == int'(bank_rank[b]));
      end
    end
    for (int unsigned b = 0; b < NumBanks; b++) begin
      bank_v_o[b]    = bank_ok_i[b] && (int'(bank_rank[b]) < int'(req_count));
      bank_chan_o[b] = chan_of_rank[bank_rank[b][BankBits-1:0]];
    end

    // The pointer moves past the highest bank used
    used_count = (int'(req_count) < int'(ok_count)) ? RankBits'(req_count) : ok_count;
    if (used_count == '0) begin
      bank_start_d = bank_start_q;
    end else begin
      bank_start_d = bank_of_rank[used_count-RankBits'(1)] + BankBits'(1'b1);
    end
  end

  // Writes gather in the lowest banks while the banks from CompactFirst up
  // have been unusable for CompactCycles cycles, as in an active set of one
  // or two banks. Bank 1 then takes only the writes that bank 0 cannot, and
  // empties soon after it leaves the set, where a stripe would leave it
  // holding cells that wait a credit round trip.
  localparam int unsigned CompactFirst = 2;
  localparam int unsigned CompactCycles = 8;
  localparam int unsigned CompactBits = $clog2(CompactCycles + 1);

  logic [CompactBits-1:0] upper_idle_q;
  logic                   compact;

  assign compact = (upper_idle_q == CompactBits'(CompactCycles));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upper_idle_q <= '0;
    end else if (bank_ok_i[NumBanks-1:CompactFirst] != '0) begin
      upper_idle_q <= '0;
    end else if (!compact) begin
      upper_idle_q <= upper_idle_q + CompactBits'(1'b1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_start_q <= '0;
      bank_start_q <= '0;
    end else begin
      chan_start_q <= chan_start_q + ChanBits'(1'b1);
      bank_start_q <= compact ? '0 : bank_start_d;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [ChanRankBits-1:0] sum_req;
  logic [ChanRankBits-1:0] sum_grant;
  logic [    RankBits-1:0] sum_ok;

  always_comb begin
    sum_req   = '0;
    sum_grant = '0;
    sum_ok    = '0;
    for (int unsigned i = 0; i < NumChans; i++) begin
      sum_req   = sum_req + ChanRankBits'(req_i[i]);
      sum_grant = sum_grant + ChanRankBits'(grant_o[i]);
    end
    for (int unsigned j = 0; j < NumBanks; j++) begin
      sum_ok = sum_ok + RankBits'(bank_ok_i[j]);
    end
  end

  // A request waits only when every usable bank is taken
  a_work_conserving :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(sum_grant) == ((int'(sum_req) < int'(sum_ok)) ? int'(sum_req) : int'(sum_ok)));
  a_grant_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~req_i) == '0);
  a_bank_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (bank_v_o & ~bank_ok_i) == '0);

  for (genvar c = 0; c < NumChans; c++) begin : g_sva_chan
    a_grant_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        grant_onehot_o[c] == (grant_o[c] ? (NumBanks'(1) << grant_bank_o[c]) : '0));
    a_grant_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        grant_o[c] |-> bank_v_o[grant_bank_o[c]] && (int'(bank_chan_o[grant_bank_o[c]]) == c));
  end
`endif

endmodule
