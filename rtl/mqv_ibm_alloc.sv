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
  // consecutive cells over the banks. Packing into an active set later only
  // changes bank_ok_i and holds bank_start_q at the first active bank.
  logic [ChanBits-1:0] chan_start_q;
  logic [BankBits-1:0] bank_start_q;
  logic [BankBits-1:0] bank_start_d;

  // ==========================================================================
  // Rank matching
  // ==========================================================================

  // Every rank is its own balanced count, so the channel side, which starts
  // at the ports late in the cycle, has no adder chain across the channels
  function automatic logic [RankBits-1:0] count_ones(input logic [NumBanks-1:0] bits);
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

  logic [NumChans-1:0]                   req_rot;
  logic [NumBanks-1:0]                   ok_rot;
  logic [NumChans-1:0][ChanRankBits-1:0] chan_rank;
  logic [NumBanks-1:0][    RankBits-1:0] bank_rank;
  logic [NumChans-1:0][    NumBanks-1:0] match_rot;

  always_comb begin
    for (int unsigned i = 0; i < NumChans; i++) begin
      req_rot[i] = req_i[ChanBits'(i)+chan_start_q];
    end
    for (int unsigned j = 0; j < NumBanks; j++) begin
      ok_rot[j] = bank_ok_i[BankBits'(j)+bank_start_q];
    end

    for (int unsigned i = 0; i < NumChans; i++) begin
      chan_rank[i] = ChanRankBits'(count_ones(NumBanks'(req_rot & ((NumChans'(1) << i) - 1'b1))));
    end
    for (int unsigned j = 0; j < NumBanks; j++) begin
      bank_rank[j] = count_ones(ok_rot & ((NumBanks'(1) << j) - 1'b1));
    end

    for (int unsigned i = 0; i < NumChans; i++) begin
      for (int unsigned j = 0; j < NumBanks; j++) begin
        match_rot[i][j] = req_rot[i] && ok_rot[j] && (int'(chan_rank[i]) == int'(bank_rank[j]));
      end
    end
  end

  // ==========================================================================
  // Outputs in channel and bank order
  // ==========================================================================

  // Matches are gathered in the rotated order and turned back with the
  // rotation registers, so no output waits on a dynamic write index
  logic [NumChans-1:0]               grant_rot;
  logic [NumChans-1:0][BankBits-1:0] bank_of_rot;
  logic [NumBanks-1:0]               used_rot;
  logic [NumBanks-1:0][ChanBits-1:0] chan_of_rot;

  always_comb begin
    grant_rot   = '0;
    bank_of_rot = '0;
    used_rot    = '0;
    chan_of_rot = '0;
    for (int unsigned i = 0; i < NumChans; i++) begin
      for (int unsigned j = 0; j < NumBanks; j++) begin
        if (match_rot[i][j]) begin
          grant_rot[i]   = 1'b1;
          bank_of_rot[i] = bank_of_rot[i] | BankBits'(j);
          used_rot[j]    = 1'b1;
          chan_of_rot[j] = chan_of_rot[j] | ChanBits'(i);
        end
      end
    end

    for (int unsigned c = 0; c < NumChans; c++) begin
      logic [ChanBits-1:0] i;
      i               = ChanBits'(c) - chan_start_q;
      grant_o[c]      = grant_rot[i];
      grant_bank_o[c] = bank_of_rot[i] + bank_start_q;
    end
    for (int unsigned b = 0; b < NumBanks; b++) begin
      logic [BankBits-1:0] j;
      j              = BankBits'(b) - bank_start_q;
      bank_v_o[b]    = used_rot[j];
      bank_chan_o[b] = chan_of_rot[j] + chan_start_q;
    end

    // The pointer moves past the highest bank used
    bank_start_d = bank_start_q;
    for (int unsigned j = 0; j < NumBanks; j++) begin
      if (used_rot[j]) begin
        bank_start_d = BankBits'(j) + bank_start_q + BankBits'(1'b1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_start_q <= '0;
      bank_start_q <= '0;
    end else begin
      chan_start_q <= chan_start_q + ChanBits'(1'b1);
      bank_start_q <= bank_start_d;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [ChanRankBits-1:0] req_count;
  logic [ChanRankBits-1:0] grant_count;
  logic [    RankBits-1:0] ok_count;

  always_comb begin
    req_count   = '0;
    grant_count = '0;
    ok_count    = '0;
    for (int unsigned i = 0; i < NumChans; i++) begin
      req_count   = req_count + ChanRankBits'(req_i[i]);
      grant_count = grant_count + ChanRankBits'(grant_o[i]);
    end
    for (int unsigned j = 0; j < NumBanks; j++) begin
      ok_count = ok_count + RankBits'(bank_ok_i[j]);
    end
  end

  // A request waits only when every usable bank is taken
  a_work_conserving :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(grant_count) == ((int'(req_count) < int'(ok_count)) ? int'(req_count) : int'(ok_count)));
  a_grant_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~req_i) == '0);
  a_bank_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (bank_v_o & ~bank_ok_i) == '0);

  for (genvar c = 0; c < NumChans; c++) begin : g_sva_chan
    a_grant_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        grant_o[c] |-> bank_v_o[grant_bank_o[c]] && (int'(bank_chan_o[grant_bank_o[c]]) == c));
  end
`endif

endmodule
