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
  // the same inputs, and every output must match in every cycle.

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
  // replaced after a short load, as the link entry of the last cell would.
  int eg_pending[EgressPorts][Classes];
  int eg_loading[EgressPorts][Classes];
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
        for (int c = 0; c < Classes; c++) begin
          eg_pending[p][c] = 0;
          eg_loading[p][c] = 0;
        end
      end
    end else begin
      for (int p = 0; p < EgressPorts; p++) begin
        for (int c = 0; c < Classes; c++) begin
          if (eg_pop_valid[Held][p] && eg_pop_cls[Held][p] == cls_t'(c)) begin
            eg_pending[p][c]--;
            eg_loading[p][c] = 1 + $urandom % 3;
            eg_head[p][c] <= egress_packet();
          end else if (eg_loading[p][c] != 0) begin
            eg_loading[p][c]--;
          end
          if (egress_on && eg_pending[p][c] < MaxPending && ($urandom % 100) < egress_pct) begin
            if (eg_pending[p][c] == 0 && eg_loading[p][c] == 0) eg_head[p][c] <= egress_packet();
            eg_pending[p][c]++;
          end
          eg_busy[p][c]       <= eg_pending[p][c] != 0;
          eg_head_valid[p][c] <= eg_pending[p][c] != 0 && eg_loading[p][c] == 0;
        end
        eg_gnt_roll[p] <= ($urandom % 100) < 60;
        for (int w = 0; w < PayloadBits / 32; w++) eg_cell_rdata[p][w*32+:32] <= $urandom;
        eg_link_rdata[p]      <= ebm_link_t'({$urandom, $urandom});
        eg_axis_rsp[p].tready <= ($urandom % 100) < eg_ready_pct;
      end
    end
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
