// ============================================================================
// mqv_link.sv : fabric link layer, eight TX and RX links
// ============================================================================

// Only the link fields of the configuration and the depart view are read
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-port"
// verilog_format: on

module mqv_link
  import mqv_pkg::*;
#(
    parameter mqv_pkg::mqv_cfg_t Cfg = mqv_pkg::MqvDefaultCfg
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // Only the link fields of the configuration are read
    input  mqv_rt_cfg_t                        cfg_i,
    input  mqv_pwr_cfg_t                       pwr_cfg_i,
    input  logic            [Cfg.NumLinks-1:0] tx_hold_i,
    input  logic            [Cfg.NumLinks-1:0] rx_hold_i,
    input  logic            [    LoadBits-1:0] load_i,
    input  core_id_t                           core_id_i,
    input  logic                               synced_i,
    input  slot_t                              slot_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic            [             1:0] phase_i,
    input  logic            [Cfg.NumCores-1:0] row_i,
    input  logic            [Cfg.NumLinks-1:0] tx_restart_i,
    input  logic            [Cfg.NumCores-1:0] peer_restart_i,
    input  logic            [Cfg.NumCores-1:0] peer_quiet_i,
    input  mqv_hdr_dec_t                       hdr_dec_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the depart and stage views are read here
    input  mqv_dec_view_t                      dec_view_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic            [Cfg.NumLinks-1:0] tx_pick_i,
    input  logic            [Cfg.NumCores-1:0] ctrl_wake_i,
    input  logic                               full_shift_i,
    output logic            [Cfg.NumLinks-1:0] tx_awake_o,
    input  logic            [Cfg.NumLinks-1:0] tx_valid_i,
    output logic            [Cfg.NumLinks-1:0] tx_ready_o,
    input  mqv_tx_cell_t    [Cfg.NumLinks-1:0] tx_i,
    input  logic            [Cfg.NumLinks-1:0] tx_static_due_i,
    output logic            [Cfg.NumLinks-1:0] tx_static_depart_o,
    output logic            [Cfg.NumLinks-1:0] tx_dis_depart_o,
    output beat_t           [Cfg.NumLinks-1:0] lnk_tx_data_o,
    output logic            [Cfg.NumLinks-1:0] lnk_tx_sof_o,
    output logic            [Cfg.NumLinks-1:0] lnk_tx_valid_o,
    output logic            [Cfg.NumLinks-1:0] lnk_tx_sleep_o,
    input  beat_t           [Cfg.NumLinks-1:0] lnk_rx_data_i,
    input  logic            [Cfg.NumLinks-1:0] lnk_rx_sof_i,
    input  logic            [Cfg.NumLinks-1:0] lnk_rx_valid_i,
    input  logic            [Cfg.NumLinks-1:0] lnk_rx_up_i,
    output logic            [Cfg.NumLinks-1:0] rx_valid_o,
    output mqv_rx_cell_t    [Cfg.NumLinks-1:0] rx_o,
    output logic            [Cfg.NumLinks-1:0] rx_hdr_valid_o,
    output mqv_hdr_t        [Cfg.NumLinks-1:0] rx_hdr_o,
    output logic            [Cfg.NumLinks-1:0] rx_up_o,
    output logic            [Cfg.NumLinks-1:0] restart_rx_o,
    output logic            [Cfg.NumLinks-1:0] rx_up_rise_o,
    output mqv_link_ev_t                       ev_o,
    output logic            [Cfg.NumLinks-1:0] idle_fill_o,
    input  mqv_credit_msg_t [Cfg.NumCores-1:0] crd_req_i,
    input  mqv_credit_msg_t [Cfg.NumCores-1:0] crd_gnt_i,
    output logic            [Cfg.NumCores-1:0] crd_sent_o,
    output logic            [Cfg.NumLinks-1:0] sleep_slot_o,
    output logic            [Cfg.NumLinks-1:0] sleep_tx_o,
    output logic            [Cfg.NumLinks-1:0] ctrl_tx_o,
    output logic            [Cfg.NumLinks-1:0] sleep_rx_o
);

  localparam int unsigned NumLinks = Cfg.NumLinks;
  localparam int unsigned NumCores = Cfg.NumCores;

  logic         [NumLinks-1:0] link_sent;

  logic         [NumLinks-1:0] stamp;
  mqv_voq_t     [NumLinks-1:0] stamp_voq;
  pair_seq_t    [NumLinks-1:0] pair_seq;
  flow_seq_t    [NumLinks-1:0] flow_seq;
  mqv_voq_t     [NumLinks-1:0] report_voq;
  pair_seq_t    [NumLinks-1:0] report_pair;
  stamp_count_t [NumLinks-1:0] report_count;
  mqv_hdr_t                    slot_hdr;
  target_t                     depart_slot;

  // A link takes at phase 0 the cell for the next slot
  assign depart_slot = slot_i[TargetBits-1:0] + target_t'(1);

  // ==========================================================================
  // Core number strap
  // ==========================================================================

  // Run flag, set at the first edge after the release
  logic     run_q;
  core_id_t core_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // The strap copy loads on every edge until the run flag is set and holds
  // after, so no path runs from core_id_i to an output. It has no reset value
  // because the reset synchroniser holds rst_ni low for two edges after the
  // release, which load it, and the run flag keeps rst_ni off its data pin.
  always_ff @(posedge clk_i) begin
    if (!run_q) begin
      core_id_q <= core_id_i;
    end
  end

  // ==========================================================================
  // Piggyback fields of the slot
  // ==========================================================================

  // The TX links latch these at phase 0 of the slot before they send
  always_comb begin
    slot_hdr             = '0;
    slot_hdr.row         = row_i;
    slot_hdr.dec_entry   = hdr_dec_i.entry;
    slot_hdr.dec_target  = hdr_dec_i.target;
    slot_hdr.dec_arbiter = hdr_dec_i.arbiter;
  end

  // ==========================================================================
  // Link enables
  // ==========================================================================

  // The arbiter core keeps a link sending for three slots after TX_ENABLE
  // drops it, so that the copies of the decisions ordered before the commit
  // still reach the fabric element and the core behind that link.
  localparam int unsigned CopySlots = 3;

  logic [NumLinks-1:0][CopySlots-1:0] enable_hist_q;
  logic [NumLinks-1:0]                tx_enable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_hist_q <= '0;
    end else if (synced_i && phase_i == 2'd0) begin
      for (int l = 0; l < NumLinks; l++) begin
        enable_hist_q[l] <= {enable_hist_q[l][CopySlots-2:0], cfg_i.tx_enable[l]};
      end
    end
  end

  always_comb begin
    for (int l = 0; l < NumLinks; l++) begin
      tx_enable[l] = cfg_i.tx_enable[l] || (hdr_dec_i.arbiter && (|enable_hist_q[l]));
    end
  end

  // ==========================================================================
  // Sleep causes
  // ==========================================================================

  logic                    slot_edge;
  logic                    load_low;
  logic                    window_dis;
  logic                    arb_keep;
  logic                    sleep_ok;
  core_id_t                arb_core_q;
  logic                    arb_known_q;
  link_id_t                arb_link;
  logic     [NumCores-1:0] row_q;
  logic                    row_hold;
  logic                    row_moved;
  logic     [NumLinks-1:0] tx_msg;
  logic     [NumLinks-1:0] restart_wake_q;
  logic     [NumLinks-1:0] tx_allowed;
  logic     [NumLinks-1:0] tx_wake;
  logic     [NumLinks-1:0] tx_quiet;
  logic     [NumLinks-1:0] tx_sleep;
  logic     [NumLinks-1:0] tx_sleep_cell;
  logic     [NumLinks-1:0] tx_data;
  logic     [NumLinks-1:0] tx_owed;
  logic     [NumLinks-1:0] rx_good;
  logic     [NumLinks-1:0] rx_sleep_cell;
  logic     [NumLinks-1:0] rx_asleep;
  logic     [NumLinks-1:0] rx_silent_down;

  assign slot_edge = synced_i && (phase_i == 2'd0);
  assign load_low  = (load_i < pwr_cfg_i.sleep_level);

  // The arbiter core keeps every link awake while a shift is full or a
  // discharge is in its window
  always_comb begin
    window_dis = 1'b0;
    for (int e = 0; e < 4; e++) begin
      window_dis |= hdr_dec_i.entry[e].discharge;
    end
  end

  assign arb_keep = hdr_dec_i.arbiter && (full_shift_i || window_dis);
  assign sleep_ok = load_low && !arb_keep;

  // The arbiter core is the src of the newest flagged cell on the static
  // path, and the link toward it carries the row
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arb_core_q  <= '0;
      arb_known_q <= 1'b0;
    end else begin
      for (int r = 0; r < NumLinks; r++) begin
        if (rx_hdr_valid_o[r] && rx_o[r].hdr.dec_arbiter &&
            rx_o[r].hdr.src == core_id_t'(core_id_q - core_id_t'(r))) begin
          arb_core_q  <= rx_o[r].hdr.src;
          arb_known_q <= 1'b1;
        end
      end
    end
  end

  assign arb_link  = link_id_t'(arb_core_q - core_id_q);
  // A row that is not zero holds the link awake, and a change is a message
  assign row_hold  = arb_known_q && !hdr_dec_i.arbiter && (row_i != '0);
  assign row_moved = arb_known_q && !hdr_dec_i.arbiter && (row_i != row_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q <= '0;
    end else if (slot_edge) begin
      row_q <= row_i;
    end
  end

  // A restart pulse is held to the next slot edge, where the link reads it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_wake_q <= '0;
    end else begin
      for (int l = 0; l < NumLinks; l++) begin
        if (peer_restart_i[core_id_t'(core_id_q+core_id_t'(l))]) begin
          restart_wake_q[l] <= 1'b1;
        end else if (slot_edge) begin
          restart_wake_q[l] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int l = 0; l < NumLinks; l++) begin
      core_id_t dst;
      dst = core_id_t'(core_id_q + core_id_t'(l));
      tx_allowed[l] = sleep_ok && !tx_owed[l] && !dec_view_i.depart.discharge;
      tx_wake[l] = peer_restart_i[dst] || restart_wake_q[l] || (row_hold && link_id_t'(l) == arb_link);
      tx_msg[l] = ctrl_wake_i[dst] || (row_moved && link_id_t'(l) == arb_link);
    end
  end

  // ==========================================================================
  // Pair sequencer
  // ==========================================================================

  // Cells toward a quiet peer are dropped at the link and take no number
  always_comb begin
    for (int unsigned l = 0; l < NumLinks; l++) begin
      stamp[l] = tx_valid_i[l] && tx_ready_o[l] && !peer_restart_i[tx_i[l].voq.om] &&
          !peer_quiet_i[tx_i[l].voq.om];
      stamp_voq[l] = tx_i[l].voq;
    end
  end

  mqv_pair_seq #(
      .Cfg(Cfg)
  ) u_pair_seq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .restart_i     (peer_restart_i),
      .stamp_i       (stamp),
      .voq_i         (stamp_voq),
      .pair_seq_o    (pair_seq),
      .flow_seq_o    (flow_seq),
      .report_voq_i  (report_voq),
      .report_pair_o (report_pair),
      .report_count_o(report_count)
  );

  // ==========================================================================
  // Links
  // ==========================================================================

  for (genvar l = 0; l < NumLinks; l++) begin : g_link
    mqv_link_tx #(
        .Cfg(Cfg)
    ) u_tx (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .clk_hold_i     (tx_hold_i[l]),
        .core_id_i      (core_id_q),
        .link_i         (link_id_t'(l)),
        .enable_i       (tx_enable[l]),
        .restart_i      (tx_restart_i[l]),
        .quiet_i        (tx_quiet[l]),
        .sleep_i        (tx_sleep[l]),
        .sleep_cell_i   (tx_sleep_cell[l]),
        .peer_restart_i (peer_restart_i),
        .peer_quiet_i   (peer_quiet_i),
        .synced_i       (synced_i),
        .phase_i        (phase_i),
        .dis_slot_i     (dec_view_i.depart.discharge),
        .dis_shift_i    (dec_view_i.depart.shift),
        .depart_slot_i  (depart_slot),
        .slot_hdr_i     (slot_hdr),
        .crd_req_i      (crd_req_i),
        .crd_gnt_i      (crd_gnt_i),
        .crd_sent_o     (link_sent[l]),
        .tx_valid_i     (tx_valid_i[l]),
        .tx_ready_o     (tx_ready_o[l]),
        .tx_i           (tx_i[l]),
        .pair_seq_i     (pair_seq[l]),
        .flow_seq_i     (flow_seq[l]),
        .report_voq_o   (report_voq[l]),
        .report_pair_i  (report_pair[l]),
        .report_count_i (report_count[l]),
        .static_due_i   (tx_static_due_i[l]),
        .static_depart_o(tx_static_depart_o[l]),
        .dis_depart_o   (tx_dis_depart_o[l]),
        .lnk_data_o     (lnk_tx_data_o[l]),
        .lnk_sof_o      (lnk_tx_sof_o[l]),
        .lnk_valid_o    (lnk_tx_valid_o[l]),
        .lnk_sleep_o    (lnk_tx_sleep_o[l]),
        .awake_o        (tx_awake_o[l]),
        .data_o         (tx_data[l]),
        .owed_o         (tx_owed[l]),
        .cells_tx_o     (ev_o.cells_tx[l]),
        .idle_tx_o      (ev_o.idle_tx[l]),
        .idle_fill_o    (idle_fill_o[l]),
        .stage_drop_o   (ev_o.stage_drop[l])
    );

    mqv_link_rx #(
        .Cfg(Cfg)
    ) u_rx (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .clk_hold_i    (rx_hold_i[l]),
        .core_id_i     (core_id_q),
        .link_i        (link_id_t'(l)),
        .down_crc_i    (cfg_i.down_crc),
        .up_good_i     (cfg_i.up_good),
        .lnk_data_i    (lnk_rx_data_i[l]),
        .lnk_sof_i     (lnk_rx_sof_i[l]),
        .lnk_valid_i   (lnk_rx_valid_i[l]),
        .lnk_up_i      (lnk_rx_up_i[l]),
        .asleep_i      (rx_asleep[l]),
        .silent_down_i (rx_silent_down[l]),
        .rx_valid_o    (rx_valid_o[l]),
        .rx_o          (rx_o[l]),
        .rx_hdr_valid_o(rx_hdr_valid_o[l]),
        .up_o          (rx_up_o[l]),
        .cells_rx_o    (ev_o.cells_rx[l]),
        .idle_rx_o     (ev_o.idle_rx[l]),
        .crc_err_o     (ev_o.crc_err[l]),
        .misroute_o    (ev_o.misroute[l]),
        .down_o        (ev_o.down[l]),
        .restart_o     (restart_rx_o[l]),
        .up_rise_o     (rx_up_rise_o[l]),
        .good_o        (rx_good[l]),
        .sleep_rx_o    (rx_sleep_cell[l])
    );

    mqv_link_pm u_pm (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .cfg_i          (pwr_cfg_i),
        .slot_edge_i    (slot_edge),
        .active_i       (tx_enable[l]),
        .restart_i      (tx_restart_i[l]),
        .peer_quiet_i   (peer_quiet_i[core_id_t'(core_id_q+core_id_t'(l))]),
        .allowed_i      (tx_allowed[l]),
        .hold_i         (tx_hold_i[l]),
        .pick_i         (tx_pick_i[l]),
        .stage_i        (dec_view_i.stage.discharge),
        .wake_i         (tx_wake[l]),
        .msg_i          (tx_msg[l]),
        .sent_data_i    (tx_data[l]),
        .quiet_o        (tx_quiet[l]),
        .sleep_cell_o   (tx_sleep_cell[l]),
        .tx_sleep_o     (tx_sleep[l]),
        .sleep_slot_o   (sleep_slot_o[l]),
        .sleep_tx_o     (sleep_tx_o[l]),
        .ctrl_tx_o      (ctrl_tx_o[l]),
        .rx_hdr_valid_i (rx_good[l]),
        .rx_sleep_cell_i(rx_sleep_cell[l]),
        .rx_asleep_o    (rx_asleep[l]),
        .rx_down_o      (rx_silent_down[l]),
        .sleep_rx_o     (sleep_rx_o[l])
    );

    assign rx_hdr_o[l] = rx_o[l].hdr;
  end

  // Core j is reached on static link (j - i) mod 8
  always_comb begin
    for (int unsigned j = 0; j < Cfg.NumCores; j++) begin
      crd_sent_o[j] = link_sent[link_id_t'(core_id_t'(j)-core_id_q)];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (NumLinks == 8 && Cfg.NumCores == 8)
    else $fatal(1, "the link event struct and header are sized for eight links");
  end

  a_rx_hdr_with_cell :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rx_valid_o & ~rx_hdr_valid_o) == '0);

  // Only the core that sends decision copies holds a cleared link
  a_enable_follows_cfg :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !hdr_dec_i.arbiter |-> tx_enable == cfg_i.tx_enable);

  a_strap_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_id_q == core_id_i);

  a_tx_silent_unsynced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !synced_i |-> lnk_tx_valid_o == '0);
`endif

endmodule

// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
