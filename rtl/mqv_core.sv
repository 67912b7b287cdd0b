// ============================================================================
// mqv_core.sv : fabric adapter core top level
// ============================================================================

module mqv_core
  import mqv_pkg::*;
#(
    parameter mqv_cfg_t Cfg        = MqvDefaultCfg,
    parameter type      axis_req_t = mqv_axis_req_t,
    parameter type      axis_rsp_t = mqv_axis_rsp_t,
    parameter type      apb_req_t  = mqv_apb_req_t,
    parameter type      apb_rsp_t  = mqv_apb_rsp_t
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  core_id_t                            core_id_i,
    input  logic                                arbiter_en_i,
    input  logic                                slot_sync_i,
    // Host channels
    input  axis_req_t [Cfg.NumPorts-1:0]        axis_in_req_i,
    output axis_rsp_t [Cfg.NumPorts-1:0]        axis_in_rsp_o,
    output axis_req_t [Cfg.NumPorts-1:0]        axis_out_req_o,
    input  axis_rsp_t [Cfg.NumPorts-1:0]        axis_out_rsp_i,
    // Fabric links
    output logic      [Cfg.NumLinks-1:0][511:0] lnk_tx_data_o,
    output logic      [Cfg.NumLinks-1:0]        lnk_tx_sof_o,
    output logic      [Cfg.NumLinks-1:0]        lnk_tx_valid_o,
    output logic      [Cfg.NumLinks-1:0]        lnk_tx_sleep_o,
    input  logic      [Cfg.NumLinks-1:0][511:0] lnk_rx_data_i,
    input  logic      [Cfg.NumLinks-1:0]        lnk_rx_sof_i,
    input  logic      [Cfg.NumLinks-1:0]        lnk_rx_valid_i,
    input  logic      [Cfg.NumLinks-1:0]        lnk_rx_up_i,
    // Registers
    input  apb_req_t                            apb_req_i,
    output apb_rsp_t                            apb_rsp_o,
    output logic                                irq_o
);

  localparam int unsigned NumPorts = Cfg.NumPorts;
  localparam int unsigned NumLinks = Cfg.NumLinks;
  localparam int unsigned NumCores = Cfg.NumCores;
  localparam int unsigned CountBits = $clog2(Cfg.IbufCells + 1);
  localparam int unsigned HeldBits = 7;
  localparam int unsigned LostBits = $clog2(Cfg.WindowCells) + 1;
  localparam int unsigned CellCountBits = $clog2(Cfg.EbufCells + 1);
  localparam int unsigned FreeBits = 13;
  localparam int unsigned QueuedBits = $clog2(NumCores * 8 + 1);

  // Power configuration and status
  mqv_pwr_cfg_t          pwr_cfg;
  mqv_clk_hold_t         pwr_hold;
  mqv_pwr_status_t       pwr_status;
  mqv_pwr_ev_t           pwr_ev;
  logic            [7:0] pwr_ev_restart;
  logic            [7:0] pwr_ev_restart_rx;

  // ==========================================================================
  // Reset and slot timing
  // ==========================================================================

  logic                  rst_n;
  logic                  synced;
  slot_t                 slot;
  logic            [1:0] phase;
  logic                  slot_start;
  logic                  sync_err;

  mqv_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  mqv_slot_timer u_slot_timer (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .sync_i      (slot_sync_i),
      .synced_o    (synced),
      .slot_o      (slot),
      .phase_o     (phase),
      .slot_start_o(slot_start),
      .sync_err_o  (sync_err)
  );

  // The links see the cycle of the first sync pulse as phase 0 of slot 0. The
  // slot timer is synced only from the next cycle, and the cell of slot 1 is
  // taken in that pulse cycle.
  logic        sync_first;
  logic        link_synced;
  slot_t       link_slot;
  logic  [1:0] link_phase;

  assign sync_first  = slot_sync_i && !synced;
  assign link_synced = synced || sync_first;
  assign link_slot   = sync_first ? '0 : slot;
  assign link_phase  = sync_first ? 2'd0 : phase;

  // ==========================================================================
  // Registers
  // ==========================================================================

  mqv_rt_cfg_t                                        rt_cfg;
  mqv_ing_ev_t                                        ing_ev;
  mqv_link_ev_t                                       link_ev;
  mqv_reseq_ev_t                                      reseq_ev;
  mqv_ebm_ev_t                                        ebm_ev;
  mqv_dis_ev_t                                        dis_ev;
  logic            [              7:0]                clk_hold;
  logic            [              7:0]                load_row;
  logic            [     NumLinks-1:0]                link_sleep_slot;
  logic            [     NumLinks-1:0]                link_sleep_tx;
  logic            [     NumLinks-1:0]                link_ctrl_tx;
  logic            [     NumLinks-1:0]                link_sleep_rx;

  // Credits
  mqv_credit_cfg_t                                    crd_cfg;
  mqv_credit_ev_t                                     crd_ev;
  mqv_ecs_ev_t                                        ecs_ev;
  logic            [     FreeBits-1:0]                crd_free;
  mqv_credit_msg_t [     NumCores-1:0]                crd_req;
  mqv_credit_msg_t [     NumCores-1:0]                crd_gnt;
  logic            [     NumCores-1:0]                crd_sent;
  mqv_credit_msg_t                                    crd_int_gnt;
  mqv_credit_msg_t                                    crd_int_req;
  logic            [      NumVoqs-1:0][CountBits-1:0] crd_balance;
  mqv_grant_t      [     NumPorts-1:0][          1:0] ecs_grant;
  logic            [     NumCores-1:0]                crd_wake;
  logic            [     NumCores-1:0]                ecs_wake;
  logic            [CellCountBits-1:0]                ecs_free;

  mqv_regs #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .core_id_i   (core_id_i),
      .arbiter_en_i(arbiter_en_i),
      .synced_i    (synced),
      .slot_i      (slot),
      .slot_start_i(slot_start),
      .apb_req_i   (apb_req_i),
      .apb_rsp_o   (apb_rsp_o),
      .cfg_o       (rt_cfg),
      .sync_err_i  (sync_err),
      .ing_ev_i    (ing_ev),
      .link_ev_i   (link_ev),
      .reseq_ev_i  (reseq_ev),
      .ebm_ev_i    (ebm_ev),
      .dis_ev_i    (dis_ev),
      .load_row_i  (load_row),
      .clk_hold_o  (clk_hold),
      .irq_o       (irq_o),
      .pwr_cfg_o   (pwr_cfg),
      .pwr_hold_o  (pwr_hold),
      .pwr_status_i(pwr_status),
      .pwr_ev_i    (pwr_ev),
      .crd_cfg_o   (crd_cfg),
      .crd_ev_i    (crd_ev),
      .ecs_ev_i    (ecs_ev),
      .crd_free_i  (crd_free)
  );

  // ==========================================================================
  // Ingress path
  // ==========================================================================

  logic          [     NumPorts-1:0]                cell_valid;
  logic          [     NumPorts-1:0]                cell_ready;
  mqv_icell_t    [     NumPorts-1:0]                icell;
  logic          [     NumPorts-1:0]                end_valid;
  logic          [     NumPorts-1:0]                end_ready;
  mqv_pkt_end_t  [     NumPorts-1:0]                pkt_end;
  logic          [              1:0]                enq_valid;
  mqv_enq_ev_t   [              1:0]                enq;
  logic          [     NumCores-1:0]                deq_valid;
  logic          [     NumCores-1:0]                deq_ready;
  mqv_deq_req_t  [     NumCores-1:0]                deq;
  logic          [   QueuedBits-1:0]                deq_queued;
  logic          [     NumCores-1:0]                deq_fire;
  logic          [     NumCores-1:0]                group_eligible;
  logic          [     NumLinks-1:0]                tx_valid;
  logic          [     NumLinks-1:0]                tx_ready;
  mqv_tx_cell_t  [     NumLinks-1:0]                tx_cell;
  logic          [     NumLinks-1:0]                tx_static_depart;
  logic          [     NumLinks-1:0]                tx_static_due;
  logic          [     NumLinks-1:0]                tx_dis_depart;
  logic          [Cfg.IbufBanks-1:0]                bank_en;
  logic                                             bank_wait;
  logic          [      NumVoqs-1:0][CountBits-1:0] voq_waiting;
  logic          [      NumVoqs-1:0][CountBits-1:0] voq_credit;
  logic          [    CountBits-1:0]                voq_credited;
  mqv_dec_view_t                                    dec_view;
  logic          [     NumCores-1:0][          3:0] stage_owed;
  logic                                             pick_hold;

  assign deq_fire = deq_valid & deq_ready;

  mqv_host_ingress #(
      .Cfg       (Cfg),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t)
  ) u_host_ingress (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .clk_hold_i  (pwr_hold.host),
      .cfg_i       (rt_cfg),
      .slot_i      (slot),
      .axis_req_i  (axis_in_req_i),
      .axis_rsp_o  (axis_in_rsp_o),
      .cell_valid_o(cell_valid),
      .cell_ready_i(cell_ready),
      .cell_o      (icell),
      .end_valid_o (end_valid),
      .end_ready_i (end_ready),
      .end_o       (pkt_end),
      .enq_valid_i (enq_valid),
      .enq_i       (enq),
      .deq_valid_i (deq_fire),
      .deq_i       (deq),
      .ev_o        (ing_ev)
  );

  mqv_ibm #(
      .Cfg(Cfg)
  ) u_ibm (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .cfg_i           (rt_cfg),
      .pwr_cfg_i       (pwr_cfg),
      .slot_start_i    (slot_start),
      .bank_hold_i     (pwr_hold.bank),
      .cell_valid_i    (cell_valid),
      .cell_ready_o    (cell_ready),
      .cell_i          (icell),
      .end_valid_i     (end_valid),
      .end_ready_o     (end_ready),
      .end_i           (pkt_end),
      .enq_valid_o     (enq_valid),
      .enq_o           (enq),
      .deq_valid_i     (deq_valid),
      .deq_ready_o     (deq_ready),
      .deq_i           (deq),
      .deq_queued_o    (deq_queued),
      .group_eligible_i(group_eligible),
      .credited_i      (voq_credited),
      .tx_valid_o      (tx_valid),
      .tx_ready_i      (tx_ready),
      .tx_o            (tx_cell),
      .bank_en_o       (bank_en),
      .load_o          (pwr_status.load),
      .bank_set_o      (pwr_status.bank_set),
      .bank_wait_o     (bank_wait)
  );

  logic [NumCores-1:0] peer_restart;
  logic [NumCores-1:0] peer_quiet;

  mqv_dispatch #(
      .Cfg(Cfg)
  ) u_dispatch (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .cfg_i             (rt_cfg),
      .core_id_i         (core_id_i),
      .synced_i          (synced),
      .slot_i            (slot),
      .slot_start_i      (slot_start),
      .enq_valid_i       (enq_valid),
      .enq_i             (enq),
      .deq_valid_o       (deq_valid),
      .deq_ready_i       (deq_ready),
      .deq_o             (deq),
      .deq_queued_i      (deq_queued),
      .tx_static_depart_i(tx_static_depart),
      .tx_static_due_o   (tx_static_due),
      .tx_dis_depart_i   (tx_dis_depart),
      .dec_view_i        (dec_view),
      .pick_hold_i       (pick_hold),
      .peer_restart_i    (peer_restart),
      .peer_quiet_i      (peer_quiet),
      .voq_balance_i     (crd_balance),
      .voq_waiting_o     (voq_waiting),
      .voq_credit_o      (voq_credit),
      .group_eligible_o  (group_eligible),
      .stage_owed_o      (stage_owed)
  );

  // ==========================================================================
  // Load monitor and central arbiter
  // ==========================================================================

  logic         [NumLinks-1:0]               rx_valid;
  mqv_rx_cell_t [NumLinks-1:0]               rx_cell;
  logic         [NumLinks-1:0]               rx_hdr_valid;
  mqv_hdr_t     [NumLinks-1:0]               rx_hdr;
  logic         [NumLinks-1:0]               rx_up;
  logic         [NumCores-1:0][HeldBits-1:0] held;
  mqv_hdr_dec_t                              hdr_dec;
  logic         [NumLinks-1:0]               tx_awake;
  logic                                      full_shift;

  // Per-peer restart
  logic         [NumLinks-1:0]               tx_restart;
  logic                                      tx_restart_busy;
  logic         [NumLinks-1:0]               restart_rx;
  logic         [NumLinks-1:0]               rx_up_rise;

  mqv_load_mon #(
      .Cfg      (Cfg),
      .CountBits(CountBits),
      .HeldBits (HeldBits)
  ) u_load_mon (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .synced_i     (synced),
      .phase_i      (phase),
      .load_on_i    (rt_cfg.load_on),
      .load_off_i   (rt_cfg.load_off),
      .voq_waiting_i(voq_waiting),
      .voq_credit_i (voq_credit),
      .held_i       (held),
      .stage_owed_i (stage_owed),
      .row_o        (load_row),
      .credited_o   (voq_credited)
  );

  mqv_arbiter #(
      .Cfg     (Cfg),
      .HeldBits(HeldBits)
  ) u_arbiter (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .clk_hold_i       (pwr_hold.arbiter),
      .cfg_i            (rt_cfg),
      .core_id_i        (core_id_i),
      .arbiter_en_i     (arbiter_en_i),
      .synced_i         (synced),
      .slot_i           (slot),
      .phase_i          (phase),
      .rx_hdr_valid_i   (rx_hdr_valid),
      .rx_hdr_i         (rx_hdr),
      .rx_up_i          (rx_up),
      .row_i            (load_row),
      .peer_restart_i   (peer_restart),
      .tx_restart_busy_i(tx_restart_busy),
      .tx_awake_i       (tx_awake),
      .dec_view_o       (dec_view),
      .hdr_dec_o        (hdr_dec),
      .held_o           (held),
      .dis_slot_o       (dis_ev.dis_slot),
      .dis_late_o       (dis_ev.dis_late),
      .order_o          (dis_ev.arb_order),
      .pick_hold_o      (pick_hold),
      .full_shift_o     (full_shift)
  );

  // ==========================================================================
  // Fabric links
  // ==========================================================================

  // A static pick departs four slots later on the link of its group
  logic [NumLinks-1:0] tx_pick;
  logic [NumCores-1:0] ctrl_wake;

  always_comb begin
    tx_pick = '0;
    for (int g = 0; g < NumCores; g++) begin
      if (deq_valid[g] && !deq[g].discharge) begin
        tx_pick[link_id_t'(core_id_t'(g)-core_id_i)] = 1'b1;
      end
    end
  end

  assign ctrl_wake = crd_wake | ecs_wake;

  mqv_link #(
      .Cfg(Cfg)
  ) u_link (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .cfg_i             (rt_cfg),
      .pwr_cfg_i         (pwr_cfg),
      .tx_hold_i         (clk_hold),
      .rx_hold_i         (pwr_hold.rx),
      .load_i            (pwr_status.load),
      .core_id_i         (core_id_i),
      .synced_i          (link_synced),
      .slot_i            (link_slot),
      .phase_i           (link_phase),
      .row_i             (load_row),
      .tx_restart_i      (tx_restart),
      .peer_restart_i    (peer_restart),
      .peer_quiet_i      (peer_quiet),
      .hdr_dec_i         (hdr_dec),
      .dec_view_i        (dec_view),
      .tx_pick_i         (tx_pick),
      .ctrl_wake_i       (ctrl_wake),
      .full_shift_i      (full_shift),
      .tx_awake_o        (tx_awake),
      .tx_valid_i        (tx_valid),
      .tx_ready_o        (tx_ready),
      .tx_i              (tx_cell),
      .tx_static_due_i   (tx_static_due),
      .tx_static_depart_o(tx_static_depart),
      .tx_dis_depart_o   (tx_dis_depart),
      .lnk_tx_data_o     (lnk_tx_data_o),
      .lnk_tx_sof_o      (lnk_tx_sof_o),
      .lnk_tx_valid_o    (lnk_tx_valid_o),
      .lnk_tx_sleep_o    (lnk_tx_sleep_o),
      .lnk_rx_data_i     (lnk_rx_data_i),
      .lnk_rx_sof_i      (lnk_rx_sof_i),
      .lnk_rx_valid_i    (lnk_rx_valid_i),
      .lnk_rx_up_i       (lnk_rx_up_i),
      .rx_valid_o        (rx_valid),
      .rx_o              (rx_cell),
      .rx_hdr_valid_o    (rx_hdr_valid),
      .rx_hdr_o          (rx_hdr),
      .rx_up_o           (rx_up),
      .restart_rx_o      (restart_rx),
      .rx_up_rise_o      (rx_up_rise),
      .ev_o              (link_ev),
      .idle_fill_o       (dis_ev.idle_fill),
      .crd_req_i         (crd_req),
      .crd_gnt_i         (crd_gnt),
      .crd_sent_o        (crd_sent),
      .sleep_slot_o      (link_sleep_slot),
      .sleep_tx_o        (link_sleep_tx),
      .ctrl_tx_o         (link_ctrl_tx),
      .sleep_rx_o        (link_sleep_rx)
  );

  // ==========================================================================
  // Per-peer restart
  // ==========================================================================

  mqv_restart #(
      .Cfg(Cfg)
  ) u_restart (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .core_id_i        (core_id_i),
      .arbiter_en_i     (arbiter_en_i),
      .synced_i         (synced),
      .phase_i          (phase),
      .quiet_i          (pwr_cfg.quiet),
      .max_lat_i        (rt_cfg.arb_max_lat),
      .restart_rx_i     (restart_rx),
      .rx_up_rise_i     (rx_up_rise),
      .rx_up_i          (rx_up),
      .peer_restart_o   (peer_restart),
      .peer_quiet_o     (peer_quiet),
      .tx_restart_o     (tx_restart),
      .tx_restart_busy_o(tx_restart_busy),
      .restart_ev_o     (pwr_ev_restart),
      .restart_rx_ev_o  (pwr_ev_restart_rx)
  );

  // ==========================================================================
  // Credit accounting
  // ==========================================================================

  mqv_voq_t [NumCores-1:0] pick_voq;

  always_comb begin
    for (int g = 0; g < NumCores; g++) begin
      pick_voq[g] = deq[g].voq;
    end
  end

  mqv_credit #(
      .Cfg(Cfg)
  ) u_credit (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .ccfg_i        (crd_cfg),
      .core_id_i     (core_id_i),
      .slot_start_i  (slot_start),
      .enq_valid_i   (enq_valid),
      .enq_i         (enq),
      .pick_valid_i  (deq_fire),
      .pick_i        (pick_voq),
      .rx_hdr_valid_i(rx_hdr_valid),
      .rx_hdr_i      (rx_hdr),
      .int_gnt_i     (crd_int_gnt),
      .peer_restart_i(peer_restart),
      .peer_quiet_i  (peer_quiet),
      .req_o         (crd_req),
      .tx_sent_i     (crd_sent),
      .wake_o        (crd_wake),
      .balance_o     (crd_balance),
      .ev_o          (crd_ev)
  );

  // The internal pair passes its fields in phase 0, when the links latch theirs
  assign crd_int_gnt = crd_gnt[core_id_i];
  assign crd_int_req = crd_req[core_id_i];

  // ==========================================================================
  // Egress path
  // ==========================================================================

  logic          [     NumLinks-1:0]               alloc_valid;
  logic          [     NumLinks-1:0][        11:0] alloc_addr;
  logic          [     NumLinks-1:0]               wr_valid;
  logic          [     NumLinks-1:0][        11:0] wr_addr;
  payload_t      [     NumLinks-1:0]               wr_data;
  logic          [              1:0]               rel_valid;
  mqv_rel_cell_t [              1:0]               rel;
  logic                                            rel_ready;

  logic          [     NumLinks-1:0]               acc_valid;
  mqv_acc_ev_t   [     NumLinks-1:0]               acc;
  logic          [     NumCores-1:0]               lost_valid;
  logic          [     NumCores-1:0][LostBits-1:0] lost_cells;
  logic          [     NumPorts-1:0]               out_free;
  logic          [              1:0]               drop_free;
  port_id_t      [              1:0]               drop_port;
  logic                                            reasm_timeout;
  mqv_flow_t                                       reasm_timeout_flow;
  logic          [CellCountBits-1:0]               ebuf_free;
  logic          [              1:0]               rel_fire;
  logic          [     NumCores-1:0]               rsq_quiet_drop;
  pair_seq_t     [     NumCores-1:0]               rsq_head;
  logic          [     NumCores-1:0]               rsq_drained;
  logic          [     NumCores-1:0]               rsq_report_valid;
  mqv_report_t   [     NumCores-1:0]               rsq_report;
  logic          [     NumCores-1:0]               rsq_restart_wait;

  assign rel_fire = rel_valid & {2{rel_ready}};

  mqv_reseq #(
      .Cfg(Cfg)
  ) u_reseq (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .cfg_i         (rt_cfg),
      .slot_start_i  (slot_start),
      .core_id_i     (core_id_i),
      .peer_restart_i(peer_restart),
      .peer_quiet_i  (peer_quiet),
      .rx_valid_i    (rx_valid),
      .rx_i          (rx_cell),
      .rx_hdr_valid_i(rx_hdr_valid),
      .rx_hdr_i      (rx_hdr),
      .alloc_valid_i (alloc_valid),
      .alloc_addr_i  (alloc_addr),
      .wr_valid_o    (wr_valid),
      .wr_addr_o     (wr_addr),
      .wr_data_o     (wr_data),
      .rel_valid_o   (rel_valid),
      .rel_o         (rel),
      .rel_ready_i   (rel_ready),
      .ev_o          (reseq_ev),
      .acc_valid_o   (acc_valid),
      .acc_o         (acc),
      .lost_valid_o  (lost_valid),
      .lost_cells_o  (lost_cells),
      .head_o        (rsq_head),
      .drained_o     (rsq_drained),
      .report_valid_o(rsq_report_valid),
      .report_o      (rsq_report),
      .restart_wait_o(rsq_restart_wait),
      .quiet_drop_o  (rsq_quiet_drop)
  );

  mqv_ebm #(
      .Cfg       (Cfg),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t)
  ) u_ebm (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .clk_hold_i     (pwr_hold.host),
      .cfg_i          (rt_cfg),
      .core_id_i      (core_id_i),
      .slot_start_i   (slot_start),
      .peer_restart_i (peer_restart),
      .peer_quiet_i   (peer_quiet),
      .alloc_valid_o  (alloc_valid),
      .alloc_addr_o   (alloc_addr),
      .wr_valid_i     (wr_valid),
      .wr_addr_i      (wr_addr),
      .wr_data_i      (wr_data),
      .rel_valid_i    (rel_valid),
      .rel_i          (rel),
      .rel_ready_o    (rel_ready),
      .axis_req_o     (axis_out_req_o),
      .axis_rsp_i     (axis_out_rsp_i),
      .ev_o           (ebm_ev),
      .out_free_o     (out_free),
      .drop_free_o    (drop_free),
      .drop_port_o    (drop_port),
      .timeout_valid_o(reasm_timeout),
      .timeout_flow_o (reasm_timeout_flow),
      .free_cells_o   (ebuf_free)
  );

  // ==========================================================================
  // Egress credit scheduler
  // ==========================================================================

  logic [NumCores-1:0][      CellCountBits-1:0] ecs_inflight;
  logic [NumPorts-1:0][      CellCountBits-1:0] ecs_port_used;
  logic [NumPorts-1:0][$clog2(LendCells+1)-1:0] ecs_port_lent;

  mqv_ecs #(
      .Cfg(Cfg)
  ) u_ecs (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .ccfg_i         (crd_cfg),
      .core_id_i      (core_id_i),
      .slot_start_i   (slot_start),
      .peer_restart_i (peer_restart),
      .peer_quiet_i   (peer_quiet),
      .rx_hdr_valid_i (rx_hdr_valid),
      .rx_hdr_i       (rx_hdr),
      .int_req_i      (crd_int_req),
      .gnt_o          (crd_gnt),
      .tx_sent_i      (crd_sent),
      .wake_o         (ecs_wake),
      .acc_valid_i    (acc_valid),
      .acc_i          (acc),
      .lost_valid_i   (lost_valid),
      .lost_cells_i   (lost_cells),
      .rel_valid_i    (rel_fire),
      .rel_i          (rel),
      .head_i         (rsq_head),
      .drained_i      (rsq_drained),
      .report_valid_i (rsq_report_valid),
      .report_i       (rsq_report),
      .restart_wait_i (rsq_restart_wait),
      .out_free_i     (out_free),
      .drop_free_i    (drop_free),
      .drop_port_i    (drop_port),
      .timeout_valid_i(reasm_timeout),
      .timeout_flow_i (reasm_timeout_flow),
      .ebuf_free_i    (ebuf_free),
      .grant_o        (ecs_grant),
      .inflight_o     (ecs_inflight),
      .port_used_o    (ecs_port_used),
      .port_lent_o    (ecs_port_lent),
      .free_o         (ecs_free),
      .ev_o           (ecs_ev)
  );

  assign crd_free = FreeBits'(ecs_free);

  // Grants and reservations are read by the testbench only
  logic unused_probe;
  assign unused_probe = ^{ecs_grant, ecs_inflight, ecs_port_used, ecs_port_lent};

  // ==========================================================================
  // Power status and counters
  // ==========================================================================

  always_comb begin
    pwr_ev            = '0;
    pwr_ev.bank_en    = bank_en;
    pwr_ev.sleep_slot = link_sleep_slot;
    pwr_ev.sleep_tx   = link_sleep_tx;
    pwr_ev.ctrl_tx    = link_ctrl_tx;
    pwr_ev.sleep_rx   = link_sleep_rx;
    pwr_ev.bank_wait  = bank_wait;
    pwr_ev.restart    = pwr_ev_restart;
    pwr_ev.restart_rx = pwr_ev_restart_rx;
    pwr_ev.quiet_drop = rsq_quiet_drop;
  end

  assign pwr_status.tx_sleep = lnk_tx_sleep_o;
  assign pwr_status.bank_en  = bank_en;

  // Kept for the RX link clock gates, which are not placed
  logic unused_later;
  assign unused_later = ^{pwr_hold.rx};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // A pick needs a balance above the pick of the cycle before, which the
  // balance does not count yet
  logic     [NumCores-1:0] fired_q;
  mqv_voq_t [NumCores-1:0] fired_voq_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      fired_q     <= '0;
      fired_voq_q <= '0;
    end else begin
      fired_q     <= deq_fire;
      fired_voq_q <= pick_voq;
    end
  end

  for (genvar g = 0; g < NumCores; g++) begin : g_check
    a_pick_credit :
    assert property (@(posedge clk_i) disable iff (!rst_n) deq_fire[g] |-> crd_balance[voq_index(
        pick_voq[g]
    )] > CountBits'(fired_q[g] && fired_voq_q[g] == pick_voq[g]));
  end
`endif

endmodule
