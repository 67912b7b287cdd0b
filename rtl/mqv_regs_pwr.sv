// ============================================================================
// mqv_regs_pwr.sv : power registers, clock holds and power counters
// ============================================================================

module mqv_regs_pwr
  import mqv_pkg::*;
#(
    parameter mqv_cfg_t Cfg = MqvDefaultCfg,
    localparam int unsigned AddrBits = 12,
    localparam int unsigned DataBits = 32
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic            [AddrBits-1:0] addr_i,
    input  logic            [DataBits-1:0] wdata_i,
    input  logic                           write_i,
    input  logic                           read_i,
    input  logic                           apply_i,
    output mqv_pwr_cfg_t                   cfg_o,
    output mqv_clk_hold_t                  hold_o,
    input  mqv_pwr_status_t                status_i,
    input  mqv_pwr_ev_t                    ev_i,
    output logic                           hit_o,
    output logic            [DataBits-1:0] rdata_o
);

  // ==========================================================================
  // Register map
  // ==========================================================================

  localparam logic [AddrBits-1:0] AddrPwrStatus = 12'h020;
  localparam logic [AddrBits-1:0] AddrClkHoldUnit = 12'h024;
  localparam logic [AddrBits-1:0] AddrPwrCtrl = 12'h0E0;
  localparam logic [AddrBits-1:0] AddrLinkSleep = 12'h0E4;
  localparam logic [AddrBits-1:0] AddrQuiet = 12'h0E8;
  localparam logic [AddrBits-1:0] AddrBankSleep = 12'h0EC;

  // Field positions
  localparam int unsigned CtrlBankSleep = 0;
  localparam int unsigned CtrlLinkSleep = 1;
  localparam int unsigned SleepIdleLsb = 0;
  localparam int unsigned WakeSlotsLsb = 8;
  localparam int unsigned SleepLevelLsb = 16;
  localparam int unsigned BankWakeLsb = 0;
  localparam int unsigned BankFillLsb = 8;
  localparam int unsigned BankMinLsb = 16;
  localparam int unsigned BankHoldLsb = 24;
  localparam int unsigned StatusTxLsb = 0;
  localparam int unsigned StatusBankLsb = 8;
  localparam int unsigned StatusLoadLsb = 16;
  localparam int unsigned StatusSetLsb = 28;
  localparam int unsigned HoldBits = $bits(mqv_clk_hold_t);

  // ==========================================================================
  // Decode
  // ==========================================================================

  logic aligned;
  logic sel_status;
  logic sel_hold;
  logic sel_ctrl;
  logic sel_link_sleep;
  logic sel_quiet;
  logic sel_bank_sleep;
  logic reg_hit;
  logic ctr_hit;

  assign aligned = (addr_i[1:0] == 2'b00);
  assign sel_status = aligned && (addr_i == AddrPwrStatus);
  assign sel_hold = aligned && (addr_i == AddrClkHoldUnit);
  assign sel_ctrl = aligned && (addr_i == AddrPwrCtrl);
  assign sel_link_sleep = aligned && (addr_i == AddrLinkSleep);
  assign sel_quiet = aligned && (addr_i == AddrQuiet);
  assign sel_bank_sleep = aligned && (addr_i == AddrBankSleep);
  assign reg_hit = |{sel_status, sel_hold, sel_ctrl, sel_link_sleep, sel_quiet, sel_bank_sleep};
  assign hit_o = reg_hit || ctr_hit;

  // ==========================================================================
  // Shadow, active copy and holds
  // ==========================================================================

  mqv_pwr_cfg_t  shadow_q;
  mqv_pwr_cfg_t  active_q;
  mqv_clk_hold_t hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= MqvPwrCfgReset;
      hold_q   <= '0;
    end else if (write_i) begin
      if (sel_hold) begin
        hold_q <= wdata_i[HoldBits-1:0];
      end
      if (sel_ctrl) begin
        shadow_q.bank_sleep <= wdata_i[CtrlBankSleep];
        shadow_q.link_sleep <= wdata_i[CtrlLinkSleep];
      end
      if (sel_link_sleep) begin
        shadow_q.sleep_idle  <= wdata_i[SleepIdleLsb+:8];
        shadow_q.wake_slots  <= wdata_i[WakeSlotsLsb+:2];
        shadow_q.sleep_level <= wdata_i[SleepLevelLsb+:LoadBits];
      end
      if (sel_quiet) begin
        shadow_q.quiet <= wdata_i[7:0];
      end
      if (sel_bank_sleep) begin
        shadow_q.bank_wake <= wdata_i[BankWakeLsb+:6];
        shadow_q.bank_fill <= wdata_i[BankFillLsb+:6];
        shadow_q.bank_min  <= wdata_i[BankMinLsb+:4];
        shadow_q.bank_hold <= wdata_i[BankHoldLsb+:8];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= MqvPwrCfgReset;
    end else if (apply_i) begin
      active_q <= shadow_q;
    end
  end

  assign cfg_o  = active_q;
  assign hold_o = hold_q;

  // ==========================================================================
  // Counters
  // ==========================================================================

  // BANK_EN_CYCLES of each bank, then four counters of each link and three
  // of each source
  localparam int unsigned NumLinkCtr = 4;
  localparam int unsigned NumSrcCtr = 3;
  localparam int unsigned NumBankCtrs = Cfg.IbufBanks;
  localparam int unsigned NumLinkCtrs = NumLinkCtr * Cfg.NumLinks;
  localparam int unsigned NumSrcCtrs = NumSrcCtr * Cfg.NumCores;
  localparam int unsigned NumCtrs = NumBankCtrs + NumLinkCtrs + NumSrcCtrs;
  localparam int unsigned CtrStep = 8;
  localparam int unsigned GroupStep = 'h20;
  localparam int unsigned BankBase = 'hB00;
  localparam int unsigned LinkBase = 'hB40;
  localparam int unsigned SrcBase = 'hC40;

  function automatic logic [NumCtrs-1:0][AddrBits-1:0] ctr_table();
    logic [NumCtrs-1:0][AddrBits-1:0] table_addr;
    for (int unsigned b = 0; b < NumBankCtrs; b++) begin
      table_addr[b] = AddrBits'(BankBase + b * CtrStep);
    end
    for (int unsigned k = 0; k < NumLinkCtrs; k++) begin
      table_addr[NumBankCtrs+k] =
          AddrBits'(LinkBase + (k / NumLinkCtr) * GroupStep + (k % NumLinkCtr) * CtrStep);
    end
    for (int unsigned k = 0; k < NumSrcCtrs; k++) begin
      table_addr[NumBankCtrs+NumLinkCtrs+k] =
          AddrBits'(SrcBase + (k / NumSrcCtr) * GroupStep + (k % NumSrcCtr) * CtrStep);
    end
    return table_addr;
  endfunction

  logic [ NumCtrs-1:0] events;
  logic [DataBits-1:0] ctr_rdata;

  always_comb begin
    events = '0;
    for (int unsigned b = 0; b < NumBankCtrs; b++) begin
      events[b] = ev_i.bank_en[b];
    end
    for (int unsigned l = 0; l < Cfg.NumLinks; l++) begin
      events[NumBankCtrs+NumLinkCtr*l+0] = ev_i.sleep_slot[l];
      events[NumBankCtrs+NumLinkCtr*l+1] = ev_i.sleep_tx[l];
      events[NumBankCtrs+NumLinkCtr*l+2] = ev_i.ctrl_tx[l];
      events[NumBankCtrs+NumLinkCtr*l+3] = ev_i.sleep_rx[l];
    end
    for (int unsigned s = 0; s < Cfg.NumCores; s++) begin
      events[NumBankCtrs+NumLinkCtrs+NumSrcCtr*s+0] = ev_i.quiet_drop[s];
      events[NumBankCtrs+NumLinkCtrs+NumSrcCtr*s+1] = ev_i.restart[s];
      events[NumBankCtrs+NumLinkCtrs+NumSrcCtr*s+2] = ev_i.restart_rx[s];
    end
  end

  mqv_regs_ctr #(
      .NumCtrs(NumCtrs),
      .CtrAddr(ctr_table())
  ) u_bank (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .inc_i  (events),
      .addr_i (addr_i),
      .read_i (read_i),
      .hit_o  (ctr_hit),
      .rdata_o(ctr_rdata)
  );

  // ==========================================================================
  // Read data
  // ==========================================================================

  always_comb begin
    rdata_o = ctr_rdata;
    if (sel_status) begin
      rdata_o[StatusTxLsb+:8]          = status_i.tx_sleep;
      rdata_o[StatusBankLsb+:8]        = status_i.bank_en;
      rdata_o[StatusLoadLsb+:LoadBits] = status_i.load;
      rdata_o[StatusSetLsb+:3]         = status_i.bank_set;
    end
    if (sel_hold) begin
      rdata_o[HoldBits-1:0] = hold_q;
    end
    if (sel_ctrl) begin
      rdata_o[CtrlBankSleep] = shadow_q.bank_sleep;
      rdata_o[CtrlLinkSleep] = shadow_q.link_sleep;
    end
    if (sel_link_sleep) begin
      rdata_o[SleepIdleLsb+:8]         = shadow_q.sleep_idle;
      rdata_o[WakeSlotsLsb+:2]         = shadow_q.wake_slots;
      rdata_o[SleepLevelLsb+:LoadBits] = shadow_q.sleep_level;
    end
    if (sel_quiet) begin
      rdata_o[7:0] = shadow_q.quiet;
    end
    if (sel_bank_sleep) begin
      rdata_o[BankWakeLsb+:6] = shadow_q.bank_wake;
      rdata_o[BankFillLsb+:6] = shadow_q.bank_fill;
      rdata_o[BankMinLsb+:4]  = shadow_q.bank_min;
      rdata_o[BankHoldLsb+:8] = shadow_q.bank_hold;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_decode_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {sel_status, sel_hold, sel_ctrl, sel_link_sleep, sel_quiet, sel_bank_sleep, ctr_hit}
  ));

  a_cfg_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(apply_i) |-> $stable(active_q));
`endif

endmodule
