// ============================================================================
// mqv_reseq_store.sv : resequencer entry RAM with per-lane write holding
// ============================================================================

module mqv_reseq_store
  import mqv_pkg::*;
#(
    parameter mqv_cfg_t Cfg = MqvDefaultCfg,
    parameter type desc_t = logic,
    localparam int unsigned NumLanes = Cfg.NumLinks,
    localparam int unsigned NumSrc = Cfg.NumCores,
    localparam int unsigned SrcBits = $clog2(NumSrc),
    localparam int unsigned IdxBits = $clog2(Cfg.WindowCells),
    localparam int unsigned NumBanks = 4,
    localparam int unsigned BankBits = 2,
    localparam int unsigned BankDepth = NumSrc * Cfg.WindowCells / 2,
    localparam int unsigned BankAddrBits = $clog2(BankDepth),
    localparam int unsigned LanesPerBank = NumLanes / 2,
    localparam int unsigned PickBits = $clog2(LanesPerBank)
) (
    input logic clk_i,
    input logic rst_ni,

    // entries accepted by the check, one per lane
    input logic  [NumLanes-1:0]              load_i,
    input logic  [NumLanes-1:0][SrcBits-1:0] load_src_i,
    input logic  [NumLanes-1:0][IdxBits-1:0] load_idx_i,
    input desc_t [NumLanes-1:0]              load_desc_i,

    // entries not yet in RAM
    output logic [NumLanes-1:0]              hold_valid_o,
    output logic [NumLanes-1:0][SrcBits-1:0] hold_src_o,
    output logic [NumLanes-1:0][IdxBits-1:0] hold_idx_o,

    // release reads, data one cycle later
    input  logic  [1:0]               rd_valid_i,
    input  logic  [1:0][BankBits-1:0] rd_bank_i,
    input  logic  [1:0][ SrcBits-1:0] rd_src_i,
    input  logic  [1:0][ IdxBits-1:0] rd_idx_i,
    output desc_t [1:0]               rd_desc_o
);

  // ==========================================================================
  // Holding registers
  // ==========================================================================

  // Lane l writes banks {l[0], idx[0]}. Four lanes share a bank and each lane
  // brings at most one cell in four cycles, so round robin empties every
  // holding register within four cycles, before the lane's next cell.
  logic  [NumLanes-1:0]              hold_valid_q;
  logic  [NumLanes-1:0][SrcBits-1:0] hold_src_q;
  logic  [NumLanes-1:0][IdxBits-1:0] hold_idx_q;
  desc_t [NumLanes-1:0]              hold_desc_q;
  logic  [NumLanes-1:0]              granted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= '0;
    end else begin
      for (int l = 0; l < NumLanes; l++) begin
        if (load_i[l]) begin
          hold_valid_q[l] <= 1'b1;
        end else if (granted[l]) begin
          hold_valid_q[l] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < NumLanes; l++) begin
      if (load_i[l]) begin
        hold_src_q[l]  <= load_src_i[l];
        hold_idx_q[l]  <= load_idx_i[l];
        hold_desc_q[l] <= load_desc_i[l];
      end
    end
  end

  assign hold_valid_o = hold_valid_q;
  assign hold_src_o   = hold_src_q;
  assign hold_idx_o   = hold_idx_q;

  // ==========================================================================
  // Write arbitration per bank
  // ==========================================================================

  logic  [NumBanks-1:0][    PickBits-1:0] rr_q;
  logic  [NumBanks-1:0]                   bank_we;
  logic  [NumBanks-1:0][    PickBits-1:0] bank_pick;
  logic  [NumBanks-1:0][BankAddrBits-1:0] bank_waddr;
  desc_t [NumBanks-1:0]                   bank_wdata;

  always_comb begin
    bank_we   = '0;
    bank_pick = '0;
    for (int b = 0; b < NumBanks; b++) begin
      for (int k = LanesPerBank - 1; k >= 0; k--) begin
        automatic int unsigned pick = (int'(rr_q[b]) + k) % LanesPerBank;
        automatic int unsigned lane = pick * 2 + b / 2;
        if (hold_valid_q[lane] && hold_idx_q[lane][0] == 1'(b % 2)) begin
          bank_we[b]   = 1'b1;
          bank_pick[b] = PickBits'(pick);
        end
      end
    end
  end

  always_comb begin
    granted = '0;
    for (int b = 0; b < NumBanks; b++) begin
      automatic int unsigned lane = int'(bank_pick[b]) * 2 + b / 2;
      bank_waddr[b] = {hold_src_q[lane], hold_idx_q[lane][IdxBits-1:1]};
      bank_wdata[b] = hold_desc_q[lane];
      if (bank_we[b]) begin
        granted[lane] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        if (bank_we[b]) begin
          rr_q[b] <= PickBits'((int'(bank_pick[b]) + 1) % LanesPerBank);
        end
      end
    end
  end

  // ==========================================================================
  // Banks
  // ==========================================================================

  logic  [NumBanks-1:0]                   bank_re;
  logic  [NumBanks-1:0][BankAddrBits-1:0] bank_raddr;
  desc_t [NumBanks-1:0]                   bank_rdata;
  logic  [         1:0][    BankBits-1:0] rd_bank_q;

  always_comb begin
    bank_re    = '0;
    bank_raddr = '0;
    for (int r = 0; r < 2; r++) begin
      if (rd_valid_i[r]) begin
        bank_re[rd_bank_i[r]]    = 1'b1;
        bank_raddr[rd_bank_i[r]] = {rd_src_i[r], rd_idx_i[r][IdxBits-1:1]};
      end
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    mqv_ram_1r1w #(
        .Depth(BankDepth),
        .Width($bits(desc_t))
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (bank_we[b]),
        .waddr_i(bank_waddr[b]),
        .wdata_i(bank_wdata[b]),
        .re_i   (bank_re[b]),
        .raddr_i(bank_raddr[b]),
        .rdata_o(bank_rdata[b])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bank_q <= '0;
    end else begin
      rd_bank_q <= rd_bank_i;
    end
  end

  assign rd_desc_o[0] = bank_rdata[rd_bank_q[0]];
  assign rd_desc_o[1] = bank_rdata[rd_bank_q[1]];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  for (genvar l = 0; l < NumLanes; l++) begin : g_hold_assert
    // a lane's next entry never finds its holding register still waiting
    a_hold_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        load_i[l] |-> !hold_valid_q[l] || granted[l]);
  end

  a_read_banks_differ :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      &rd_valid_i |-> rd_bank_i[0] != rd_bank_i[1]);

  for (genvar r = 0; r < 2; r++) begin : g_read_assert
    for (genvar l = 0; l < NumLanes; l++) begin : g_lane
      // an entry is read only after its write
      a_read_after_write :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          rd_valid_i[r] && hold_valid_q[l] |->
          hold_src_q[l] != rd_src_i[r] || hold_idx_q[l] != rd_idx_i[r]);
    end
  end
`endif

endmodule
