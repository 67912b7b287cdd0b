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
  logic [ChanBits-1:0]                   chan_start_q;
  logic [BankBits-1:0]                   bank_start_q;
  logic [BankBits-1:0]                   bank_start_d;

  // ==========================================================================
  // Rank matching
  // ==========================================================================

  logic [NumChans-1:0]                   req_rot;
  logic [NumBanks-1:0]                   ok_rot;
  logic [NumChans-1:0][ChanRankBits-1:0] chan_rank;
  logic [NumBanks-1:0][    RankBits-1:0] bank_rank;
  logic [NumChans-1:0][    NumBanks-1:0] match_rot;

  always_comb begin
    logic [ChanRankBits-1:0] chan_count;
    logic [    RankBits-1:0] bank_count;

    chan_count = '0;
    for (int unsigned i = 0; i < NumChans; i++) begin
      req_rot[i]   = req_i[ChanBits'(i)+chan_start_q];
      chan_rank[i] = chan_count;
      chan_count   = chan_count + ChanRankBits'(req_rot[i]);
    end

    bank_count = '0;
    for (int unsigned j = 0; j < NumBanks; j++) begin
      ok_rot[j]    = bank_ok_i[BankBits'(j)+bank_start_q];
      bank_rank[j] = bank_count;
      bank_count   = bank_count + RankBits'(ok_rot[j]);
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

  always_comb begin
    logic [ChanBits-1:0] chan;
    logic [BankBits-1:0] bank;

    chan         = '0;
    bank         = '0;
    grant_o      = '0;
    grant_bank_o = '0;
    bank_v_o     = '0;
    bank_chan_o  = '0;
    bank_start_d = bank_start_q;
    for (int unsigned i = 0; i < NumChans; i++) begin
      for (int unsigned j = 0; j < NumBanks; j++) begin
        if (match_rot[i][j]) begin
          chan               = ChanBits'(i) + chan_start_q;
          bank               = BankBits'(j) + bank_start_q;
          grant_o[chan]      = 1'b1;
          grant_bank_o[chan] = bank;
          bank_v_o[bank]     = 1'b1;
          bank_chan_o[bank]  = chan;
          bank_start_d       = bank + BankBits'(1'b1);
        end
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
