// ============================================================================
// tb_mqv_chassis.sv : eight-core chassis testbench top
// ============================================================================

module tb_mqv_chassis;

  import mqv_pkg::*;
  import mqv_tb_pkg::*;
  import mqv_tb_crd_pkg::BalanceBits;

  localparam int HalfPeriodPs = 1302;

  // ==========================================================================
  // Clock, cycle count and slot sync
  // ==========================================================================

  logic   clk;
  longint cycle;
  int     slot;
  int     phase;
  logic   sync_en;
  logic   sync_extra;
  logic   slot_sync;

  initial begin
    clk       = 1'b0;
    cycle     = 0;
    slot_sync = 1'b0;
    forever #(HalfPeriodPs) clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  assign slot      = int'(cycle / CyclesPerSlot);
  assign phase     = int'(cycle % CyclesPerSlot);
  // The pulse is registered, so every input of a core changes only on the
  // clock edge and each verilated core is evaluated once per edge. A test
  // raises sync_extra one cycle ahead of the pulse it wants.
  always @(posedge clk) begin
    slot_sync <= (sync_en && (cycle + 1) % CyclesPerSlot == 0 &&
                  ((cycle + 1) / CyclesPerSlot) % SyncSlots == 0) || sync_extra;
  end

  // ==========================================================================
  // Chassis wiring, indexed [core][channel or link]
  // ==========================================================================

  logic          [NumCores-1:0]                      core_rst_n;
  logic          [NumCores-1:0]                      arbiter_en;
  logic                                              fe_rst_n;
  logic          [NumCores-1:0]                      irq;

  mqv_axis_req_t [NumCores-1:0][NumChans-1:0]        in_req;
  mqv_axis_rsp_t [NumCores-1:0][NumChans-1:0]        in_rsp;
  mqv_axis_req_t [NumCores-1:0][NumChans-1:0]        out_req;
  mqv_axis_rsp_t [NumCores-1:0][NumChans-1:0]        out_rsp;
  mqv_apb_req_t  [NumCores-1:0]                      apb_req;
  mqv_apb_rsp_t  [NumCores-1:0]                      apb_rsp;

  logic          [NumCores-1:0][NumLinks-1:0][511:0] tx_data;
  logic          [NumCores-1:0][NumLinks-1:0]        tx_sof;
  logic          [NumCores-1:0][NumLinks-1:0]        tx_valid;
  logic          [NumCores-1:0][NumLinks-1:0]        tx_sleep;
  logic          [NumCores-1:0][NumLinks-1:0][511:0] rx_data;
  logic          [NumCores-1:0][NumLinks-1:0]        rx_sof;
  logic          [NumCores-1:0][NumLinks-1:0]        rx_valid;
  logic          [NumCores-1:0][NumLinks-1:0]        rx_up;

  // Credit probes, indexed [core]
  logic            [NumCores-1:0][NumLinks-1:0]                  rx_hdr_valid;
  mqv_hdr_t        [NumCores-1:0][NumLinks-1:0]                  rx_hdr;
  mqv_credit_msg_t [NumCores-1:0]                                int_gnt;
  mqv_credit_msg_t [NumCores-1:0]                                int_req;
  mqv_grant_t      [NumCores-1:0][NumChans-1:0][1:0]             ecs_grant;
  logic            [NumCores-1:0][NumVoqs-1:0][BalanceBits-1:0]  crd_balance;
  logic            [NumCores-1:0][NumCores-1:0]                  deq_fire;
  mqv_deq_req_t    [NumCores-1:0][NumCores-1:0]                  deq;
  logic            [NumCores-1:0][1:0]                           enq_valid;
  mqv_enq_ev_t     [NumCores-1:0][1:0]                           enq;
  logic            [NumCores-1:0][1:0]                           rel_fire;
  logic            [NumCores-1:0][NumLinks-1:0]                  tx_gate_en;
  logic            [NumCores-1:0][NumLinks-1:0]                  rx_gate_en;
  logic            [NumCores-1:0][NumLinks-1:0]                  rx_asleep;

  // Read budget probes, indexed [core] and [core][group]
  logic            [NumCores-1:0]                                select;
  logic            [NumCores-1:0][NumCores-1:0]                  deferred;
  logic            [NumCores-1:0][NumCores-1:0]                  stage_refused;
  target_t         [NumCores-1:0][NumCores-1:0]                  stage_target;
  logic            [NumCores-1:0][NumCores-1:0][3:0]             stage_cycles;

  // Fabric side, indexed [link][core]
  logic          [NumLinks-1:0][NumCores-1:0][511:0] fe_tx_data;
  logic          [NumLinks-1:0][NumCores-1:0]        fe_tx_sof;
  logic          [NumLinks-1:0][NumCores-1:0]        fe_tx_valid;
  logic          [NumLinks-1:0][NumCores-1:0][511:0] fe_rx_data;
  logic          [NumLinks-1:0][NumCores-1:0]        fe_rx_sof;
  logic          [NumLinks-1:0][NumCores-1:0]        fe_rx_valid;
  logic          [NumLinks-1:0][NumCores-1:0]        fe_rx_up;

  // ==========================================================================
  // Cores and their bus-functional models
  // ==========================================================================

  for (genvar c = 0; c < NumCores; c++) begin : g_core

    mqv_tb_core_wrap u_core (
        .clk_i          (clk),
        .rst_ni         (core_rst_n[c]),
        .core_id_i      (3'(c)),
        .arbiter_en_i   (arbiter_en[c]),
        .slot_sync_i    (slot_sync),
        .axis_in_req_i  (in_req[c]),
        .axis_in_rsp_o  (in_rsp[c]),
        .axis_out_req_o (out_req[c]),
        .axis_out_rsp_i (out_rsp[c]),
        .lnk_tx_data_o  (tx_data[c]),
        .lnk_tx_sof_o   (tx_sof[c]),
        .lnk_tx_valid_o (tx_valid[c]),
        .lnk_tx_sleep_o (tx_sleep[c]),
        .lnk_rx_data_i  (rx_data[c]),
        .lnk_rx_sof_i   (rx_sof[c]),
        .lnk_rx_valid_i (rx_valid[c]),
        .lnk_rx_up_i    (rx_up[c]),
        .apb_req_i      (apb_req[c]),
        .apb_rsp_o      (apb_rsp[c]),
        .irq_o          (irq[c]),
        .rx_hdr_valid_o (rx_hdr_valid[c]),
        .rx_hdr_o       (rx_hdr[c]),
        .crd_int_gnt_o  (int_gnt[c]),
        .crd_int_req_o  (int_req[c]),
        .ecs_grant_o    (ecs_grant[c]),
        .crd_balance_o  (crd_balance[c]),
        .deq_fire_o     (deq_fire[c]),
        .deq_o          (deq[c]),
        .enq_valid_o    (enq_valid[c]),
        .enq_o          (enq[c]),
        .rel_fire_o     (rel_fire[c]),
        .tx_gate_en_o   (tx_gate_en[c]),
        .rx_gate_en_o   (rx_gate_en[c]),
        .rx_asleep_o    (rx_asleep[c]),
        .select_o       (select[c]),
        .deferred_o     (deferred[c]),
        .stage_refused_o(stage_refused[c]),
        .stage_target_o (stage_target[c]),
        .stage_cycles_o (stage_cycles[c])
    );

    mqv_tb_credit_mon u_credit_mon (
        .core_i        (c),
        .clk_i         (clk),
        .core_rst_ni   (core_rst_n[c]),
        .cycle_i       (cycle),
        .phase_i       (phase),
        .rx_hdr_valid_i(rx_hdr_valid[c]),
        .rx_hdr_i      (rx_hdr[c]),
        .int_gnt_i     (int_gnt[c]),
        .int_req_i     (int_req[c]),
        .grant_i       (ecs_grant[c]),
        .balance_i     (crd_balance[c]),
        .deq_fire_i    (deq_fire[c]),
        .deq_i         (deq[c]),
        .enq_valid_i   (enq_valid[c]),
        .enq_i         (enq[c])
    );

    mqv_tb_apb_bfm u_apb (
        .core_i (c),
        .clk_i  (clk),
        .cycle_i(cycle),
        .req_o  (apb_req[c]),
        .rsp_i  (apb_rsp[c])
    );

    for (genvar ch = 0; ch < NumChans; ch++) begin : g_chan
      mqv_tb_axis_src u_src (
          .core_i     (c),
          .chan_i     (ch),
          .clk_i      (clk),
          .core_rst_ni(core_rst_n[c]),
          .slot_i     (slot),
          .req_o      (in_req[c][ch]),
          .rsp_i      (in_rsp[c][ch])
      );

      mqv_tb_axis_sink u_sink (
          .core_i     (c),
          .port_i     (ch),
          .clk_i      (clk),
          .core_rst_ni(core_rst_n[c]),
          .slot_i     (slot),
          .req_i      (out_req[c][ch]),
          .rsp_o      (out_rsp[c][ch])
      );
    end

    mqv_tb_core_monitor u_monitor (
        .core_i        (c),
        .clk_i         (clk),
        .core_rst_ni   (core_rst_n[c]),
        .slot_i        (slot),
        .phase_i       (phase),
        .slot_sync_i   (slot_sync),
        .axis_in_req_i (in_req[c]),
        .axis_in_rsp_i (in_rsp[c]),
        .axis_out_req_i(out_req[c]),
        .tx_data_i     (tx_data[c]),
        .tx_sof_i      (tx_sof[c]),
        .tx_valid_i    (tx_valid[c]),
        .tx_sleep_i    (tx_sleep[c]),
        .apb_req_i     (apb_req[c]),
        .apb_rsp_i     (apb_rsp[c]),
        .irq_i         (irq[c])
    );

    for (genvar l = 0; l < NumLinks; l++) begin : g_link
      assign fe_tx_data[l][c]  = tx_data[c][l];
      assign fe_tx_sof[l][c]   = tx_sof[c][l];
      assign fe_tx_valid[l][c] = tx_valid[c][l];
      assign rx_data[c][l]     = fe_rx_data[l][c];
      assign rx_sof[c][l]      = fe_rx_sof[l][c];
      assign rx_valid[c][l]    = fe_rx_valid[l][c];
      assign rx_up[c][l]       = fe_rx_up[l][c];
    end
  end

  // ==========================================================================
  // Read budget decisions and LOAD_THRESH, for the reference model
  // ==========================================================================

  always @(posedge clk) begin
    for (int c = 0; c < NumCores; c++) begin
      mqv_tb_dis_pkg::dis_note_apb(c, cycle, !core_rst_n[c],
                                   apb_req[c].psel && apb_req[c].penable && apb_rsp[c].pready &&
                                   apb_req[c].pwrite, apb_req[c].paddr, apb_req[c].pwdata,
                                   u_test.sync_base[c]);
      if (!core_rst_n[c]) continue;
      if (select[c]) mqv_tb_dis_pkg::bud_note_select(c, cycle, deferred[c]);
      for (int g = 0; g < NumCores; g++) begin
        if (stage_refused[c][g])
          mqv_tb_dis_pkg::bud_note_refusal(c, g, cycle, int'(stage_target[c][g]),
                                           int'(stage_cycles[c][g]));
        if (deq_fire[c][g] && deq[c][g].discharge)
          mqv_tb_dis_pkg::bud_note_staged(c, cycle, int'(deq[c][g].target));
      end
    end
  end

  // ==========================================================================
  // Fabric elements
  // ==========================================================================

  for (genvar r = 0; r < NumLinks; r++) begin : g_fe
    mqv_tb_fabric u_fe (
        .link_i     (r),
        .clk_i      (clk),
        .fe_rst_ni  (fe_rst_n),
        .slot_sync_i(slot_sync),
        .core_rst_ni(core_rst_n),
        .cycle_i    (cycle),
        .slot_i     (slot),
        .tx_data_i  (fe_tx_data[r]),
        .tx_sof_i   (fe_tx_sof[r]),
        .tx_valid_i (fe_tx_valid[r]),
        .rx_data_o  (fe_rx_data[r]),
        .rx_sof_o   (fe_rx_sof[r]),
        .rx_valid_o (fe_rx_valid[r]),
        .rx_up_o    (fe_rx_up[r])
    );
  end

  // ==========================================================================
  // Same shift in every core and fabric element
  // ==========================================================================

  mqv_tb_shift_check u_shift_check (
      .clk_i      (clk),
      .slot_i     (slot),
      .phase_i    (phase),
      .slot_sync_i(slot_sync),
      .core_rst_ni(core_rst_n),
      .tx_data_i  (tx_data),
      .tx_sof_i   (tx_sof),
      .tx_valid_i (tx_valid)
  );

  // ==========================================================================
  // Progress counts, reported at the watchdog
  // ==========================================================================

  mqv_tb_progress u_progress (
      .clk_i            (clk),
      .cycle_i          (cycle),
      .watchdog_cycles_i(u_test.watchdog_cycles),
      .core_rst_ni      (core_rst_n),
      .axis_in_req_i    (in_req),
      .axis_in_rsp_i    (in_rsp),
      .deq_fire_i       (deq_fire),
      .tx_sof_i         (tx_sof),
      .tx_valid_i       (tx_valid),
      .rx_sof_i         (rx_sof),
      .rx_valid_i       (rx_valid),
      .rel_fire_i       (rel_fire),
      .axis_out_req_i   (out_req),
      .axis_out_rsp_i   (out_rsp)
  );

  // ==========================================================================
  // Test sequences
  // ==========================================================================

  mqv_tb_test u_test (
      .clk_i       (clk),
      .cycle_i     (cycle),
      .slot_i      (slot),
      .phase_i     (phase),
      .irq_i       (irq),
      .core_rst_no (core_rst_n),
      .arbiter_en_o(arbiter_en),
      .fe_rst_no   (fe_rst_n),
      .sync_en_o   (sync_en),
      .sync_extra_o(sync_extra)
  );

endmodule
