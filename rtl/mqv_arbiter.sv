// ============================================================================
// mqv_arbiter.sv : central arbiter engine and decision follower
// ============================================================================

module mqv_arbiter
  import mqv_pkg::*;
#(
    parameter mqv_cfg_t Cfg = MqvDefaultCfg,
    parameter int unsigned HeldBits = 7
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           clk_hold_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the arbiter fields of the configuration are read
    input  mqv_rt_cfg_t                                    cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  core_id_t                                       core_id_i,
    input  logic                                           arbiter_en_i,
    input  logic                                           synced_i,
    input  slot_t                                          slot_i,
    input  logic          [             1:0]               phase_i,
    input  logic          [Cfg.NumLinks-1:0]               rx_hdr_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only src, row and the decision fields of a header are read
    input  mqv_hdr_t      [Cfg.NumLinks-1:0]               rx_hdr_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic          [Cfg.NumLinks-1:0]               rx_up_i,
    input  logic          [Cfg.NumCores-1:0]               row_i,
    input  logic          [Cfg.NumCores-1:0]               peer_restart_i,
    input  logic                                           tx_restart_busy_i,
    input  logic          [Cfg.NumLinks-1:0]               tx_awake_i,
    output mqv_dec_view_t                                  dec_view_o,
    output mqv_hdr_dec_t                                   hdr_dec_o,
    output logic          [Cfg.NumCores-1:0][HeldBits-1:0] held_o,
    output logic                                           dis_slot_o,
    output logic                                           dis_late_o,
    output logic                                           order_o,
    output logic                                           pick_hold_o,
    output logic                                           full_shift_o
);

  localparam int unsigned NumLinks = Cfg.NumLinks;
  localparam int unsigned HdrLagCycles = 3;

  // ==========================================================================
  // Header arrival slot
  // ==========================================================================

  // The link forwards a header three cycles after the cell's last beat, so a
  // header seen in phase 3 arrived in this slot and one seen in phases 0 to 2
  // arrived in the slot before. Headers whose last beat came before the sync
  // pulse are dropped, which needs three synchronised cycles.
  logic         [         1:0]      synced_run_q;
  logic                             hdr_ok;
  target_t                          arrival;
  logic         [NumLinks-1:0]      hdr_valid;
  mqv_hdr_dec_t [NumLinks-1:0]      hdr_dec;
  core_id_t     [NumLinks-1:0]      hdr_src;
  logic         [NumLinks-1:0][7:0] hdr_row;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      synced_run_q <= '0;
    end else if (!synced_i) begin
      synced_run_q <= '0;
    end else if (synced_run_q != 2'(HdrLagCycles - 1)) begin
      synced_run_q <= synced_run_q + 2'd1;
    end
  end

  assign hdr_ok  = synced_i && (synced_run_q == 2'(HdrLagCycles - 1));
  assign arrival = slot_i[TargetBits-1:0] - target_t'(phase_i != 2'd3);

  always_comb begin
    for (int r = 0; r < NumLinks; r++) begin
      hdr_valid[r] = rx_hdr_valid_i[r] && hdr_ok;
      hdr_dec[r]   = {rx_hdr_i[r].dec_entry, rx_hdr_i[r].dec_target, rx_hdr_i[r].dec_arbiter};
      hdr_src[r]   = rx_hdr_i[r].src;
      hdr_row[r]   = rx_hdr_i[r].row;
    end
  end

  // ==========================================================================
  // Engine clock gate
  // ==========================================================================

  // The engine runs every cycle while strapped, and for SettleSlots after
  // reset, a fall of arbiter_en_i or a lead change, which outlasts the
  // longest quiet period. Otherwise it gets only the snapshot and slot end
  // edges (phases 1 and 3), which keep the target, header target and lead
  // history current. A rising strap then meets the state of an ungated
  // engine except for the link rows, which the quiet period refreshes
  // before any use.
  localparam int unsigned SettleSlots = 80;
  localparam int unsigned SettleBits = $clog2(SettleSlots + 1);

  logic [SettleBits-1:0] settle_q;
  logic [           6:0] lead_seen_q;
  logic                  lead_moved;
  logic                  engine_gate_en;
  logic                  engine_clk;

  assign lead_moved = (cfg_i.arb_lead != lead_seen_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q    <= SettleBits'(SettleSlots);
      lead_seen_q <= MqvRtCfgReset.arb_lead;
    end else begin
      lead_seen_q <= cfg_i.arb_lead;
      if (arbiter_en_i || lead_moved) begin
        settle_q <= SettleBits'(SettleSlots);
      end else if (synced_i && phase_i == 2'd3 && settle_q != '0) begin
        settle_q <= settle_q - SettleBits'(1);
      end
    end
  end

  // settle_q is reset to SettleSlots, so it also holds the gate open through
  // reset without the reset net reaching the gate enable
  assign engine_gate_en = clk_hold_i || arbiter_en_i || lead_moved || (settle_q != '0) ||
      phase_i[0];

  mqv_clock_gate u_engine_gate (
      .clk_i    (clk_i),
      .en_i     (engine_gate_en),
      .test_en_i(1'b0),
      .clk_o    (engine_clk)
  );

  // ==========================================================================
  // Peer restarts
  // ==========================================================================

  // The row of peer x sits on link (i - x) mod 8. A pulse is held for one
  // more cycle because the gated engine clocks only in phases 1 and 3.
  logic [NumLinks-1:0] row_clear;
  logic [NumLinks-1:0] row_clear_q;
  logic [NumLinks-1:0] row_clear_any;

  always_comb begin
    for (int r = 0; r < NumLinks; r++) begin
      row_clear[r] = peer_restart_i[core_id_t'(core_id_i-core_id_t'(r))];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_clear_q <= '0;
    end else begin
      row_clear_q <= row_clear;
    end
  end

  assign row_clear_any = row_clear | row_clear_q;

  // ==========================================================================
  // Engine and follower
  // ==========================================================================

  logic                 own_valid;
  target_t              own_target;
  mqv_dec_entry_t       own_entry;
  target_t              next_target;
  target_t              hdr_target;
  mqv_dec_entry_t [3:0] hdr_entry;
  logic                 copy_dis;

  mqv_arb_engine #(
      .Cfg(Cfg)
  ) u_engine (
      .clk_i        (engine_clk),
      .rst_ni       (rst_ni),
      .core_id_i    (core_id_i),
      .arbiter_en_i (arbiter_en_i),
      .synced_i     (synced_i),
      .slot_i       (slot_i),
      .phase_i      (phase_i),
      .lead_i       (cfg_i.arb_lead),
      .spacing_i    (cfg_i.arb_spacing),
      .row_age_i    (cfg_i.arb_row_age),
      .hdr_valid_i  (hdr_valid),
      .hdr_src_i    (hdr_src),
      .hdr_row_i    (hdr_row),
      .rx_up_i      (rx_up_i),
      .row_i        (row_i),
      .tx_enable_i  (cfg_i.tx_enable),
      .tx_awake_i   (tx_awake_i),
      .tx_restart_i (tx_restart_busy_i),
      .row_clear_i  (row_clear_any),
      .copy_dis_i   (copy_dis),
      .own_valid_o  (own_valid),
      .own_target_o (own_target),
      .own_entry_o  (own_entry),
      .next_target_o(next_target),
      .hdr_target_o (hdr_target),
      .order_o      (order_o),
      .full_o       (full_shift_o)
  );

  mqv_arb_follower #(
      .Cfg     (Cfg),
      .HeldBits(HeldBits)
  ) u_follower (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .core_id_i   (core_id_i),
      .synced_i    (synced_i),
      .slot_i      (slot_i[TargetBits-1:0]),
      .phase_i     (phase_i),
      .hdr_valid_i (hdr_valid),
      .hdr_dec_i   (hdr_dec),
      .arrival_i   (arrival),
      .own_valid_i (own_valid),
      .own_target_i(own_target),
      .own_entry_i (own_entry),
      .hdr_target_i(next_target),
      .hdr_entry_o (hdr_entry),
      .view_o      (dec_view_o),
      .held_o      (held_o),
      .dis_slot_o  (dis_slot_o),
      .dis_late_o  (dis_late_o),
      .copy_dis_o  (copy_dis)
  );

  // ==========================================================================
  // Restart hold
  // ==========================================================================

  // A core that hears a peer before its first sync pulse has restarted in a
  // running chassis, and its table lacks the discharges announced earlier.
  // Those targets lie less than WindowSlots slots past the pulse, so no static
  // pick departs before then and the links send IDLE cells in those slots.
  // Headers still in the pipeline at the pulse count as heard before it.
  localparam int unsigned WindowSlots = 64;
  localparam int unsigned HoldSlots = WindowSlots - Cfg.PickLeadSlots;
  localparam int unsigned SinceBits = $clog2(WindowSlots + 1);

  logic                 rejoin_q;
  logic                 rejoin;
  logic [SinceBits-1:0] since_q;

  assign rejoin = rejoin_q || ((|rx_hdr_valid_i) && !hdr_ok);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rejoin_q <= 1'b0;
      since_q  <= '0;
    end else begin
      rejoin_q <= rejoin;
      if (synced_i && phase_i == 2'd3 && since_q != SinceBits'(WindowSlots)) begin
        since_q <= since_q + SinceBits'(1);
      end
    end
  end

  assign pick_hold_o = rejoin && synced_i && (since_q < SinceBits'(HoldSlots));

  // ==========================================================================
  // Arbiter flag
  // ==========================================================================

  // The flag of the cells sent in slot d is the strap of phase 0 of slot
  // d - 2, which the engine also reads for the orders of that slot, so the
  // first copy of every order carries it however the strap moves later.
  logic flag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_q <= 1'b0;
    end else if (!synced_i || phase_i == 2'd0) begin
      flag_q <= arbiter_en_i;
    end
  end

  always_comb begin
    hdr_dec_o = '0;
    if (flag_q) begin
      hdr_dec_o.arbiter = 1'b1;
      hdr_dec_o.target  = hdr_target;
      hdr_dec_o.entry   = hdr_entry;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_hdr_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $bits(
      mqv_hdr_dec_t
  ) == 24 && hdr_dec[0] == rx_hdr_i[0][95:72]);

  a_no_rejoin_late :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(rejoin_q) |-> since_q == '0);

  // The first copy of an order leaves with the flag latched at the next edge
  a_order_flagged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_o |-> flag_q && phase_i == 2'd3);
`endif

endmodule
