// ============================================================================
// tb_mqv_clkgate.sv : gated against held copies of the gated units
// ============================================================================

module tb_mqv_clkgate;
  import mqv_pkg::*;
  import mqv_ebm_pkg::*;

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam mqv_cfg_t Cfg = MqvDefaultCfg;
  localparam int NumChans = Cfg.NumPorts;
  localparam int NumLinks = Cfg.NumLinks;
  localparam int NumCopies = 2;
  localparam int Held = 0;
  localparam int Gated = 1;
  localparam int HeldBits = 7;
  localparam int MaxReports = 20;
  localparam int EgressPorts = 2;
  localparam int Classes = Cfg.NumClasses;
  localparam int MaxPending = 3;

  // Copy Held runs with every hold bit set, copy Gated with none. Both see
  // the same inputs, and every output must match in every cycle. The link
  // copies hold only their clock gates open, not their sleep.

  // ==========================================================================
  // Clock, reset and slot timing
  // ==========================================================================

  logic clk;
  logic rst_n;
  logic synced;
  slot_t slot;
  logic [1:0] phase;
  longint cyc;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= '0;
      slot  <= '0;
    end else if (synced) begin
      phase <= phase + 2'd1;
      if (phase == 2'd3) begin
        slot <= slot + slot_t'(1);
      end
    end
  end

  // ==========================================================================
  // Host ingress copies
  // ==========================================================================

  mqv_rt_cfg_t                  cfg;
  mqv_axis_req_t [NumChans-1:0] axis_req;
  mqv_axis_rsp_t [NumChans-1:0] axis_rsp        [NumCopies];
  logic          [NumChans-1:0] cell_valid      [NumCopies];
  logic          [NumChans-1:0] cell_ready;
  logic          [NumChans-1:0] cell_ready_roll;
  logic          [NumChans-1:0] end_ready_roll;
  logic          [NumChans-1:0] append_wait;
  mqv_icell_t    [NumChans-1:0] icell           [NumCopies];
  logic          [NumChans-1:0] end_valid       [NumCopies];
  logic          [NumChans-1:0] end_ready;
  mqv_pkt_end_t  [NumChans-1:0] pkt_end         [NumCopies];
  logic          [         1:0] enq_valid;
  mqv_enq_ev_t   [         1:0] enq;
  mqv_ing_ev_t                  ing_ev          [NumCopies];

  for (genvar k = 0; k < NumCopies; k++) begin : g_ingress
    mqv_host_ingress #(
        .Cfg(Cfg)
    ) u_ingress (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .clk_hold_i  ((k == Held) ? '1 : '0),
        .cfg_i       (cfg),
        .slot_i      (slot),
        .axis_req_i  (axis_req),
        .axis_rsp_o  (axis_rsp[k]),
        .cell_valid_o(cell_valid[k]),
        .cell_ready_i(cell_ready),
        .cell_o      (icell[k]),
        .end_valid_o (end_valid[k]),
        .end_ready_i (end_ready),
        .end_o       (pkt_end[k]),
        .enq_valid_i (enq_valid),
        .enq_i       (enq),
        .deq_valid_i ('0),
        .deq_i       ('0),
        .ev_o        (ing_ev[k])
    );
  end

  // ==========================================================================
  // Arbiter copies
  // ==========================================================================

  logic                                        arbiter_en;
  logic          [ NumLinks-1:0]               rx_hdr_valid;
  mqv_hdr_t      [ NumLinks-1:0]               rx_hdr;
  logic          [ NumLinks-1:0]               row;
  mqv_dec_view_t                               view         [NumCopies];
  mqv_hdr_dec_t                                hdr_dec      [NumCopies];
  logic          [ NumLinks-1:0][HeldBits-1:0] held         [NumCopies];
  logic          [NumCopies-1:0]               dis_slot;
  logic          [NumCopies-1:0]               dis_late;
  logic          [NumCopies-1:0]               order;
  logic          [NumCopies-1:0]               pick_hold;

  for (genvar k = 0; k < NumCopies; k++) begin : g_arbiter
    mqv_arbiter #(
        .Cfg     (Cfg),
        .HeldBits(HeldBits)
    ) u_arbiter (
        .clk_i            (clk),
        .rst_ni           (rst_n),
        .clk_hold_i       (k == Held),
        .cfg_i            (cfg),
        .core_id_i        (core_id_t'(0)),
        .arbiter_en_i     (arbiter_en),
        .synced_i         (synced),
        .slot_i           (slot),
        .phase_i          (phase),
        .rx_hdr_valid_i   (rx_hdr_valid),
        .rx_hdr_i         (rx_hdr),
        .rx_up_i          ('1),
        .row_i            (row),
        .peer_restart_i   ('0),
        .tx_restart_busy_i(1'b0),
        .tx_awake_i       ('1),
        .dec_view_o       (view[k]),
        .hdr_dec_o        (hdr_dec[k]),
        .held_o           (held[k]),
        .dis_slot_o       (dis_slot[k]),
        .dis_late_o       (dis_late[k]),
        .order_o          (order[k]),
        .pick_hold_o      (pick_hold[k]),
        .full_shift_o     ()
    );
  end

  // ==========================================================================
  // Egress master copies
  // ==========================================================================

  logic          [    Classes-1:0] eg_busy       [EgressPorts];
  logic          [    Classes-1:0] eg_head_valid [EgressPorts];
  ebm_pkt_t      [    Classes-1:0] eg_head       [EgressPorts];
  logic          [EgressPorts-1:0] eg_gnt;
  logic          [EgressPorts-1:0] eg_gnt_roll;
  payload_t      [EgressPorts-1:0] eg_cell_rdata;
  ebm_link_t     [EgressPorts-1:0] eg_link_rdata;
  mqv_axis_rsp_t [EgressPorts-1:0] eg_axis_rsp;

  logic          [EgressPorts-1:0] eg_pop_valid  [  NumCopies];
  cls_t          [EgressPorts-1:0] eg_pop_cls    [  NumCopies];
  logic          [EgressPorts-1:0] eg_load_valid [  NumCopies];
  cls_t          [EgressPorts-1:0] eg_load_cls   [  NumCopies];
  ebm_link_t     [EgressPorts-1:0] eg_load       [  NumCopies];
  logic          [EgressPorts-1:0] eg_req_valid  [  NumCopies];
  ebm_addr_t     [EgressPorts-1:0] eg_req_addr   [  NumCopies];
  mqv_axis_req_t [EgressPorts-1:0] eg_axis_req   [  NumCopies];
  logic          [EgressPorts-1:0] eg_pkt_out    [  NumCopies];

  logic          [EgressPorts-1:0] eg_gate_en    [  NumCopies];

  // Like the bank arbiter, a grant is given only to a request
  assign eg_gnt = eg_req_valid[Held] & eg_gnt_roll;

  for (genvar k = 0; k < NumCopies; k++) begin : g_egress
    for (genvar p = 0; p < EgressPorts; p++) begin : g_port
      mqv_ebm_master #(
          .Cfg(Cfg)
      ) u_master (
          .clk_i       (clk),
          .rst_ni      (rst_n),
          .clk_hold_i  (k == Held),
          .core_id_i   (core_id_t'(3)),
          .port_i      (port_id_t'(p)),
          .busy_i      (eg_busy[p]),
          .head_valid_i(eg_head_valid[p]),
          .head_i      (eg_head[p]),
          .pop_valid_o (eg_pop_valid[k][p]),
          .pop_cls_o   (eg_pop_cls[k][p]),
          .load_valid_o(eg_load_valid[k][p]),
          .load_cls_o  (eg_load_cls[k][p]),
          .load_o      (eg_load[k][p]),
          .req_valid_o (eg_req_valid[k][p]),
          .req_addr_o  (eg_req_addr[k][p]),
          .gnt_i       (eg_gnt[p]),
          .cell_rdata_i(eg_cell_rdata[p]),
          .link_rdata_i(eg_link_rdata[p]),
          .axis_req_o  (eg_axis_req[k][p]),
          .axis_rsp_i  (eg_axis_rsp[p]),
          .pkt_out_o   (eg_pkt_out[k][p])
      );

      assign eg_gate_en[k][p] = u_master.gate_en;
    end
  end

  // ==========================================================================
  // Link copies
  // ==========================================================================

  // TX link 3 of core 0 sends through a short line to RX link 3 of core 3,
  // its static destination. Each copy has its own sleep control, so the two
  // loops close on their own outputs.
  localparam int LinkLine = 2;
  localparam core_id_t TxCore = core_id_t'(0);
  localparam core_id_t RxCore = core_id_t'(3);
  localparam link_id_t LinkId = link_id_t'(3);

  typedef struct packed {
    logic  tx_ready;
    logic  crd_sent;
    logic  static_depart;
    logic  dis_depart;
    beat_t data;
    logic  sof;
    logic  valid;
    logic  sleep;
    logic  awake;
    logic  sent_data;
    logic  owed;
    logic  cells_tx;
    logic  idle_tx;
    logic  idle_fill;
    logic  stage_drop;
  } tx_out_t;

  typedef struct packed {
    logic quiet;
    logic sleep_cell;
    logic tx_sleep;
    logic sleep_slot;
    logic sleep_tx;
    logic ctrl_tx;
    logic rx_asleep;
    logic rx_down;
    logic sleep_rx;
  } pm_out_t;

  typedef struct packed {
    logic         rx_valid;
    mqv_rx_cell_t rx;
    logic         hdr_valid;
    logic         up;
    logic         cells_rx;
    logic         idle_rx;
    logic         crc_err;
    logic         misroute;
    logic         down;
    logic         restart;
    logic         up_rise;
    logic         good;
    logic         sleep_rx;
  } rx_out_t;

  logic                               lk_synced;
  logic            [             1:0] lk_phase;
  slot_t                              lk_slot;
  logic                               lk_edge;
  mqv_pwr_cfg_t                       lk_pwr_cfg;
  logic                               lk_enable;
  logic                               lk_restart;
  logic                               lk_allowed;
  logic                               lk_wake;
  logic                               lk_msg;
  logic                               lk_pick;
  logic                               lk_due;
  logic                               lk_valid;
  mqv_tx_cell_t                       lk_cell;
  pair_seq_t                          lk_pair_seq;
  flow_seq_t                          lk_flow_seq;
  mqv_hdr_t                           lk_hdr;
  mqv_credit_msg_t [Cfg.NumCores-1:0] lk_req;
  mqv_credit_msg_t [Cfg.NumCores-1:0] lk_gnt;
  logic                               lk_up;
  logic                               lk_dark;
  logic                               lk_flip;
  logic                               lk_gap;

  tx_out_t                            tx_out      [NumCopies];
  pm_out_t                            pm_out      [NumCopies];
  rx_out_t                            rx_out      [NumCopies];
  logic                               tx_gate_en  [NumCopies];
  logic                               rx_gate_en  [NumCopies];
  beat_t           [    LinkLine-1:0] line_data   [NumCopies];
  logic            [    LinkLine-1:0] line_sof    [NumCopies];
  logic            [    LinkLine-1:0] line_valid  [NumCopies];

  assign lk_edge = lk_synced && lk_phase == 2'd0;

  for (genvar k = 0; k < NumCopies; k++) begin : g_link
    logic  pm_quiet;
    logic  pm_sleep_cell;
    logic  pm_tx_sleep;
    logic  pm_rx_asleep;
    logic  pm_rx_down;
    logic  rx_good;
    logic  rx_sleep_cell;
    beat_t rx_data;
    logic  rx_sof;
    logic  rx_valid;

    mqv_link_pm u_pm (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .cfg_i          (lk_pwr_cfg),
        .slot_edge_i    (lk_edge),
        .active_i       (lk_enable),
        .restart_i      (lk_restart),
        .peer_quiet_i   (1'b0),
        .allowed_i      (lk_allowed && !tx_out[k].owed),
        .hold_i         (1'b0),
        .pick_i         (lk_pick),
        .stage_i        (1'b0),
        .wake_i         (lk_wake),
        .msg_i          (lk_msg),
        .sent_data_i    (tx_out[k].sent_data),
        .quiet_o        (pm_quiet),
        .sleep_cell_o   (pm_sleep_cell),
        .tx_sleep_o     (pm_tx_sleep),
        .sleep_slot_o   (pm_out[k].sleep_slot),
        .sleep_tx_o     (pm_out[k].sleep_tx),
        .ctrl_tx_o      (pm_out[k].ctrl_tx),
        .rx_hdr_valid_i (rx_good),
        .rx_sleep_cell_i(rx_sleep_cell),
        .rx_asleep_o    (pm_rx_asleep),
        .rx_down_o      (pm_rx_down),
        .sleep_rx_o     (pm_out[k].sleep_rx)
    );

    assign pm_out[k].quiet      = pm_quiet;
    assign pm_out[k].sleep_cell = pm_sleep_cell;
    assign pm_out[k].tx_sleep   = pm_tx_sleep;
    assign pm_out[k].rx_asleep  = pm_rx_asleep;
    assign pm_out[k].rx_down    = pm_rx_down;

    mqv_link_tx #(
        .Cfg(Cfg)
    ) u_tx (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .clk_hold_i     (k == Held),
        .core_id_i      (TxCore),
        .link_i         (LinkId),
        .enable_i       (lk_enable),
        .restart_i      (lk_restart),
        .quiet_i        (pm_quiet),
        .sleep_i        (pm_tx_sleep),
        .sleep_cell_i   (pm_sleep_cell),
        .peer_restart_i ('0),
        .peer_quiet_i   ('0),
        .synced_i       (lk_synced),
        .phase_i        (lk_phase),
        .dis_slot_i     (1'b0),
        .dis_shift_i    ('0),
        .depart_slot_i  (lk_slot[TargetBits-1:0] + target_t'(1)),
        .slot_hdr_i     (lk_hdr),
        .crd_req_i      (lk_req),
        .crd_gnt_i      (lk_gnt),
        .crd_sent_o     (tx_out[k].crd_sent),
        .tx_valid_i     (lk_valid),
        .tx_ready_o     (tx_out[k].tx_ready),
        .tx_i           (lk_cell),
        .pair_seq_i     (lk_pair_seq),
        .flow_seq_i     (lk_flow_seq),
        .report_voq_o   (),
        .report_pair_i  (lk_pair_seq),
        .report_count_i (stamp_count_t'(lk_flow_seq)),
        .static_due_i   (lk_due),
        .static_depart_o(tx_out[k].static_depart),
        .dis_depart_o   (tx_out[k].dis_depart),
        .lnk_data_o     (tx_out[k].data),
        .lnk_sof_o      (tx_out[k].sof),
        .lnk_valid_o    (tx_out[k].valid),
        .lnk_sleep_o    (tx_out[k].sleep),
        .awake_o        (tx_out[k].awake),
        .data_o         (tx_out[k].sent_data),
        .owed_o         (tx_out[k].owed),
        .cells_tx_o     (tx_out[k].cells_tx),
        .idle_tx_o      (tx_out[k].idle_tx),
        .idle_fill_o    (tx_out[k].idle_fill),
        .stage_drop_o   (tx_out[k].stage_drop)
    );

    // The line adds a fixed delay, so cells arrive off phase 0, and the
    // faults act on both copies alike
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        line_data[k]  <= '0;
        line_sof[k]   <= '0;
        line_valid[k] <= '0;
      end else begin
        line_data[k]  <= {line_data[k][LinkLine-2:0], tx_out[k].data};
        line_sof[k]   <= {line_sof[k][LinkLine-2:0], tx_out[k].sof};
        line_valid[k] <= {line_valid[k][LinkLine-2:0], tx_out[k].valid};
      end
    end

    always_comb begin
      rx_data  = line_data[k][LinkLine-1];
      rx_sof   = line_sof[k][LinkLine-1];
      rx_valid = line_valid[k][LinkLine-1] && !lk_dark && !(lk_gap && !rx_sof);
      if (lk_flip && rx_sof) rx_data[77] = !rx_data[77];
    end

    mqv_link_rx #(
        .Cfg(Cfg)
    ) u_rx (
        .clk_i         (clk),
        .rst_ni        (rst_n),
        .clk_hold_i    (k == Held),
        .core_id_i     (RxCore),
        .link_i        (LinkId),
        .down_crc_i    (4'd2),
        .up_good_i     (4'd3),
        .lnk_data_i    (rx_data),
        .lnk_sof_i     (rx_sof && rx_valid),
        .lnk_valid_i   (rx_valid),
        .lnk_up_i      (lk_up),
        .asleep_i      (pm_rx_asleep),
        .silent_down_i (pm_rx_down),
        .rx_valid_o    (rx_out[k].rx_valid),
        .rx_o          (rx_out[k].rx),
        .rx_hdr_valid_o(rx_out[k].hdr_valid),
        .up_o          (rx_out[k].up),
        .cells_rx_o    (rx_out[k].cells_rx),
        .idle_rx_o     (rx_out[k].idle_rx),
        .crc_err_o     (rx_out[k].crc_err),
        .misroute_o    (rx_out[k].misroute),
        .down_o        (rx_out[k].down),
        .restart_o     (rx_out[k].restart),
        .up_rise_o     (rx_out[k].up_rise),
        .good_o        (rx_good),
        .sleep_rx_o    (rx_sleep_cell)
    );

    assign rx_out[k].good     = rx_good;
    assign rx_out[k].sleep_rx = rx_sleep_cell;
    assign tx_gate_en[k]      = u_tx.gate_en;
    assign rx_gate_en[k]      = u_rx.gate_en;
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  int passed;
  int failed;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MaxReports) begin
        $display("FAIL cycle %0d: %s", cyc, what);
      end
    end
  endfunction

  // Gate closures and outputs, compared every cycle
  longint chan_closed[NumChans];
  longint engine_closed;
  longint engine_closed_strap;
  longint orders;
  longint cells_out;
  longint egress_closed[EgressPorts];
  longint packets_out;

  // Link events of the held copy and closed cycles of the link gates
  longint tx_closed[NumCopies];
  longint rx_closed[NumCopies];
  longint tx_closed_asleep;
  longint tx_closed_down;
  longint rx_closed_asleep;
  longint tx_cells;
  longint tx_sleep_cells;
  longint rx_cells;
  longint rx_sleep_cells;
  longint rx_silent_downs;
  longint rx_downs;
  longint rx_rises;
  longint rx_crc_errs;
  longint rx_restarts;
  longint tx_stage_drops;

  always @(posedge clk) begin
    cyc++;
    if (rst_n) begin
      for (int c = 0; c < NumChans; c++) begin
        if (!g_ingress[Gated].u_ingress.chan_gate_en[c]) chan_closed[c]++;
        check(g_ingress[Held].u_ingress.chan_gate_en[c], "held channel gate closed");
      end
      if (!g_arbiter[Gated].u_arbiter.engine_gate_en) begin
        engine_closed++;
        check(!arbiter_en, "engine gate closed while strapped");
      end
      check(g_arbiter[Held].u_arbiter.engine_gate_en, "held engine gate closed");

      check(axis_rsp[Gated] == axis_rsp[Held], "tready differs");
      check(cell_valid[Gated] == cell_valid[Held], "cell valid differs");
      check(end_valid[Gated] == end_valid[Held], "end valid differs");
      check(ing_ev[Gated] == ing_ev[Held], "ingress counter events differ");
      for (int c = 0; c < NumChans; c++) begin
        if (cell_valid[Held][c]) check(icell[Gated][c] == icell[Held][c], "cell differs");
        if (end_valid[Held][c]) check(pkt_end[Gated][c] == pkt_end[Held][c], "end differs");
      end
      cells_out += $countones(cell_valid[Held] & cell_ready);

      check(view[Gated] == view[Held], "decision view differs");
      check(hdr_dec[Gated] == hdr_dec[Held], "header decision fields differ");
      check(held[Gated] == held[Held], "held discharges differ");
      check(dis_slot[Gated] == dis_slot[Held] && dis_late[Gated] == dis_late[Held],
            "discharge slot flags differ");
      check(order[Gated] == order[Held] && pick_hold[Gated] == pick_hold[Held], "orders differ");
      orders += order[Held];

      for (int p = 0; p < EgressPorts; p++) begin
        if (!eg_gate_en[Gated][p]) egress_closed[p]++;
        check(eg_gate_en[Held][p], "held egress gate closed");
      end
      check(eg_pop_valid[Gated] == eg_pop_valid[Held], "egress pop differs");
      check(eg_load_valid[Gated] == eg_load_valid[Held], "egress load differs");
      check(eg_req_valid[Gated] == eg_req_valid[Held], "egress request differs");
      check(eg_pkt_out[Gated] == eg_pkt_out[Held], "egress packet count differs");
      for (int p = 0; p < EgressPorts; p++) begin
        if (eg_pop_valid[Held][p])
          check(eg_pop_cls[Gated][p] == eg_pop_cls[Held][p], "egress pop class differs");
        if (eg_load_valid[Held][p]) begin
          check(
              eg_load_cls[Gated][p] == eg_load_cls[Held][p] &&
                eg_load[Gated][p] == eg_load[Held][p],
              "egress load entry differs");
        end
        if (eg_req_valid[Held][p])
          check(eg_req_addr[Gated][p] == eg_req_addr[Held][p], "egress request address differs");
        check(eg_axis_req[Gated][p].tvalid == eg_axis_req[Held][p].tvalid, "egress tvalid differs");
        if (eg_axis_req[Held][p].tvalid)
          check(eg_axis_req[Gated][p] == eg_axis_req[Held][p], "egress beat differs");
      end
      packets_out += $countones(eg_pkt_out[Held]);

      for (int k = 0; k < NumCopies; k++) begin
        if (!tx_gate_en[k]) begin
          tx_closed[k]++;
          if (tx_out[k].sleep) tx_closed_asleep++;
          if (!lk_enable || !lk_synced) tx_closed_down++;
        end
        if (!rx_gate_en[k]) begin
          rx_closed[k]++;
        end
      end
      check(tx_out[Gated].valid == tx_out[Held].valid && tx_out[Gated].sof == tx_out[Held].sof,
            "TX beat valid differs");
      check(tx_out[Gated].data == tx_out[Held].data, "TX beat data differs");
      check(tx_out[Gated] == tx_out[Held], "TX link outputs differ");
      check(pm_out[Gated] == pm_out[Held], "link sleep control outputs differ");
      check(rx_out[Gated] == rx_out[Held], "RX link outputs differ");
      tx_cells += tx_out[Held].cells_tx;
      tx_sleep_cells += pm_out[Held].sleep_tx;
      rx_cells += rx_out[Held].cells_rx;
      rx_sleep_cells += rx_out[Held].sleep_rx;
      rx_silent_downs += pm_out[Held].rx_down;
      rx_downs += rx_out[Held].down;
      rx_rises += rx_out[Held].up_rise;
      rx_crc_errs += rx_out[Held].crc_err;
      rx_restarts += rx_out[Held].restart;
      tx_stage_drops += tx_out[Held].stage_drop;
      if (pm_out[Held].rx_asleep && !rx_gate_en[Gated]) rx_closed_asleep++;
      check(tx_gate_en[Held] && rx_gate_en[Held], "held link gate closed");
      check(!(g_link[Gated].rx_valid && !rx_gate_en[Gated]), "RX gate closed on a beat");
    end
  end

  // ==========================================================================
  // Host stimulus
  // ==========================================================================

  int beats_left[NumChans];
  int beat_index[NumChans];
  int gap_pct;
  bit host_on;

  function automatic mqv_axis_req_t host_beat(input int c);
    mqv_axis_req_t beat;
    beat.tvalid = 1'b1;
    for (int w = 0; w < 16; w++) beat.tdata[w*32+:32] = $urandom;
    beat.tlast = (beats_left[c] == 1);
    beat.tkeep = '1;
    if (beat.tlast) beat.tkeep = 64'hFFFF_FFFF_FFFF_FFFF >> ($urandom % 64);
    beat.tid   = '0;
    beat.tdest = 6'($urandom);
    beat.tuser = 2'($urandom);
    return beat;
  endfunction

  // Handshakes of the cycle just ended, then the next cycle's beats and
  // IBM-side readies. Like the IBM, a cell is not taken beside an end, and
  // a committed packet is appended a few cycles after its end.
  typedef struct {
    longint      taken;
    mqv_enq_ev_t ev;
  } append_t;

  append_t end_taken [NumChans] [$];
  int      chan_cells[NumChans];

  assign cell_ready = cell_ready_roll & ~end_valid[Held];
  assign end_ready  = end_ready_roll & ~append_wait;

  always @(posedge clk) begin
    if (!rst_n) begin
      axis_req        <= '0;
      cell_ready_roll <= '0;
      end_ready_roll  <= '0;
      append_wait     <= '0;
      enq_valid       <= '0;
      enq             <= '0;
      for (int c = 0; c < NumChans; c++) begin
        beats_left[c] = 0;
        chan_cells[c] = 0;
        end_taken[c].delete();
      end
    end else begin
      mqv_axis_req_t [NumChans-1:0] next_req;
      logic          [         1:0] next_enq_valid;
      mqv_enq_ev_t   [         1:0] next_enq;
      int                           lane;

      next_req = axis_req;
      for (int c = 0; c < NumChans; c++) begin
        if (axis_req[c].tvalid && axis_rsp[Held][c].tready) begin
          beats_left[c]--;
          next_req[c] = '0;
        end
        if (cell_valid[Held][c] && cell_ready[c]) chan_cells[c]++;
        if (end_valid[Held][c] && end_ready[c]) begin
          append_t app;
          app.taken    = cyc;
          app.ev       = '0;
          app.ev.voq   = pkt_end[Held][c].voq;
          app.ev.chan  = port_id_t'(c);
          app.ev.cells = 6'(chan_cells[c]);
          app.ev.slot  = pkt_end[Held][c].slot;
          if (pkt_end[Held][c].commit) end_taken[c].push_back(app);
          chan_cells[c] = 0;
        end
      end

      for (int c = 0; c < NumChans; c++) begin
        if (!next_req[c].tvalid) begin
          if (beats_left[c] == 0 && host_on && ($urandom % 100) >= gap_pct) begin
            beats_left[c] = 1 + $urandom % 24;
          end
          if (beats_left[c] != 0 && ($urandom % 100) >= gap_pct / 4) begin
            next_req[c] = host_beat(c);
          end
        end
      end
      axis_req <= next_req;

      next_enq_valid = '0;
      next_enq       = '0;
      lane           = 0;
      for (int c = 0; c < NumChans && lane < 2; c++) begin
        if (end_taken[c].size() != 0 && cyc - end_taken[c][0].taken >= 3) begin
          next_enq_valid[lane] = 1'b1;
          next_enq[lane]       = end_taken[c].pop_front().ev;
          lane++;
        end
      end
      enq_valid <= next_enq_valid;
      enq       <= next_enq;

      for (int c = 0; c < NumChans; c++) begin
        cell_ready_roll[c] <= ($urandom % 100) < 70;
        end_ready_roll[c] <= ($urandom % 100) < 80;
        append_wait[c]    <= end_taken[c].size() != 0;
      end
    end
  end

  // ==========================================================================
  // Link header stimulus
  // ==========================================================================

  // One header per link and slot on the static paths, with rows that often
  // fill a diagonal, so the engine orders discharges while strapped
  always @(posedge clk) begin
    if (!rst_n) begin
      rx_hdr_valid <= '0;
      rx_hdr       <= '0;
      row          <= '0;
    end else begin
      for (int r = 0; r < NumLinks; r++) begin
        mqv_hdr_t hdr;
        hdr       = '0;
        hdr.ctype = CellIdle;
        hdr.src   = core_id_t'(8 - r);
        hdr.dst   = '0;
        hdr.row   = (($urandom % 100) < 70) ? 8'hFF : 8'($urandom);
        rx_hdr[r]       <= hdr;
        rx_hdr_valid[r] <= synced && (int'(phase) == r % 4) && (($urandom % 10) != 0);
      end
      if (phase == 2'd2) row <= (($urandom % 100) < 70) ? 8'hFF : 8'($urandom);
    end
  end

  // ==========================================================================
  // Egress queue stimulus
  // ==========================================================================

  // Each class queue holds up to MaxPending packets. A popped head is
  // replaced at once, as a held successor is.
  int eg_pending[EgressPorts][Classes];
  bit egress_on;
  int egress_pct;
  int eg_ready_pct;

  function automatic ebm_pkt_t egress_packet();
    ebm_pkt_t pkt;
    pkt.head          = ebm_addr_t'($urandom);
    pkt.meta.cells    = pkt_cells_t'(1 + $urandom % 6);
    pkt.meta.last_len = cell_len_t'(1 + $urandom % PayloadBytes);
    pkt.meta.src      = core_id_t'($urandom);
    return pkt;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      eg_gnt_roll   <= '0;
      eg_cell_rdata <= '0;
      eg_link_rdata <= '0;
      eg_axis_rsp   <= '0;
      for (int p = 0; p < EgressPorts; p++) begin
        eg_busy[p]       <= '0;
        eg_head_valid[p] <= '0;
        eg_head[p]       <= '0;
        for (int c = 0; c < Classes; c++) eg_pending[p][c] = 0;
      end
    end else begin
      for (int p = 0; p < EgressPorts; p++) begin
        for (int c = 0; c < Classes; c++) begin
          if (eg_pop_valid[Held][p] && eg_pop_cls[Held][p] == cls_t'(c)) begin
            eg_pending[p][c]--;
            eg_head[p][c] <= egress_packet();
          end
          if (egress_on && eg_pending[p][c] < MaxPending && ($urandom % 100) < egress_pct) begin
            if (eg_pending[p][c] == 0) eg_head[p][c] <= egress_packet();
            eg_pending[p][c]++;
          end
          eg_busy[p][c]       <= eg_pending[p][c] != 0;
          eg_head_valid[p][c] <= eg_pending[p][c] != 0;
        end
        eg_gnt_roll[p] <= ($urandom % 100) < 60;
        for (int w = 0; w < PayloadBits / 32; w++) eg_cell_rdata[p][w*32+:32] <= $urandom;
        eg_link_rdata[p]      <= ebm_link_t'({$urandom, $urandom});
        eg_axis_rsp[p].tready <= ($urandom % 100) < eg_ready_pct;
      end
    end
  end

  // ==========================================================================
  // Link stimulus
  // ==========================================================================

  // A pick in slot p offers its cell from the next cycle and releases it at
  // phase 0 of slot p + 3, when the link takes the cell of slot p + 4
  int    lk_pick_pct;
  int    lk_msg_pct;
  bit    lk_sync_req;
  bit    lk_slip_req;
  bit    lk_flip_req;
  bit    lk_gap_req;
  slot_t lk_due_slot[$];
  int    lk_offers;

  always @(posedge clk) begin
    if (!rst_n) begin
      lk_synced   <= 1'b0;
      lk_phase    <= '0;
      lk_slot     <= '0;
      lk_pick     <= 1'b0;
      lk_due      <= 1'b0;
      lk_valid    <= 1'b0;
      lk_cell     <= '0;
      lk_msg      <= 1'b0;
      lk_hdr      <= '0;
      lk_req      <= '0;
      lk_gnt      <= '0;
      lk_pair_seq <= '0;
      lk_flow_seq <= '0;
      lk_flip     <= 1'b0;
      lk_gap      <= 1'b0;
      lk_offers = 0;
      lk_due_slot.delete();
    end else begin
      logic  [1:0] next_phase;
      slot_t       next_slot;
      logic        next_synced;
      logic        next_valid;

      // Slot timer, with a realign when asked
      next_synced = lk_sync_req;
      next_phase  = lk_phase;
      next_slot   = lk_slot;
      if (!next_synced) begin
        next_phase = '0;
      end else if (!lk_synced) begin
        next_phase = '0;
      end else if (lk_slip_req && lk_phase != 2'd3) begin
        next_phase  = '0;
        lk_slip_req = 1'b0;
      end else begin
        next_phase = lk_phase + 2'd1;
        if (lk_phase == 2'd3) next_slot = lk_slot + slot_t'(1);
      end
      lk_synced <= next_synced;
      lk_phase  <= next_phase;
      lk_slot   <= next_slot;

      // Offer handshake of the cycle just ended, then the next offer
      next_valid = lk_valid;
      if (lk_valid && tx_out[Held].tx_ready) begin
        lk_offers--;
        next_valid = 1'b0;
        lk_pair_seq <= lk_pair_seq + pair_seq_t'(1);
        lk_flow_seq <= lk_flow_seq + flow_seq_t'(1);
      end
      if (!next_valid && lk_offers != 0) begin
        mqv_tx_cell_t fresh;
        for (int w = 0; w < PayloadBits / 32; w++) fresh.data[w*32+:32] = $urandom;
        fresh.voq.om    = TxCore + core_id_t'(LinkId);
        fresh.voq.port  = port_id_t'($urandom);
        fresh.voq.cls   = cls_t'($urandom);
        fresh.len       = cell_len_t'(1 + $urandom % PayloadBytes);
        fresh.sop       = 1'($urandom);
        fresh.eop       = 1'($urandom);
        fresh.discharge = 1'b0;
        fresh.target    = '0;
        lk_cell <= fresh;
        next_valid = 1'b1;
      end
      lk_valid <= next_valid;

      // Picks at phase 1, releases at phase 0, messages at the slot edge
      lk_pick  <= 1'b0;
      lk_due   <= 1'b0;
      lk_msg   <= 1'b0;
      if (next_synced && next_phase == 2'd1 && lk_enable && !lk_restart &&
          ($urandom % 100) < lk_pick_pct) begin
        lk_pick <= 1'b1;
        lk_offers++;
        lk_due_slot.push_back(next_slot + slot_t'(3));
      end
      if (next_synced && next_phase == 2'd0 && lk_due_slot.size() != 0 &&
          lk_due_slot[0] == next_slot) begin
        lk_due <= 1'b1;
        void'(lk_due_slot.pop_front());
      end
      if (next_synced && next_phase == 2'd0 && ($urandom % 100) < lk_msg_pct) lk_msg <= 1'b1;

      // Piggyback fields change once a slot
      if (next_phase == 2'd3) begin
        mqv_hdr_t hdr;
        hdr = mqv_hdr_t'({$urandom, $urandom, $urandom, $urandom});
        lk_hdr <= hdr;
        for (int j = 0; j < Cfg.NumCores; j++) begin
          lk_req[j] <= mqv_credit_msg_t'($urandom);
          lk_gnt[j] <= mqv_credit_msg_t'($urandom);
        end
      end

      // A corrupted bit goes into the first beat of the next cell, and a gap
      // replaces its second beat
      if (g_link[Held].rx_sof && lk_flip) begin
        lk_flip <= 1'b0;
        lk_flip_req = 1'b0;
      end else begin
        lk_flip <= lk_flip_req;
      end
      if (g_link[Held].rx_sof && lk_gap_req) begin
        lk_gap <= 1'b1;
        lk_gap_req = 1'b0;
      end else begin
        lk_gap <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Link sequence
  // ==========================================================================

  bit lk_done;

  task automatic check_tx_closed(input string what, input longint closed_before);
    check(tx_closed[Gated] > closed_before, $sformatf("TX gate never closed in %s", what));
  endtask

  initial begin
    longint mark;
    lk_done               = 1'b0;
    lk_pwr_cfg            = MqvPwrCfgReset;
    lk_pwr_cfg.link_sleep = 1'b1;
    lk_pwr_cfg.sleep_idle = 8'd4;
    lk_pwr_cfg.wake_slots = 2'd2;
    lk_enable             = 1'b1;
    lk_restart            = 1'b0;
    lk_allowed            = 1'b0;
    lk_wake               = 1'b0;
    lk_up                 = 1'b1;
    lk_dark               = 1'b0;
    lk_pick_pct           = 0;
    lk_msg_pct            = 0;
    lk_sync_req           = 1'b0;
    lk_slip_req           = 1'b0;
    lk_flip_req           = 1'b0;
    lk_gap_req            = 1'b0;
    tx_closed_asleep      = 0;
    tx_closed_down        = 0;
    rx_closed_asleep      = 0;
    tx_cells              = 0;
    tx_sleep_cells        = 0;
    rx_cells              = 0;
    rx_sleep_cells        = 0;
    rx_silent_downs       = 0;
    rx_downs              = 0;
    rx_rises              = 0;
    rx_crc_errs           = 0;
    rx_restarts           = 0;
    tx_stage_drops        = 0;
    foreach (tx_closed[k]) tx_closed[k] = 0;
    foreach (rx_closed[k]) rx_closed[k] = 0;
    wait (rst_n === 1'b0);
    wait (rst_n === 1'b1);
    repeat (20) @(negedge clk);

    // Down before the first sync, then busy and awake
    check(tx_closed[Gated] > 0, "TX gate open before the first sync");
    lk_sync_req = 1'b1;
    lk_pick_pct = 15;
    wait_slots(100);

    // Sparse cells, so the link sleeps between them and wakes for each
    lk_allowed = 1'b1;
    lk_pick_pct = 2;
    mark = tx_closed[Gated];
    wait_slots(400);
    check_tx_closed("sparse traffic", mark);

    // No traffic: the keep-alive keeps the receiver asleep
    lk_pick_pct = 0;
    wait_slots(20);
    mark = rx_sleep_cells;
    wait_slots(300);
    check(rx_sleep_cells - mark >= 4, $sformatf(
          "%0d keep-alive cells in 300 idle slots", rx_sleep_cells - mark));
    check(rx_silent_downs == 0, "receiver down with keep-alive cells arriving");

    // Messages, then a wake cause held for a few slots
    lk_msg_pct = 3;
    wait_slots(200);
    lk_msg_pct = 0;
    lk_wake    = 1'b1;
    wait_slots(5);
    lk_wake = 1'b0;
    wait_slots(50);

    // Wake times of 0 and 1 slot with sparse cells
    lk_pwr_cfg.wake_slots = 2'd0;
    lk_pick_pct           = 2;
    mark                  = tx_closed[Gated];
    wait_slots(300);
    check_tx_closed("WAKE_SLOTS 0", mark);
    lk_pwr_cfg.wake_slots = 2'd1;
    mark                  = tx_closed[Gated];
    wait_slots(300);
    check_tx_closed("WAKE_SLOTS 1", mark);
    lk_pwr_cfg.wake_slots = 2'd2;
    lk_pick_pct           = 0;
    wait_slots(30);

    // The sender goes down while the receiver sleeps, so the sleep limit
    // takes the RX link down, and good cells bring it up again
    wait (pm_out[Held].rx_asleep);
    mark      = tx_closed_down;
    lk_enable = 1'b0;
    wait_slots(120);
    check(rx_silent_downs == 1, $sformatf("%0d sleep limit expiries", rx_silent_downs));
    check(tx_closed_down > mark, "TX gate open while the link was down");
    check(!rx_out[Held].up, "RX link up after the sleep limit");
    lk_enable = 1'b1;
    wait_slots(30);
    check(rx_out[Held].up, "RX link still down after good cells");

    // PHY down while awake, then while the receiver sleeps
    lk_allowed = 1'b0;
    wait_slots(20);
    lk_up = 1'b0;
    wait_slots(20);
    lk_up = 1'b1;
    wait_slots(30);
    check(rx_out[Held].up, "RX link still down after the PHY came back");
    // The flag falls just after a SLEEP cell and rises before the next one,
    // because a cell that ends the sleep with the flag low takes the link
    // down
    lk_allowed = 1'b1;
    wait_slots(40);
    @(posedge clk iff pm_out[Held].sleep_rx);
    lk_up = 1'b0;
    wait_slots(30);
    check(rx_out[Held].up, "RX link down on the PHY flag while asleep");
    lk_allowed = 1'b0;
    wait_slots(10);
    check(!rx_out[Held].up, "RX link up after a sleep that ended with the PHY down");
    lk_up = 1'b1;
    wait_slots(20);

    // Bad cells, one alone and two in a row, and a gap inside a cell
    lk_allowed  = 1'b0;
    lk_pick_pct = 15;
    wait_slots(10);
    lk_flip_req = 1'b1;
    wait_slots(10);
    lk_flip_req = 1'b1;
    wait_slots(1);
    lk_flip_req = 1'b1;
    wait_slots(10);
    lk_gap_req = 1'b1;
    wait_slots(20);
    lk_allowed = 1'b1;
    wait_slots(100);
    lk_pick_pct = 0;

    // RESTART cells, awake with no cell picked
    lk_allowed  = 1'b0;
    wait_slots(8);
    lk_restart = 1'b1;
    wait_slots(30);
    lk_restart = 1'b0;
    wait_slots(20);

    // A realign and a loss of sync with no cell picked
    lk_slip_req = 1'b1;
    wait_slots(10);
    lk_sync_req = 1'b0;
    wait_slots(10);
    lk_sync_req = 1'b1;
    wait_slots(30);
    lk_allowed = 1'b1;
    wait_slots(100);

    check(tx_closed_asleep > 0, "TX gate never closed in SLEEP");
    check(rx_closed_asleep > 0, "RX gate never closed while asleep");
    check(tx_cells > 50, $sformatf("only %0d DATA cells sent", tx_cells));
    check(rx_cells > 50, $sformatf("only %0d DATA cells received", rx_cells));
    check(tx_sleep_cells > 20 && rx_sleep_cells > 20, $sformatf(
          "%0d SLEEP cells sent, %0d received", tx_sleep_cells, rx_sleep_cells));
    check(rx_downs == 4 && rx_rises == 4, $sformatf(
          "%0d RX link downs and %0d rises", rx_downs, rx_rises));
    check(rx_crc_errs >= 4, $sformatf("%0d CRC errors", rx_crc_errs));
    check(rx_restarts > 0, "no RESTART cell heard");
    $display("links: TX gate closed %0d cycles (%0d in SLEEP), RX gate closed %0d (%0d asleep)",
             tx_closed[Gated], tx_closed_asleep, rx_closed[Gated], rx_closed_asleep);
    $display("links: %0d DATA cells, %0d SLEEP cells, %0d RX downs, %0d CRC errors", tx_cells,
             tx_sleep_cells, rx_downs, rx_crc_errs);
    lk_done = 1'b1;
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  task automatic wait_slots(input int slots);
    repeat (4 * slots) @(negedge clk);
  endtask

  initial begin
    passed        = 0;
    failed        = 0;
    cyc           = 0;
    engine_closed = 0;
    orders        = 0;
    cells_out     = 0;
    packets_out   = 0;
    foreach (chan_closed[c]) chan_closed[c] = 0;
    foreach (egress_closed[p]) egress_closed[p] = 0;
    egress_on    = 1'b0;
    egress_pct   = 5;
    eg_ready_pct = 80;
    cfg          = MqvRtCfgReset;
    cfg.arb_lead = 7'd20;
    arbiter_en   = 1'b1;
    synced       = 1'b0;
    host_on      = 1'b0;
    gap_pct      = 60;
    rst_n        = 1'b1;
    #1 rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (10) @(negedge clk);
    synced = 1'b1;

    // Strapped with traffic, then idle channels and egress masters close
    // their gates
    host_on = 1'b1;
    egress_on = 1'b1;
    wait_slots(400);
    host_on   = 1'b0;
    egress_on = 1'b0;
    wait_slots(100);
    foreach (chan_closed[c]) chan_closed[c] = 0;
    foreach (egress_closed[p]) egress_closed[p] = 0;
    wait_slots(50);
    for (int c = 0; c < NumChans; c++) begin
      check(chan_closed[c] == 200, $sformatf(
            "channel %0d gate closed in %0d of 200 idle cycles", c, chan_closed[c]));
    end
    for (int p = 0; p < EgressPorts; p++) begin
      check(egress_closed[p] == 200, $sformatf(
            "egress port %0d gate closed in %0d of 200 idle cycles", p, egress_closed[p]));
    end
    check(packets_out > 100, $sformatf("only %0d egress packets sent", packets_out));

    // Sparse egress packets with a slow host, so the gates open and close
    // between packets
    egress_on    = 1'b1;
    egress_pct   = 1;
    eg_ready_pct = 30;
    foreach (egress_closed[p]) egress_closed[p] = 0;
    check(engine_closed == 0, "engine gate closed while strapped");
    check(orders > 0, "no discharge ordered while strapped");

    // Strap off: the engine settles, then gets only the phase 1 and 3
    // edges. A lead change in the closed period reopens it.
    arbiter_en = 1'b0;
    host_on    = 1'b1;
    wait_slots(100);
    engine_closed = 0;
    wait_slots(100);
    check(engine_closed == 200, $sformatf(
          "engine gate closed in %0d of 200 cycles off strap", engine_closed));
    cfg.arb_lead = 7'd24;
    wait_slots(100);

    for (int p = 0; p < EgressPorts; p++) begin
      check(egress_closed[p] > 0, $sformatf("egress port %0d gate never closed", p));
    end
    egress_pct   = 20;
    eg_ready_pct = 90;

    // Strap back on, orders resume as in the held copy
    orders       = 0;
    arbiter_en   = 1'b1;
    wait_slots(300);
    check(orders > 0, "no discharge ordered after the strap came back");

    // Strap off and on again before the settling ends
    arbiter_en = 1'b0;
    wait_slots(30);
    arbiter_en = 1'b1;
    wait_slots(200);
    host_on   = 1'b0;
    egress_on = 1'b0;
    wait_slots(100);

    wait (lk_done);
    check(cells_out > 1000, $sformatf("only %0d cells written", cells_out));
    $display("cells %0d, orders in the last strapped period %0d, egress packets %0d", cells_out,
             orders, packets_out);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_mqv_clkgate failed");
    end
    $finish;
  end

endmodule
