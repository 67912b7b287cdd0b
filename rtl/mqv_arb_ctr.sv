// ============================================================================
// mqv_arb_ctr.sv : discharge counters with their own HI capture
// ============================================================================

module mqv_arb_ctr
  import mqv_pkg::*;
#(
    parameter mqv_cfg_t Cfg = MqvDefaultCfg,
    localparam int unsigned AddrBits = 12,
    localparam int unsigned DataBits = 32
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  mqv_dis_ev_t                ev_i,
    input  logic        [AddrBits-1:0] addr_i,
    input  logic                       read_i,
    output logic                       hit_o,
    output logic        [DataBits-1:0] rdata_o
);

  // ==========================================================================
  // Counter map
  // ==========================================================================

  // DIS_SLOTS, DIS_LATE and ARB_ORDERS, then LNK_IDLE_FILL of each link
  localparam int unsigned NumFixed = 3;
  localparam int unsigned NumCtrs = NumFixed + Cfg.NumLinks;
  localparam int unsigned CtrStep = 8;
  localparam int unsigned FixedBase = 'h120;
  localparam int unsigned FillBase = 'h140;

  function automatic logic [NumCtrs-1:0][AddrBits-1:0] ctr_table();
    logic [NumCtrs-1:0][AddrBits-1:0] table_addr;
    for (int unsigned index = 0; index < NumCtrs; index++) begin
      if (index < NumFixed) begin
        table_addr[index] = AddrBits'(FixedBase + index * CtrStep);
      end else begin
        table_addr[index] = AddrBits'(FillBase + (index - NumFixed) * CtrStep);
      end
    end
    return table_addr;
  endfunction

  // ==========================================================================
  // Counters
  // ==========================================================================

  mqv_regs_ctr #(
      .NumCtrs(NumCtrs),
      .CtrAddr(ctr_table())
  ) u_bank (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .inc_i  ({ev_i.idle_fill, ev_i.arb_order, ev_i.dis_late, ev_i.dis_slot}),
      .addr_i (addr_i),
      .read_i (read_i),
      .hit_o  (hit_o),
      .rdata_o(rdata_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert ($bits(mqv_dis_ev_t) == NumCtrs)
    else $fatal(1, "counter map does not cover the discharge events");
  end
`endif

endmodule
