// ============================================================================
// mqv_ibm_free.sv : per-bank free cell lists
// ============================================================================

module mqv_ibm_free #(
    parameter mqv_pkg::mqv_cfg_t Cfg = mqv_pkg::MqvDefaultCfg,
    localparam int unsigned NumBanks = Cfg.IbufBanks,
    localparam int unsigned IdxBits = $clog2(Cfg.IbufCells / Cfg.IbufBanks)
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic [NumBanks-1:0]              pop_i,
    input  logic [NumBanks-1:0]              push_i,
    input  logic [NumBanks-1:0][IdxBits-1:0] push_idx_i,
    input  logic [NumBanks-1:0][IdxBits-1:0] next_i,
    output logic [NumBanks-1:0]              avail_o,
    output logic [NumBanks-1:0][IdxBits-1:0] pop_idx_o,
    output logic [NumBanks-1:0]              pop_list_o,
    output logic [NumBanks-1:0][IdxBits-1:0] head_o,
    output logic [NumBanks-1:0][  IdxBits:0] used_o
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int unsigned BankCells = Cfg.IbufCells / Cfg.IbufBanks;
  localparam int unsigned CntBits = IdxBits + 1;

  // ==========================================================================
  // State
  // ==========================================================================

  // A bank hands out index fill_q until it reaches the bank size, so no
  // reset-time loop is needed. Cells freed after that form a LIFO chained
  // through the descriptor RAM (next_i is the link of the popped head).
  logic [NumBanks-1:0][CntBits-1:0] fill_q;
  logic [NumBanks-1:0][CntBits-1:0] list_cnt_q;
  logic [NumBanks-1:0][IdxBits-1:0] head_q;
  logic [NumBanks-1:0]              reload_q;
  logic [NumBanks-1:0]              fill_done;

  // ==========================================================================
  // Outputs
  // ==========================================================================

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    assign fill_done[b]  = (fill_q[b] == CntBits'(BankCells));
    assign head_o[b]     = reload_q[b] ? next_i[b] : head_q[b];
    assign pop_list_o[b] = fill_done[b];
    assign pop_idx_o[b]  = fill_done[b] ? head_o[b] : fill_q[b][IdxBits-1:0];
    assign avail_o[b]    = !fill_done[b] || (list_cnt_q[b] != '0);
    assign used_o[b]     = fill_q[b] - list_cnt_q[b];
  end

  // ==========================================================================
  // Updates
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q     <= '0;
      list_cnt_q <= '0;
      head_q     <= '0;
      reload_q   <= '0;
    end else begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        reload_q[b] <= pop_i[b] && fill_done[b];
        head_q[b]   <= push_i[b] ? push_idx_i[b] : head_o[b];
        if (pop_i[b] && !fill_done[b]) begin
          fill_q[b] <= fill_q[b] + CntBits'(1'b1);
        end
        if (push_i[b]) begin
          list_cnt_q[b] <= list_cnt_q[b] + CntBits'(1'b1);
        end else if (pop_i[b] && fill_done[b]) begin
          list_cnt_q[b] <= list_cnt_q[b] - CntBits'(1'b1);
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  for (genvar b = 0; b < NumBanks; b++) begin : g_sva
    a_pop_avail :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i[b] |-> avail_o[b]);
    a_push_pop_excl :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(push_i[b] && pop_i[b]));
    a_fill_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fill_q[b] <= CntBits'(BankCells));
    // Every listed cell was handed out once, so the free count never
    // exceeds the bank size
    a_list_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) list_cnt_q[b] <= fill_q[b]);
    a_push_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        push_i[b] |-> list_cnt_q[b] < fill_q[b]);
  end
`endif

endmodule
