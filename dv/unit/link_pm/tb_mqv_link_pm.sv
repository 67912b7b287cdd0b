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
  bit     depart_at  [longint];
  bit     dis_at     [longint];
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
      if (!cfg.link_sleep || !allowed || hold || !active) begin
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
    allowed       = 1'b1;
    hold          = 1'b0;
    pick          = 1'b0;
    stage         = 1'b0;
    wake          = 1'b0;
    msg           = 1'b0;
    sent_data     = 1'b0;
    rx_hdr_valid  = 1'b0;
    rx_sleep_cell = 1'b0;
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
    test_random(54, 2, 8);
    test_random(54, 3, 6);
    test_random(200, 1, 8);
    test_random(5, 2, 8);
    cfg.wake_slots = 2'd2;
    cfg.sleep_idle = 8'd8;
    test_rx();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_mqv_link_pm failed");
    $finish;
  end

endmodule
