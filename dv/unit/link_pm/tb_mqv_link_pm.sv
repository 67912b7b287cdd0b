// ============================================================================
// tb_mqv_link_pm.sv : link sleep and wake unit testbench
// ============================================================================

module tb_mqv_link_pm;
  import mqv_pkg::*;

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic         clk;
  logic         rst_n;
  mqv_pwr_cfg_t cfg;
  logic         slot_edge;
  logic         active;
  logic         restart;
  logic         peer_quiet;
  logic         allowed;
  logic         hold;
  logic         pick;
  logic         stage;
  logic         wake;
  logic         msg;
  logic         sent_data;
  logic         quiet;
  logic         sleep_cell;
  logic         tx_sleep;
  logic         sleep_slot;
  logic         sleep_tx;
  logic         ctrl_tx;
  logic         rx_hdr_valid;
  logic         rx_sleep_cell;
  logic         rx_asleep;
  logic         rx_down;
  logic         sleep_rx;

  mqv_link_pm dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .slot_edge_i    (slot_edge),
      .active_i       (active),
      .restart_i      (restart),
      .peer_quiet_i   (peer_quiet),
      .allowed_i      (allowed),
      .hold_i         (hold),
      .pick_i         (pick),
      .stage_i        (stage),
      .wake_i         (wake),
      .msg_i          (msg),
      .sent_data_i    (sent_data),
      .quiet_o        (quiet),
      .sleep_cell_o   (sleep_cell),
      .tx_sleep_o     (tx_sleep),
      .sleep_slot_o   (sleep_slot),
      .sleep_tx_o     (sleep_tx),
      .ctrl_tx_o      (ctrl_tx),
      .rx_hdr_valid_i (rx_hdr_valid),
      .rx_sleep_cell_i(rx_sleep_cell),
      .rx_asleep_o    (rx_asleep),
      .rx_down_o      (rx_down),
      .sleep_rx_o     (sleep_rx)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // RX link with its own sleep control, wired as in the link layer
  // ==========================================================================

  localparam core_id_t RxCore = 3'd5;
  localparam link_id_t RxLink = 3'd2;

  typedef logic [CellBits-33:0] body_t;
  typedef logic [CellBits-1:0] image_t;

  beat_t        rxl_data;
  logic         rxl_sof;
  logic         rxl_valid;
  logic         rxl_phy_up;
  logic         rxl_asleep;
  logic         rxl_silent;
  logic         rxl_cell_valid;
  mqv_rx_cell_t rxl_cell;
  logic         rxl_hdr_valid;
  logic         rxl_up;
  logic         rxl_down;
  logic         rxl_good;
  logic         rxl_sleep;

  mqv_link_rx #(
      .Cfg(MqvDefaultCfg)
  ) u_rx (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .core_id_i     (RxCore),
      .link_i        (RxLink),
      .down_crc_i    (4'd4),
      .up_good_i     (4'd2),
      .lnk_data_i    (rxl_data),
      .lnk_sof_i     (rxl_sof),
      .lnk_valid_i   (rxl_valid),
      .lnk_up_i      (rxl_phy_up),
      .asleep_i      (rxl_asleep),
      .silent_down_i (rxl_silent),
      .rx_valid_o    (rxl_cell_valid),
      .rx_o          (rxl_cell),
      .rx_hdr_valid_o(rxl_hdr_valid),
      .up_o          (rxl_up),
      .cells_rx_o    (),
      .idle_rx_o     (),
      .crc_err_o     (),
      .misroute_o    (),
      .down_o        (rxl_down),
      .restart_o     (),
      .up_rise_o     (),
      .good_o        (rxl_good),
      .sleep_rx_o    (rxl_sleep)
  );

  mqv_link_pm u_rx_pm (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .slot_edge_i    (slot_edge),
      .active_i       (1'b1),
      .restart_i      (1'b0),
      .peer_quiet_i   (1'b0),
      .allowed_i      (1'b0),
      .hold_i         (1'b0),
      .pick_i         (1'b0),
      .stage_i        (1'b0),
      .wake_i         (1'b0),
      .msg_i          (1'b0),
      .sent_data_i    (1'b0),
      .quiet_o        (),
      .sleep_cell_o   (),
      .tx_sleep_o     (),
      .sleep_slot_o   (),
      .sleep_tx_o     (),
      .ctrl_tx_o      (),
      .rx_hdr_valid_i (rxl_good),
      .rx_sleep_cell_i(rxl_sleep),
      .rx_asleep_o    (rxl_asleep),
      .rx_down_o      (rxl_silent),
      .sleep_rx_o     ()
  );

  // Reference CRC over bytes, as zlib computes it
  logic   [31:0] crc_table [256];
  longint        rx_cyc;
  longint        rx_downs;
  longint        rx_down_at;
  longint        rx_hdrs;
  longint        rx_datas;
  mqv_cell_type_e rx_last_type;

  function automatic void build_crc_table();
    logic [31:0] value;
    for (int i = 0; i < 256; i++) begin
      value = 32'(i);
      for (int k = 0; k < 8; k++) value = value[0] ? (value >> 1) ^ 32'hEDB88320 : value >> 1;
      crc_table[i] = value;
    end
  endfunction

  function automatic logic [31:0] zlib_crc(body_t body);
    logic [31:0] state = 32'hFFFFFFFF;
    for (int i = 0; i < CrcByteOffset; i++) begin
      state = crc_table[state[7:0]^body[8*i+:8]] ^ (state >> 8);
    end
    return ~state;
  endfunction

  always @(posedge clk) begin
    rx_cyc++;
    if (rst_n && rxl_down) begin
      rx_downs++;
      rx_down_at = rx_cyc;
    end
    if (rst_n && rxl_hdr_valid) begin
      rx_hdrs++;
      rx_last_type = rxl_cell.hdr.ctype;
    end
    if (rst_n && rxl_cell_valid) rx_datas++;
  end

  // One cell on the static path into the RX link. The PHY flag is up_last
  // with the last beat and for hold cycles after it, then up_after. Returns
  // the cycle count at the edge that takes the last beat.
  task automatic rx_send(input mqv_cell_type_e kind, input bit up_last, input int hold,
                         input bit up_after, output longint last_at);
    mqv_hdr_t hdr;
    payload_t data;
    body_t    body;
    image_t   image;
    hdr       = '0;
    hdr.ctype = kind;
    hdr.src   = core_id_t'(RxCore - core_id_t'(RxLink));
    hdr.dst   = RxCore;
    data      = '0;
    if (kind == CellData) begin
      hdr.len = 8'(PayloadBytes);
      hdr.sop = 1'b1;
      hdr.eop = 1'b1;
      for (int w = 0; w < PayloadBits / 32; w++) data[32*w+:32] = $urandom;
    end
    body  = {data, hdr};
    image = {zlib_crc(body), body};
    for (int b = 0; b < SlotBeats; b++) begin
      @(negedge clk);
      rxl_valid = 1'b1;
      rxl_sof   = (b == 0);
      rxl_data  = image[BeatBits*b+:BeatBits];
      if (b == SlotBeats - 1) rxl_phy_up = up_last;
    end
    @(posedge clk);
    last_at = rx_cyc;
    @(negedge clk);
    rxl_valid = 1'b0;
    rxl_sof   = 1'b0;
    repeat (hold) @(negedge clk);
    rxl_phy_up = up_after;
  endtask

  // UP_GOOD good cells with the PHY flag high bring the link up again
  task automatic rx_bring_up();
    longint last_at;
    for (int n = 0; n < 2; n++) rx_send(CellIdle, 1, 0, 1, last_at);
    repeat (8) @(negedge clk);
    check(rxl_up && !rxl_asleep, "RX: link up again after UP_GOOD cells");
  endtask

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
      if (failed <= 20) $display("FAIL slot %0d: %s", slot, what);
    end
  endfunction

  // ==========================================================================
  // Slot model
  // ==========================================================================

  // Slots are those that the TX link sends, one ahead of the core slot. A
  // pick in slot p departs in slot p + 3 and a staged discharge in slot
  // p + 5. Each slot is one edge cycle and three more.
  longint slot;
  bit     depart_at       [longint];
  bit     dis_at          [longint];
  bit     pick_rate_on;
  int     pick_pct;
  int     stage_pct;
  longint asleep_slots;
  longint slots_seen;
  longint sleep_cells;
  longint ctrl_cells;
  longint wake_slot;
  bit     was_asleep;
  bit     prev_sleep;
  int     sleep_run;
  int     sleep_run_max;
  bit     edge_quiet;
  bit     edge_sleep_cell;

  function automatic int wake_eff();
    return (cfg.wake_slots > 2) ? 2 : int'(cfg.wake_slots);
  endfunction

  task automatic one_slot(input bit do_pick, input bit do_stage);
    // Phase 0: the edge
    @(negedge clk);
    slot_edge = 1'b1;
    stage     = do_stage;
    pick      = 1'b0;
    sent_data = depart_at.exists(slot);
    @(posedge clk);
    #1;
    // Phases 1 to 3, the pick in phase 2
    @(negedge clk);
    slot_edge = 1'b0;
    stage     = 1'b0;
    sent_data = 1'b0;
    @(negedge clk);
    pick = do_pick;
    @(negedge clk);
    pick = 1'b0;
    if (do_pick) depart_at[slot+3] = 1;
    if (do_stage) dis_at[slot+5] = 1;
    slot++;
  endtask

  // Checks at each edge, before the DUT moves
  always @(posedge clk) begin
    if (rst_n && slot_edge) begin
      slots_seen++;
      if (depart_at.exists(slot) && active) begin
        check(!quiet && !sleep_cell, $sformatf("departure in slot %0d meets a quiet link", slot));
        // A wake for this cell started exactly WAKE_SLOTS before it
        if (wake_slot >= 0 && was_asleep) begin
          check(slot - wake_slot >= wake_eff(), $sformatf(
                "departure %0d only %0d slots after the wake", slot, slot - wake_slot));
        end
      end
      if (dis_at.exists(slot) && active) begin
        check(!quiet && !sleep_cell, $sformatf("discharge slot %0d meets a quiet link", slot));
      end
      if (!cfg.link_sleep || !allowed || hold || !active || restart || peer_quiet) begin
        check(!sleep_cell, "SLEEP cell while sleep is not allowed");
      end
      check(tx_sleep == sleep_slot, "lnk_tx_sleep_o and the slot count agree at the edge");
      if (tx_sleep) begin
        asleep_slots++;
        sleep_run++;
        if (sleep_run > sleep_run_max) sleep_run_max = sleep_run;
      end else begin
        sleep_run = 0;
      end
      if (sleep_cell) sleep_cells++;
      if (ctrl_tx) ctrl_cells++;
      edge_quiet      = quiet;
      edge_sleep_cell = sleep_cell;
      if (prev_sleep && !tx_sleep) wake_slot = slot;
      if (!tx_sleep && !quiet) was_asleep = 0;
      if (tx_sleep) was_asleep = 1;
      prev_sleep = tx_sleep;
    end
    if (rst_n && !slot_edge) begin
      check(tx_sleep == (dut.state_q == 2'd1), "lnk_tx_sleep_o held through the slot");
    end
  end

  task automatic run_slots(input int n);
    repeat (n) begin
      bit do_pick;
      do_pick = pick_rate_on && (($urandom % 1000) < pick_pct);
      one_slot(do_pick, pick_rate_on && (($urandom % 10000) < stage_pct));
    end
  endtask

  task automatic stats_clear();
    asleep_slots  = 0;
    slots_seen    = 0;
    sleep_cells   = 0;
    ctrl_cells    = 0;
    sleep_run_max = 0;
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic test_idle_sleep();
    int first;
    stats_clear();
    cfg.link_sleep = 1'b1;
    first = -1;
    for (int s = 0; s < 40; s++) begin
      one_slot(0, 0);
      if (first < 0 && sleep_cells != 0) first = s;
    end
    check(first == int'(cfg.sleep_idle), $sformatf(
          "idle link sends its SLEEP cell after %0d slots, SLEEP_IDLE %0d", first, cfg.sleep_idle));
    check(tx_sleep, "idle link asleep");

    // The keep-alive renews the sleep every 64 slots plus the wake
    stats_clear();
    run_slots(1000);
    check(sleep_run_max == 64, $sformatf("longest sleep %0d slots", sleep_run_max));
    check(sleep_cells >= 1000 / (64 + 1 + 2) - 1 && sleep_cells <= 1000 / (64 + 1 + 2) + 1,
          $sformatf("%0d keep-alive SLEEP cells in 1000 slots", sleep_cells));
    check(ctrl_cells == 0, "keep-alive cells are not control cells");
  endtask

  // One pick on a sleeping link: lnk_tx_sleep_o falls exactly WAKE_SLOTS
  // slots before the departure, and a WAKE_SLOTS of 3 acts as 2
  task automatic test_wake_for_data(input int wake_slots);
    longint depart;
    longint fall;
    cfg.wake_slots = 2'(wake_slots);
    run_slots(20);
    check(tx_sleep, "asleep before the pick");
    one_slot(1, 0);
    depart = slot + 2;
    fall   = -1;
    while (slot <= depart + 1) begin
      if (fall < 0 && !tx_sleep) fall = slot - 1;
      one_slot(0, 0);
    end
    check(fall == depart - wake_eff() || (wake_slots == 0 && fall == depart), $sformatf(
          "WAKE_SLOTS %0d: sleep fell in slot %0d for departure %0d", wake_slots, fall, depart));
  endtask

  task automatic test_not_allowed();
    run_slots(20);
    check(tx_sleep, "asleep before the level is crossed");
    allowed = 1'b0;
    one_slot(0, 0);
    one_slot(0, 0);
    check(!tx_sleep, "load above the level wakes the link");
    stats_clear();
    run_slots(100);
    check(sleep_cells == 0 && asleep_slots == 0, "no sleep above the level");
    allowed = 1'b1;
    hold    = 1'b1;
    run_slots(100);
    check(sleep_cells == 0, "no sleep with the hold bit");
    hold = 1'b0;
    run_slots(20);
    check(tx_sleep, "asleep once the hold is cleared");
  endtask

  task automatic test_control_wake();
    run_slots(30);
    stats_clear();
    @(negedge clk);
    wake = 1'b1;
    one_slot(0, 0);
    wake = 1'b0;
    run_slots(wake_eff() + 1);
    check(!tx_sleep && !quiet, "control wake: awake");
    run_slots(20);
    check(tx_sleep, "control wake: asleep again");
    check(ctrl_cells == int'(cfg.sleep_idle) + 1, $sformatf(
          "control wake: %0d dedicated control cells, SLEEP_IDLE %0d", ctrl_cells,
          cfg.sleep_idle));
  endtask

  // A waiting message wakes the link for one SLEEP cell, which carries it
  // and counts as a dedicated control cell
  task automatic test_message_wake();
    int awake;
    run_slots(30);
    stats_clear();
    @(negedge clk);
    msg = 1'b1;
    one_slot(0, 0);
    awake = 0;
    for (int s = 0; s < wake_eff() + 1; s++) begin
      if (sleep_cells != 0) msg = 1'b0;
      one_slot(0, 0);
    end
    msg = 1'b0;
    check(sleep_cells == 1, $sformatf("message wake: %0d SLEEP cells", sleep_cells));
    check(ctrl_cells == 1, $sformatf("message wake: %0d dedicated control cells", ctrl_cells));
    one_slot(0, 0);
    check(tx_sleep, "message wake: asleep again after its SLEEP cell");
    run_slots(10);
    check(ctrl_cells == 1, "message wake: no further control cell");
  endtask

  // A lone DATA cell in slot d on an awake link: IDLE cells in slots d + 1
  // to d + SLEEP_IDLE and the SLEEP cell in slot d + SLEEP_IDLE + 1
  task automatic test_idle_after_data(input int idle);
    longint depart;
    longint sleep_at;
    longint idle_cells;
    int     need;
    string  what;
    need           = (idle == 0) ? 1 : idle;
    cfg.sleep_idle = 8'(idle);

    // Awake and without idle slots before the pick
    allowed = 1'b0;
    run_slots(4);
    allowed = 1'b1;
    one_slot(1, 0);
    depart     = slot + 2;
    sleep_at   = -1;
    idle_cells = 0;
    while (slot <= depart + need + 2) begin
      one_slot(0, 0);
      if (sleep_at < 0 && edge_sleep_cell) sleep_at = slot - 1;
      if (sleep_at < 0 && slot - 1 > depart && !edge_quiet) idle_cells++;
    end
    what = $sformatf("SLEEP_IDLE %0d: DATA in slot %0d, %0d IDLE cells after it", idle, depart,
                     idle_cells);
    check(sleep_at == depart + need + 1 && idle_cells == need, $sformatf(
          "%s, SLEEP cell in slot %0d", what, sleep_at));
    check(tx_sleep, $sformatf("SLEEP_IDLE %0d: asleep after the DATA cell", idle));
  endtask

  // Every link is woken before the wake time changes
  task automatic test_random(input int permille, input int wake_slots, input int idle);
    allowed = 1'b0;
    run_slots(8);
    allowed = 1'b1;
    cfg.wake_slots = 2'(wake_slots);
    cfg.sleep_idle = 8'(idle);
    pick_rate_on   = 1;
    pick_pct       = permille;
    stage_pct      = 20;
    stats_clear();
    run_slots(20_000);
    pick_rate_on = 0;
    $display("picks %0d per 1000 slots, WAKE_SLOTS %0d, SLEEP_IDLE %0d: asleep %0.1f%%", permille,
             wake_slots, idle, 100.0 * real'(asleep_slots) / real'(slots_seen));
  endtask

  task automatic test_rx();
    // A SLEEP cell makes the receiver asleep, any cell wakes it
    @(negedge clk);
    rx_hdr_valid  = 1'b1;
    rx_sleep_cell = 1'b1;
    @(negedge clk);
    rx_hdr_valid  = 1'b0;
    rx_sleep_cell = 1'b0;
    check(rx_asleep, "receiver asleep after a SLEEP cell");
    run_slots(10);
    @(negedge clk);
    rx_hdr_valid = 1'b1;
    @(negedge clk);
    rx_hdr_valid = 1'b0;
    check(!rx_asleep, "a cell ends the receiver's sleep");

    // 80 slots of silence take the link down once
    @(negedge clk);
    rx_hdr_valid  = 1'b1;
    rx_sleep_cell = 1'b1;
    @(negedge clk);
    rx_hdr_valid  = 1'b0;
    rx_sleep_cell = 1'b0;
    begin
      int downs;
      int at;
      downs = 0;
      at    = -1;
      for (int s = 0; s < 100; s++) begin
        for (int c = 0; c < 4; c++) begin
          @(negedge clk);
          slot_edge = (c == 0);
          #1;
          if (rx_down) begin
            downs++;
            at = s;
          end
        end
      end
      slot_edge = 1'b0;
      check(downs == 1 && at == 79, $sformatf("silence: %0d downs, at slot %0d", downs, at));
      check(!rx_asleep, "receiver awake after the silence limit");
    end
  endtask

  // A quiet period toward the peer keeps the link out of SLEEP from the
  // first edge after the restart to its end. Every IDLE cell of it is a
  // dedicated control cell, and the link sleeps SLEEP_IDLE slots later.
  task automatic test_quiet_hold();
    localparam int QuietSlots = 3 * 64;
    cfg.wake_slots = 2'd2;
    run_slots(30);
    check(tx_sleep, "quiet hold: asleep before the restart");
    stats_clear();
    wake       = 1'b1;
    peer_quiet = 1'b1;
    one_slot(0, 0);
    wake = 1'b0;
    check(!tx_sleep && quiet, "quiet hold: WAKE from the first edge after the restart");
    run_slots(QuietSlots - 1);
    check(asleep_slots == 0 && sleep_cells == 0, $sformatf(
          "quiet hold: %0d slots asleep and %0d SLEEP cells in the quiet period", asleep_slots,
          sleep_cells));
    check(ctrl_cells == QuietSlots - wake_eff(), $sformatf(
          "quiet hold: %0d dedicated control cells in %0d slots", ctrl_cells, QuietSlots));
    stats_clear();
    peer_quiet = 1'b0;
    run_slots(int'(cfg.sleep_idle) + 2);
    check(sleep_cells == 1 && tx_sleep, "quiet hold: asleep SLEEP_IDLE slots after the period");
    check(ctrl_cells == int'(cfg.sleep_idle) + 1, $sformatf(
          "quiet hold: %0d control cells after the period", ctrl_cells));
  endtask

  // A RESTART run that finds the link in SLEEP or WAKE starts its cells
  // once the link has spent WAKE_SLOTS slots in WAKE. The run starts lead
  // slots after the wake of the outage (0: at the same edge).
  task automatic test_restart_wake(input int wake_slots, input int lead);
    longint fall;
    longint first;
    longint expect_first;
    string  what;
    what = $sformatf("restart, WAKE_SLOTS %0d, run %0d slots after the wake", wake_slots, lead);
    cfg.wake_slots = 2'(wake_slots);
    run_slots(30);
    check(tx_sleep, {what, ": asleep before the outage"});
    stats_clear();
    fall  = -1;
    first = -1;
    wake       = 1'b1;
    peer_quiet = 1'b1;
    for (int s = 0; s < 12 && first < 0; s++) begin
      restart = (s >= lead);
      one_slot(0, 0);
      wake = 1'b0;
      if (fall < 0 && !tx_sleep) fall = slot - 1;
      if (restart && !quiet) first = slot - 1;
    end
    expect_first = fall + ((wake_eff() > lead) ? wake_eff() : lead);
    check(first == expect_first, $sformatf(
          "%s: sleep output fell in slot %0d, first RESTART slot %0d, expected %0d", what, fall,
          first, expect_first));
    run_slots(10);
    check(!quiet && !tx_sleep, {what, ": awake through the run"});
    // Only the IDLE cells before the run are control cells
    check(ctrl_cells == ((lead > wake_eff()) ? lead - wake_eff() : 0), $sformatf(
          "%s: %0d control cells", what, ctrl_cells));
    restart = 1'b0;
    run_slots(2);
    peer_quiet = 1'b0;
    run_slots(int'(cfg.sleep_idle) + 2);
    check(tx_sleep, {what, ": asleep after the quiet period"});
  endtask

  // A cell that ends an RX sleep is taken, and a low PHY flag with its last
  // beat takes the link down once, for SLEEP, IDLE and DATA cells alike
  task automatic test_rx_wake_low();
    longint last_at;
    longint downs;
    longint hdrs;
    longint datas;
    mqv_cell_type_e kinds[3] = '{CellSleep, CellIdle, CellData};
    rxl_phy_up = 1'b1;
    repeat (4) @(negedge clk);
    check(rxl_up && !rxl_asleep, "RX: link up and awake at the start");

    // The flag is ignored from the third cycle after the SLEEP cell, and a
    // cell with it high ends the sleep without a down
    downs = rx_downs;
    rx_send(CellSleep, 1, 2, 0, last_at);
    repeat (40) @(negedge clk);
    check(rxl_asleep && rxl_up, "RX: PHY flag low while asleep takes the link down");
    rxl_phy_up = 1'b1;
    repeat (4) @(negedge clk);
    rx_send(CellIdle, 1, 0, 1, last_at);
    repeat (8) @(negedge clk);
    check(rx_downs == downs && rxl_up && !rxl_asleep, "RX: a cell with the flag high ends the sleep");

    foreach (kinds[k]) begin
      for (int after = 0; after < 2; after++) begin
        string what;
        what = $sformatf("RX: %s cell ends a sleep with the flag low, %s after it",
                         kinds[k].name(), after ? "high" : "low");
        rx_send(CellSleep, 1, 2, 0, last_at);
        repeat (12) @(negedge clk);
        check(rxl_asleep, {what, ": not asleep before the cell"});
        downs = rx_downs;
        hdrs  = rx_hdrs;
        datas = rx_datas;
        rx_send(kinds[k], 0, 0, 1'(after), last_at);
        repeat (12) @(negedge clk);
        check(rx_downs == downs + 1, $sformatf("%s: %0d downs", what, rx_downs - downs));
        check(rx_downs == downs || (rx_down_at > last_at && rx_down_at <= last_at + 4), $sformatf(
              "%s: down %0d cycles after the last beat", what, rx_down_at - last_at));
        check(!rxl_up, {what, ": link still up"});
        check(rx_hdrs == hdrs + 1 && rx_last_type == kinds[k], {what, ": cell not taken"});
        check(rx_datas == datas + (kinds[k] == CellData), {what, ": DATA cell not delivered"});
        check(rxl_asleep == (kinds[k] == CellSleep), {what, ": sleep state after the cell"});
        rxl_phy_up = 1'b1;
        rx_bring_up();
      end
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    passed        = 0;
    failed        = 0;
    slot          = 0;
    wake_slot     = -1;
    was_asleep    = 0;
    prev_sleep    = 0;
    sleep_run     = 0;
    pick_rate_on  = 0;
    cfg           = MqvPwrCfgReset;
    slot_edge     = 1'b0;
    active        = 1'b1;
    restart       = 1'b0;
    peer_quiet    = 1'b0;
    allowed       = 1'b1;
    hold          = 1'b0;
    pick          = 1'b0;
    stage         = 1'b0;
    wake          = 1'b0;
    msg           = 1'b0;
    sent_data     = 1'b0;
    rx_hdr_valid  = 1'b0;
    rx_sleep_cell = 1'b0;
    rxl_data      = '0;
    rxl_sof       = 1'b0;
    rxl_valid     = 1'b0;
    rxl_phy_up    = 1'b1;
    rx_cyc        = 0;
    rx_downs      = 0;
    rx_down_at    = -1;
    rx_hdrs       = 0;
    rx_datas      = 0;
    rx_last_type  = CellIdle;
    build_crc_table();
    stats_clear();
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Link sleep off by default
    run_slots(50);
    check(sleep_cells == 0 && !tx_sleep, "no sleep with PWR_CTRL.link_sleep 0");

    test_idle_sleep();
    for (int w = 0; w < 4; w++) test_wake_for_data(w);
    cfg.wake_slots = 2'd2;
    test_not_allowed();
    test_control_wake();
    test_message_wake();
    for (int n = 0; n < 10; n++) test_idle_after_data(n);
    test_random(54, 2, 8);
    test_random(54, 3, 6);
    test_random(200, 1, 8);
    test_random(5, 2, 8);
    cfg.wake_slots = 2'd2;
    cfg.sleep_idle = 8'd8;
    test_rx();
    test_quiet_hold();
    for (int w = 0; w < 4; w++) test_restart_wake(w, 0);
    test_restart_wake(2, 1);
    test_restart_wake(2, 3);
    cfg.wake_slots = 2'd2;
    test_rx_wake_low();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_mqv_link_pm failed");
    $finish;
  end

endmodule

