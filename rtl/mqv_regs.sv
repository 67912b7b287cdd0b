// ============================================================================
// mqv_regs.sv : APB4 registers, shadow configuration and interrupts
// ============================================================================

module mqv_regs
  import mqv_pkg::*;
#(
    parameter mqv_cfg_t Cfg = MqvDefaultCfg,
    parameter type apb_req_t = mqv_apb_req_t,
    parameter type apb_rsp_t = mqv_apb_rsp_t
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  core_id_t               core_id_i,
    input  logic                   arbiter_en_i,
    input  logic                   synced_i,
    input  slot_t                  slot_i,
    input  logic                   slot_start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // pstrb is all ones by rule and pprot is not checked
    input  apb_req_t               apb_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output apb_rsp_t               apb_rsp_o,
    output mqv_rt_cfg_t            cfg_o,
    input  logic                   sync_err_i,
    input  mqv_ing_ev_t            ing_ev_i,
    input  mqv_link_ev_t           link_ev_i,
    input  mqv_reseq_ev_t          reseq_ev_i,
    input  mqv_ebm_ev_t            ebm_ev_i,
    input  mqv_dis_ev_t            dis_ev_i,
    input  logic            [ 7:0] load_row_i,
    output logic            [ 7:0] clk_hold_o,
    output logic                   irq_o,
    // Power
    output mqv_pwr_cfg_t           pwr_cfg_o,
    output mqv_clk_hold_t          pwr_hold_o,
    input  mqv_pwr_status_t        pwr_status_i,
    input  mqv_pwr_ev_t            pwr_ev_i,
    // Credits
    output mqv_credit_cfg_t        crd_cfg_o,
    input  mqv_credit_ev_t         crd_ev_i,
    input  mqv_ecs_ev_t            ecs_ev_i,
    input  logic            [12:0] crd_free_i
);

  // ==========================================================================
  // Register map
  // ==========================================================================

  localparam int unsigned AddrBits = 12;
  localparam int unsigned DataBits = 32;

  localparam logic [AddrBits-1:0] AddrId = 12'h000;
  localparam logic [AddrBits-1:0] AddrStatus = 12'h004;
  localparam logic [AddrBits-1:0] AddrCommit = 12'h008;
  localparam logic [AddrBits-1:0] AddrIrqStatus = 12'h00C;
  localparam logic [AddrBits-1:0] AddrIrqEnable = 12'h010;
  localparam logic [AddrBits-1:0] AddrClkHold = 12'h014;
  localparam logic [AddrBits-1:0] AddrVoqThresh = 12'h040;
  localparam logic [AddrBits-1:0] AddrSharedThresh = 12'h050;
  localparam logic [AddrBits-1:0] AddrDrrQuantum = 12'h060;
  localparam logic [AddrBits-1:0] AddrLossTimeout = 12'h080;
  localparam logic [AddrBits-1:0] AddrReasmTimeout = 12'h084;
  localparam logic [AddrBits-1:0] AddrLinkErr = 12'h088;
  localparam logic [AddrBits-1:0] AddrTxEnable = 12'h08C;

  localparam logic [DataBits-1:0] IdValue = 32'h4D51_5601;

  // Discharge and arbiter registers
  localparam logic [AddrBits-1:0] AddrLoadRow = 12'h018;
  localparam logic [AddrBits-1:0] AddrArbLead = 12'h090;
  localparam logic [AddrBits-1:0] AddrArbMaxLat = 12'h094;
  localparam logic [AddrBits-1:0] AddrArbSpacing = 12'h098;
  localparam logic [AddrBits-1:0] AddrArbRowAge = 12'h09C;
  localparam logic [AddrBits-1:0] AddrLoadThresh = 12'h0A0;
  localparam int unsigned CommitRefused = 30;
  localparam int unsigned LeadBits = 7;
  localparam int unsigned MaxLatBits = 6;
  localparam int unsigned SpacingBits = 6;
  localparam int unsigned RowAgeBits = 8;
  localparam int unsigned LoadOffShift = 16;
  localparam int unsigned LeadMin = 16;
  localparam int unsigned LeadMax = 64;

  // Field positions
  localparam int unsigned StatusSynced = 0;
  localparam int unsigned StatusArbiter = 1;
  localparam int unsigned StatusCoreId = 4;
  localparam int unsigned StatusPending = 8;
  localparam int unsigned CommitAtSlot = 16;
  localparam int unsigned CommitPending = 31;
  localparam int unsigned LinkErrDownCrc = 0;
  localparam int unsigned LinkErrUpGood = 8;

  localparam int unsigned ThreshBits = 14;
  localparam int unsigned QuantumBits = 14;
  localparam int unsigned LossBits = 10;
  localparam int unsigned ReasmBits = 12;
  localparam int unsigned LinkErrBits = 4;
  localparam int unsigned TxEnableBits = 8;
  localparam int unsigned ClkHoldBits = 8;
  localparam int unsigned ClassBits = $clog2(Cfg.NumClasses);
  localparam int unsigned PortBits = $clog2(Cfg.NumPorts);

  // Interrupt status bits
  localparam int unsigned IrqBits = 11;
  localparam int unsigned IrqSyncErr = 0;
  localparam int unsigned IrqLinkDown = 1;
  localparam int unsigned IrqCrcErr = 2;
  localparam int unsigned IrqCellLost = 3;
  localparam int unsigned IrqReasmDrop = 4;
  localparam int unsigned IrqIngDrop = 5;
  localparam int unsigned IrqCommit = 6;
  localparam int unsigned IrqCommitRefused = 7;
  localparam int unsigned IrqDisLate = 8;
  localparam int unsigned IrqCrdStale = 9;
  localparam int unsigned IrqRestart = 10;

  // ==========================================================================
  // Access decode
  // ==========================================================================

  logic                 run_q;
  logic                 access;
  logic                 write_en;
  logic                 read_en;
  logic                 aligned;
  logic [ AddrBits-1:0] addr;
  logic [ DataBits-1:0] wdata;
  logic                 sel_id;
  logic                 sel_status;
  logic                 sel_commit;
  logic                 sel_irq_status;
  logic                 sel_irq_enable;
  logic                 sel_clk_hold;
  logic                 sel_voq_thresh;
  logic                 sel_shared_thresh;
  logic                 sel_drr_quantum;
  logic                 sel_loss_timeout;
  logic                 sel_reasm_timeout;
  logic                 sel_link_err;
  logic                 sel_tx_enable;
  logic [ClassBits-1:0] class_index;
  logic [ PortBits-1:0] port_index;
  logic                 reg_hit;
  logic                 ctr_hit;
  logic [ DataBits-1:0] ctr_rdata;

  // Run flag, set at the first edge after the release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // An access phase completes in its first cycle once the run flag is set
  assign access = apb_req_i.psel && apb_req_i.penable && run_q;
  assign write_en = access && apb_req_i.pwrite;
  assign read_en = access && !apb_req_i.pwrite;
  assign addr = apb_req_i.paddr;
  assign wdata = apb_req_i.pwdata;
  assign aligned = (addr[1:0] == 2'b00);

  assign sel_id = aligned && (addr == AddrId);
  assign sel_status = aligned && (addr == AddrStatus);
  assign sel_commit = aligned && (addr == AddrCommit);
  assign sel_irq_status = aligned && (addr == AddrIrqStatus);
  assign sel_irq_enable = aligned && (addr == AddrIrqEnable);
  assign sel_clk_hold = aligned && (addr == AddrClkHold);
  assign sel_loss_timeout = aligned && (addr == AddrLossTimeout);
  assign sel_reasm_timeout = aligned && (addr == AddrReasmTimeout);
  assign sel_link_err = aligned && (addr == AddrLinkErr);
  assign sel_tx_enable = aligned && (addr == AddrTxEnable);

  assign sel_voq_thresh    = aligned &&
      (addr[AddrBits-1:ClassBits+2] == AddrVoqThresh[AddrBits-1:ClassBits+2]);
  assign sel_shared_thresh = aligned &&
      (addr[AddrBits-1:ClassBits+2] == AddrSharedThresh[AddrBits-1:ClassBits+2]);
  assign sel_drr_quantum   = aligned &&
      (addr[AddrBits-1:PortBits+2] == AddrDrrQuantum[AddrBits-1:PortBits+2]);
  assign class_index = addr[ClassBits+1:2];
  assign port_index = addr[PortBits+1:2];

  assign reg_hit = |{sel_id, sel_status, sel_commit, sel_irq_status, sel_irq_enable,
                     sel_clk_hold, sel_voq_thresh, sel_shared_thresh, sel_drr_quantum,
                     sel_loss_timeout, sel_reasm_timeout, sel_link_err, sel_tx_enable};

  // ==========================================================================
  // Discharge register decode
  // ==========================================================================

  logic                sel_load_row;
  logic                sel_arb_lead;
  logic                sel_arb_max_lat;
  logic                sel_arb_spacing;
  logic                sel_arb_row_age;
  logic                sel_load_thresh;
  logic                arb_reg_hit;
  logic                arb_ctr_hit;
  logic                arb_hit;
  logic [DataBits-1:0] arb_rdata;
  logic [DataBits-1:0] arb_ctr_rdata;
  logic                commit_refused;
  logic                commit_refused_q;
  logic [ IrqBits-1:0] irq_arb_set;
  logic                pwr_hit;
  logic [DataBits-1:0] pwr_rdata;
  logic                crd_hit;
  logic [DataBits-1:0] crd_rdata;
  logic                crd_refuse;

  assign sel_load_row = aligned && (addr == AddrLoadRow);
  assign sel_arb_lead = aligned && (addr == AddrArbLead);
  assign sel_arb_max_lat = aligned && (addr == AddrArbMaxLat);
  assign sel_arb_spacing = aligned && (addr == AddrArbSpacing);
  assign sel_arb_row_age = aligned && (addr == AddrArbRowAge);
  assign sel_load_thresh = aligned && (addr == AddrLoadThresh);
  assign arb_reg_hit = |{sel_load_row, sel_arb_lead, sel_arb_max_lat, sel_arb_spacing,
                         sel_arb_row_age, sel_load_thresh};
  assign arb_hit = arb_reg_hit || arb_ctr_hit;

  // ==========================================================================
  // Shadow and active configuration
  // ==========================================================================

  mqv_rt_cfg_t shadow_q;
  mqv_rt_cfg_t active_q;
  logic        commit_pending_q;
  logic        commit_at_slot_q;
  slot_t       commit_slot_q;
  logic        commit_apply;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= MqvRtCfgReset;
    end else if (write_en) begin
      if (sel_voq_thresh) begin
        shadow_q.voq_thresh[class_index] <= wdata[ThreshBits-1:0];
      end
      if (sel_shared_thresh) begin
        shadow_q.shared_thresh[class_index] <= wdata[ThreshBits-1:0];
      end
      if (sel_drr_quantum) begin
        shadow_q.drr_quantum[port_index] <= wdata[QuantumBits-1:0];
      end
      if (sel_loss_timeout) begin
        shadow_q.loss_timeout <= wdata[LossBits-1:0];
      end
      if (sel_reasm_timeout) begin
        shadow_q.reasm_timeout <= wdata[ReasmBits-1:0];
      end
      if (sel_link_err) begin
        shadow_q.down_crc <= wdata[LinkErrDownCrc+:LinkErrBits];
        shadow_q.up_good  <= wdata[LinkErrUpGood+:LinkErrBits];
      end
      if (sel_tx_enable) begin
        shadow_q.tx_enable <= wdata[TxEnableBits-1:0];
      end
      if (sel_arb_lead) begin
        shadow_q.arb_lead <= wdata[LeadBits-1:0];
      end
      if (sel_arb_max_lat) begin
        shadow_q.arb_max_lat <= wdata[MaxLatBits-1:0];
      end
      if (sel_arb_spacing) begin
        shadow_q.arb_spacing <= wdata[SpacingBits-1:0];
      end
      if (sel_arb_row_age) begin
        shadow_q.arb_row_age <= wdata[RowAgeBits-1:0];
      end
      if (sel_load_thresh) begin
        shadow_q.load_on  <= wdata[ThreshBits-1:0];
        shadow_q.load_off <= wdata[LoadOffShift+:ThreshBits];
      end
    end
  end

  // A new COMMIT replaces a pending one. Until the core is synchronised
  // there is no slot start, so a commit waits for the first one.
  assign commit_apply = commit_pending_q && slot_start_i &&
      (!commit_at_slot_q || (slot_i == commit_slot_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_pending_q <= 1'b0;
      commit_at_slot_q <= 1'b0;
      commit_slot_q    <= '0;
    end else if (write_en && sel_commit) begin
      commit_pending_q <= 1'b1;
      commit_at_slot_q <= wdata[CommitAtSlot];
      commit_slot_q    <= wdata[SlotBits-1:0];
    end else if (commit_apply) begin
      commit_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= MqvRtCfgReset;
    end else if (commit_apply && !commit_refused) begin
      active_q <= shadow_q;
    end
  end

  assign cfg_o = active_q;

  // ==========================================================================
  // Commit refusal
  // ==========================================================================

  // A lead outside 16 to 64, or shorter than the latency bound, or a credit
  // setting out of bound keeps every active register. The flag stays until
  // software writes COMMIT again.
  assign commit_refused = (32'(shadow_q.arb_lead) < LeadMin) ||
      (32'(shadow_q.arb_lead) > LeadMax) ||
      (32'(shadow_q.arb_lead) < 32'(shadow_q.arb_max_lat) + LeadMarginSlots) || crd_refuse;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_refused_q <= 1'b0;
    end else if (write_en && sel_commit) begin
      commit_refused_q <= 1'b0;
    end else if (commit_apply && commit_refused) begin
      commit_refused_q <= 1'b1;
    end
  end

  always_comb begin
    irq_arb_set                   = '0;
    irq_arb_set[IrqCommitRefused] = commit_apply && commit_refused;
    irq_arb_set[IrqDisLate]       = dis_ev_i.dis_late;
  end

  // ==========================================================================
  // Interrupts and clock hold
  // ==========================================================================

  logic [    IrqBits-1:0] irq_set;
  logic [    IrqBits-1:0] irq_status_q;
  logic [    IrqBits-1:0] irq_enable_q;
  logic [ClkHoldBits-1:0] clk_hold_q;
  logic                   irq_q;

  always_comb begin
    irq_set               = irq_arb_set;
    irq_set[IrqSyncErr]   = sync_err_i;
    irq_set[IrqLinkDown]  = |link_ev_i.down;
    irq_set[IrqCrcErr]    = |link_ev_i.crc_err;
    irq_set[IrqCellLost]  = |reseq_ev_i.lost;
    irq_set[IrqReasmDrop] = |{ebm_ev_i.drop_gap, ebm_ev_i.drop_timeout};
    irq_set[IrqIngDrop]   = |{ing_ev_i.drop_admit, ing_ev_i.drop_tkeep, ing_ev_i.drop_oversize};
    irq_set[IrqCommit]    = commit_apply && !commit_refused;
    irq_set[IrqCrdStale]  = |{crd_ev_i.stale_rx, ecs_ev_i.stale_rx};
    irq_set[IrqRestart]   = |pwr_ev_i.restart;
  end

  // A bit raised in the cycle that software clears it stays set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      clk_hold_q   <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~((write_en && sel_irq_status) ? wdata[IrqBits-1:0] : '0))
          | irq_set;
      if (write_en && sel_irq_enable) begin
        irq_enable_q <= wdata[IrqBits-1:0];
      end
      if (write_en && sel_clk_hold) begin
        clk_hold_q <= wdata[ClkHoldBits-1:0];
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign clk_hold_o = clk_hold_q;
  assign irq_o      = irq_q;

  // ==========================================================================
  // Counters
  // ==========================================================================

  // Groups of counters that share one HI capture: SYNC_ERR, ingress channel,
  // link, resequencer source, egress port, credit OM, egress scheduler port
  // and source. Counter k of unit u sits at base + u * stride + 8k and takes
  // the k-th field of the unit's events.
  localparam int unsigned NumGroups = 8;
  localparam int unsigned CtrStep = 8;
  localparam int unsigned IncBits = EvLostBits;

  localparam int unsigned GroupBase[NumGroups] = '{
      'h100,
      'h200,
      'h400,
      'h600,
      'h800,
      'h300,
      'h900,
      'hA00
  };
  localparam int unsigned GroupStride[NumGroups] = '{
      'h000,
      'h020,
      'h040,
      'h040,
      'h020,
      'h020,
      'h020,
      'h010
  };
  localparam int unsigned GroupUnits[NumGroups] = '{
      1,
      Cfg.NumPorts,
      Cfg.NumLinks,
      Cfg.NumCores,
      Cfg.NumPorts,
      Cfg.NumCores,
      Cfg.NumPorts,
      Cfg.NumCores
  };
  localparam int unsigned GroupFields[NumGroups] = '{1, 4, 8, 5, 3, 3, 3, 2};

  function automatic int unsigned group_first(int unsigned group);
    int unsigned first = 0;
    for (int unsigned g = 0; g < group; g++) begin
      first += GroupUnits[g] * GroupFields[g];
    end
    return first;
  endfunction

  localparam int unsigned NumCtrs = group_first(NumGroups);

  function automatic logic [NumCtrs-1:0][AddrBits-1:0] ctr_table();
    logic [NumCtrs-1:0][AddrBits-1:0] table_addr;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      for (int unsigned k = 0; k < GroupUnits[g] * GroupFields[g]; k++) begin
        table_addr[group_first(g)+k] = AddrBits'(
            GroupBase[g] + (k / GroupFields[g]) * GroupStride[g] + (k % GroupFields[g]) * CtrStep);
      end
    end
    return table_addr;
  endfunction

  if ($bits(
          mqv_ing_ev_t
      ) != Cfg.NumPorts * GroupFields[1] || $bits(
          mqv_link_ev_t
      ) != Cfg.NumLinks * GroupFields[2] || $bits(
          mqv_reseq_ev_t
      ) != Cfg.NumCores * (EvLostBits + 4 * EvCountBits) || $bits(
          mqv_ebm_ev_t
      ) != Cfg.NumPorts * 4 || $bits(
          mqv_credit_ev_t
      ) != Cfg.NumCores * GroupFields[5] || $bits(
          mqv_ecs_ev_t
      ) != Cfg.NumPorts * GroupFields[6] + Cfg.NumCores * GroupFields[7]) begin : g_table_error
    $error("counter table does not cover the event structs");
  end

  // ==========================================================================
  // Increments in table order
  // ==========================================================================

  // Groups of one-bit events are read from one flat vector. Each event struct
  // holds one vector of units per field with the first field in the top
  // bits, so field f of unit u is bit (fields - 1 - f) * units + u of it.
  localparam int unsigned OneBits = $bits(
      mqv_ing_ev_t
  ) + $bits(
      mqv_link_ev_t
  ) + $bits(
      mqv_credit_ev_t
  ) + $bits(
      mqv_ecs_ev_t
  );
  localparam int OneBase[NumGroups] = '{
      -1,
      0,
      $bits(mqv_ing_ev_t),
      -1,
      -1,
      $bits(mqv_ing_ev_t) + $bits(mqv_link_ev_t),
      OneBits - Cfg.NumPorts * GroupFields[6],
      OneBits - $bits(mqv_ecs_ev_t)
  };

  typedef int one_index_t[NumCtrs];

  // Bit of the flat vector of each counter, -1 for a wider event
  function automatic one_index_t one_table();
    one_index_t index;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      for (int unsigned u = 0; u < GroupUnits[g]; u++) begin
        for (int unsigned f = 0; f < GroupFields[g]; f++) begin
          index[group_first(g)+u*GroupFields[g]+f] = (OneBase[g] < 0) ? -1 :
              OneBase[g] + int'((GroupFields[g] - 1 - f) * GroupUnits[g] + u);
        end
      end
    end
    return index;
  endfunction

  localparam one_index_t OneIndex = one_table();
  localparam int unsigned ReseqFirst = group_first(3);
  localparam int unsigned EbmFirst = group_first(4);

  logic [OneBits-1:0]              one_ev;
  logic [NumCtrs-1:0][IncBits-1:0] inc;

  assign one_ev = {ecs_ev_i, crd_ev_i, link_ev_i, ing_ev_i};

  always_comb begin
    inc = '0;
    for (int unsigned i = 0; i < NumCtrs; i++) begin
      if (OneIndex[i] >= 0) begin
        inc[i] = IncBits'(one_ev[OneIndex[i]]);
      end
    end
    inc[0] = IncBits'(sync_err_i);

    for (int unsigned u = 0; u < Cfg.NumCores; u++) begin
      inc[ReseqFirst+u*GroupFields[3]+0] = IncBits'(reseq_ev_i.lost[u]);
      inc[ReseqFirst+u*GroupFields[3]+1] = IncBits'(reseq_ev_i.late[u]);
      inc[ReseqFirst+u*GroupFields[3]+2] = IncBits'(reseq_ev_i.dup[u]);
      inc[ReseqFirst+u*GroupFields[3]+3] = IncBits'(reseq_ev_i.out_of_window[u]);
      inc[ReseqFirst+u*GroupFields[3]+4] = IncBits'(reseq_ev_i.no_buffer[u]);
    end

    for (int unsigned u = 0; u < Cfg.NumPorts; u++) begin
      inc[EbmFirst+u*GroupFields[4]+0] = IncBits'(ebm_ev_i.pkt_out[u]);
      inc[EbmFirst+u*GroupFields[4]+1] = IncBits'(ebm_ev_i.drop_gap[u]);
      inc[EbmFirst+u*GroupFields[4]+2] = IncBits'(ebm_ev_i.drop_timeout[u]);
    end
  end

  mqv_regs_ctr #(
      .NumCtrs(NumCtrs),
      .IncBits(IncBits),
      .CtrAddr(ctr_table())
  ) u_counters (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .inc_i  (inc),
      .addr_i (addr),
      .read_i (read_en),
      .hit_o  (ctr_hit),
      .rdata_o(ctr_rdata)
  );

  // ==========================================================================
  // Discharge counters and read data
  // ==========================================================================

  mqv_arb_ctr #(
      .Cfg(Cfg)
  ) u_arb_counters (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ev_i   (dis_ev_i),
      .addr_i (addr),
      .read_i (read_en),
      .hit_o  (arb_ctr_hit),
      .rdata_o(arb_ctr_rdata)
  );

  always_comb begin
    arb_rdata = arb_ctr_rdata;
    if (sel_commit) begin
      arb_rdata[CommitRefused] = commit_refused_q;
    end
    if (sel_load_row) begin
      arb_rdata[7:0] = load_row_i;
    end
    if (sel_arb_lead) begin
      arb_rdata[LeadBits-1:0] = shadow_q.arb_lead;
    end
    if (sel_arb_max_lat) begin
      arb_rdata[MaxLatBits-1:0] = shadow_q.arb_max_lat;
    end
    if (sel_arb_spacing) begin
      arb_rdata[SpacingBits-1:0] = shadow_q.arb_spacing;
    end
    if (sel_arb_row_age) begin
      arb_rdata[RowAgeBits-1:0] = shadow_q.arb_row_age;
    end
    if (sel_load_thresh) begin
      arb_rdata[ThreshBits-1:0]           = shadow_q.load_on;
      arb_rdata[LoadOffShift+:ThreshBits] = shadow_q.load_off;
    end
  end

  // ==========================================================================
  // Power registers and counters
  // ==========================================================================

  mqv_regs_pwr #(
      .Cfg(Cfg)
  ) u_pwr (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .addr_i  (addr),
      .wdata_i (wdata),
      .write_i (write_en),
      .read_i  (read_en),
      .apply_i (commit_apply && !commit_refused),
      .cfg_o   (pwr_cfg_o),
      .hold_o  (pwr_hold_o),
      .status_i(pwr_status_i),
      .ev_i    (pwr_ev_i),
      .hit_o   (pwr_hit),
      .rdata_o (pwr_rdata)
  );

  // ==========================================================================
  // Credit registers
  // ==========================================================================

  mqv_regs_crd #(
      .Cfg(Cfg)
  ) u_crd (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .addr_i  (addr),
      .wdata_i (wdata),
      .write_i (write_en),
      .apply_i (commit_apply && !commit_refused),
      .cfg_o   (crd_cfg_o),
      .refuse_o(crd_refuse),
      .free_i  (crd_free_i),
      .hit_o   (crd_hit),
      .rdata_o (crd_rdata)
  );

  // ==========================================================================
  // Read data and response
  // ==========================================================================

  logic [DataBits-1:0] reg_rdata;

  always_comb begin
    reg_rdata = '0;
    if (sel_id) begin
      reg_rdata = IdValue;
    end
    if (sel_status) begin
      reg_rdata[StatusSynced]                   = synced_i;
      reg_rdata[StatusArbiter]                  = arbiter_en_i;
      reg_rdata[StatusCoreId+:$bits(core_id_t)] = core_id_i;
      reg_rdata[StatusPending]                  = commit_pending_q;
    end
    if (sel_commit) begin
      reg_rdata[SlotBits-1:0]  = commit_slot_q;
      reg_rdata[CommitAtSlot]  = commit_at_slot_q;
      reg_rdata[CommitPending] = commit_pending_q;
    end
    if (sel_irq_status) begin
      reg_rdata[IrqBits-1:0] = irq_status_q;
    end
    if (sel_irq_enable) begin
      reg_rdata[IrqBits-1:0] = irq_enable_q;
    end
    if (sel_clk_hold) begin
      reg_rdata[ClkHoldBits-1:0] = clk_hold_q;
    end
    if (sel_voq_thresh) begin
      reg_rdata[ThreshBits-1:0] = shadow_q.voq_thresh[class_index];
    end
    if (sel_shared_thresh) begin
      reg_rdata[ThreshBits-1:0] = shadow_q.shared_thresh[class_index];
    end
    if (sel_drr_quantum) begin
      reg_rdata[QuantumBits-1:0] = shadow_q.drr_quantum[port_index];
    end
    if (sel_loss_timeout) begin
      reg_rdata[LossBits-1:0] = shadow_q.loss_timeout;
    end
    if (sel_reasm_timeout) begin
      reg_rdata[ReasmBits-1:0] = shadow_q.reasm_timeout;
    end
    if (sel_link_err) begin
      reg_rdata[LinkErrDownCrc+:LinkErrBits] = shadow_q.down_crc;
      reg_rdata[LinkErrUpGood+:LinkErrBits]  = shadow_q.up_good;
    end
    if (sel_tx_enable) begin
      reg_rdata[TxEnableBits-1:0] = shadow_q.tx_enable;
    end
  end

  always_comb begin
    apb_rsp_o         = '0;
    apb_rsp_o.pready  = run_q;
    apb_rsp_o.pslverr = access && !(reg_hit || ctr_hit || arb_hit || pwr_hit || crd_hit);
    apb_rsp_o.prdata  = read_en ? (reg_rdata | ctr_rdata | arb_rdata | pwr_rdata | crd_rdata) : '0;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_decode_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {
        sel_id,
        sel_status,
        sel_commit,
        sel_irq_status,
        sel_irq_enable,
        sel_clk_hold,
        sel_voq_thresh,
        sel_shared_thresh,
        sel_drr_quantum,
        sel_loss_timeout,
        sel_reasm_timeout,
        sel_link_err,
        sel_tx_enable,
        ctr_hit
      }
  ));

  a_arb_decode_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {
        sel_load_row,
        sel_arb_lead,
        sel_arb_max_lat,
        sel_arb_spacing,
        sel_arb_row_age,
        sel_load_thresh,
        arb_ctr_hit,
        reg_hit || ctr_hit
      }
  ));

  a_blocks_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {reg_hit || ctr_hit, arb_hit, pwr_hit, crd_hit}
  ));

  a_refused_keeps_cfg :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_apply && commit_refused |=> $stable(
      active_q
  ));

  a_irq_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_set != '0 |=> (irq_status_q & $past(
      irq_set
  )) == $past(
      irq_set
  ));

  a_cfg_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      commit_apply
  ) |-> $stable(
      active_q
  ));

  a_ready_after_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_rsp_o.pready == $past(rst_ni));
`endif

endmodule
