// ============================================================================
// tb_mqv_restart.sv : per-peer restart unit testbench
// ============================================================================

module tb_mqv_restart;
  import mqv_pkg::*;

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int NumCores = 8;
  localparam int NumLinks = 8;
  localparam int CoreId = 3;
  localparam int MaxCycles = 400000;
  localparam int MaxReports = 40;
  localparam int MinQuiet = 81;
  localparam int CopySlots = 3;

  localparam logic [11:0] AddrQuiet = 12'h0E8;
  localparam int SrcBase = 'hC40;
  localparam int SrcStep = 'h20;
  localparam int RestartOffset = 'h08;
  localparam int HeardOffset = 'h10;

  // ==========================================================================
  // Clock, checks and watchdog
  // ==========================================================================

  logic        clk = 1'b0;
  longint      cyc = 0;
  int unsigned n_pass = 0;
  int unsigned n_fail = 0;

  always #1 clk = ~clk;

  function automatic void fail(string msg);
    n_fail++;
    if (n_fail <= MaxReports) $display("[%0d] FAIL %s", cyc, msg);
  endfunction

  `define CHECK(cond, msg) \
    if (cond) n_pass++; \
    else fail($sformatf msg);

  always @(posedge clk) begin
    if (cyc > MaxCycles) begin
      $display("[%0d] FAIL watchdog expired", cyc);
      $display("%0d passed, %0d failed", n_pass, n_fail + 1);
      $fatal(1, "tb_mqv_restart watchdog");
    end
  end

  // ==========================================================================
  // Device under test and the power registers that count its events
  // ==========================================================================

  logic                         rst_n;
  logic                         arbiter_en;
  logic                         synced;
  logic          [         1:0] phase;
  logic          [         5:0] max_lat;
  logic          [NumLinks-1:0] restart_rx;
  logic          [NumLinks-1:0] rx_up_rise;
  logic          [NumLinks-1:0] rx_up;
  logic          [NumCores-1:0] peer_restart;
  logic          [NumCores-1:0] peer_quiet;
  logic          [NumLinks-1:0] tx_restart;
  logic                         tx_restart_busy;
  logic          [NumCores-1:0] restart_ev;
  logic          [NumCores-1:0] restart_rx_ev;

  logic          [        11:0] reg_addr;
  logic          [        31:0] reg_wdata;
  logic                         reg_write;
  logic                         reg_read;
  logic                         reg_apply;
  mqv_pwr_cfg_t                 pwr_cfg;
  mqv_clk_hold_t                pwr_hold;
  mqv_pwr_ev_t                  pwr_ev;
  logic                         reg_hit;
  logic          [        31:0] reg_rdata;

  mqv_restart #(
      .Cfg(MqvDefaultCfg)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .core_id_i        (core_id_t'(CoreId)),
      .arbiter_en_i     (arbiter_en),
      .synced_i         (synced),
      .phase_i          (phase),
      .quiet_i          (pwr_cfg.quiet),
      .max_lat_i        (max_lat),
      .restart_rx_i     (restart_rx),
      .rx_up_rise_i     (rx_up_rise),
      .rx_up_i          (rx_up),
      .peer_restart_o   (peer_restart),
      .peer_quiet_o     (peer_quiet),
      .tx_restart_o     (tx_restart),
      .tx_restart_busy_o(tx_restart_busy),
      .restart_ev_o     (restart_ev),
      .restart_rx_ev_o  (restart_rx_ev)
  );

  always_comb begin
    pwr_ev            = '0;
    pwr_ev.restart    = restart_ev;
    pwr_ev.restart_rx = restart_rx_ev;
  end

  mqv_regs_pwr #(
      .Cfg(MqvDefaultCfg)
  ) u_regs (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .addr_i  (reg_addr),
      .wdata_i (reg_wdata),
      .write_i (reg_write),
      .read_i  (reg_read),
      .apply_i (reg_apply),
      .cfg_o   (pwr_cfg),
      .hold_o  (pwr_hold),
      .status_i('0),
      .ev_i    (pwr_ev),
      .hit_o   (reg_hit),
      .rdata_o (reg_rdata)
  );

  // ==========================================================================
  // Stimulus, applied at the falling edge
  // ==========================================================================

  // Every input changes at the falling edge, so that the model and the DUT
  // see the same values at the rising edge
  longint                sync_at;
  logic   [NumLinks-1:0] heard_req;
  logic   [NumLinks-1:0] rise_req;
  logic   [NumLinks-1:0] up_req;
  logic                  arbiter_req;
  logic   [         5:0] max_lat_req;

  always @(negedge clk) begin
    if (!rst_n || sync_at < 0 || cyc < sync_at) begin
      synced = 1'b0;
      phase  = '0;
    end else begin
      synced = 1'b1;
      phase  = 2'((cyc - sync_at) % 4);
    end
    restart_rx = heard_req;
    rx_up_rise = rise_req;
    rx_up      = up_req;
    arbiter_en = arbiter_req;
    max_lat    = max_lat_req;
    heard_req  = '0;
    rise_req   = '0;
  end

  // ==========================================================================
  // Model, written from the quiet and RESTART rules
  // ==========================================================================

  // Slot numbers count from the slot of the first sync pulse. A quiet period
  // that starts in slot s runs through slot s + Q. A link sends RESTART in
  // the slots whose cell it takes while the run lasts, and the unit asks for
  // it at phase 0 of the slot before.
  logic        sync_done;
  int          quiet_end     [NumCores];
  int          send_from     [NumLinks];
  int          send_last     [NumLinks];
  int          busy_end      [NumLinks];
  logic        exp_restart   [NumCores];
  logic        exp_new       [NumCores];
  logic        exp_heard     [NumCores];
  int unsigned periods       [NumCores];
  int unsigned heard_count   [NumCores];
  int unsigned restart_cells;
  int unsigned repeats;
  logic        up_prev       [NumLinks];
  logic        down_held     [NumCores];

  function automatic int quiet_len();
    int q;
    q = MinQuiet;
    if (int'(pwr_cfg.quiet) > q) q = int'(pwr_cfg.quiet);
    if (2 * int'(max_lat) + 4 > q) q = 2 * int'(max_lat) + 4;
    return q;
  endfunction

  // A link-up period ends as long after its first RESTART slot as a reset
  // period does
  function automatic int link_extra();
    return arbiter_en ? CopySlots : 1;
  endfunction

  function automatic int slot_now();
    return (sync_at < 0 || cyc < sync_at) ? -1 : int'((cyc - sync_at) / 4);
  endfunction

  function automatic logic model_quiet(int x);
    return !sync_done || slot_now() <= quiet_end[x] || down_held[x];
  endfunction

  function automatic void reset_model();
    sync_done = 1'b0;
    foreach (quiet_end[x]) begin
      quiet_end[x]   = -1;
      exp_restart[x] = 1'b0;
      exp_new[x]     = 1'b0;
      exp_heard[x]   = 1'b0;
      periods[x]     = 0;
      heard_count[x] = 0;
      down_held[x]   = 1'b0;
    end
    foreach (send_from[l]) begin
      up_prev[l]   = 1'b1;
      send_from[l] = 0;
      send_last[l] = -1;
      busy_end[l]  = -1;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_model();
      `CHECK(peer_restart == '0 && restart_ev == '0 && restart_rx_ev == '0, ("events in reset"))
    end else begin
      int   t;
      int   q;
      logic busy;
      t = slot_now();
      q = quiet_len();

      // Outputs of this cycle
      busy = !sync_done;
      for (int l = 0; l < NumLinks; l++) if (t <= busy_end[l]) busy = 1'b1;
      `CHECK(tx_restart_busy == busy, ("busy %0b, expected %0b", tx_restart_busy, busy))
      for (int x = 0; x < NumCores; x++) begin
        `CHECK(peer_restart[x] == exp_restart[x],
               ("peer %0d restart %0b, expected %0b", x, peer_restart[x], exp_restart[x]))
        `CHECK(
            peer_quiet[x] == model_quiet(x),
            ("peer %0d quiet %0b, expected %0b (slot %0d, end %0d)", x, peer_quiet[x], model_quiet(x
            ), t, quiet_end[x]))
        `CHECK(restart_ev[x] == exp_new[x],
               ("peer %0d RSQ_RESTART event %0b, expected %0b", x, restart_ev[x], exp_new[x]))
        `CHECK(
            restart_rx_ev[x] == exp_heard[x],
            ("peer %0d LNK_RESTART_RX event %0b, expected %0b", x, restart_rx_ev[x], exp_heard[x]))
        exp_restart[x] = 1'b0;
        exp_new[x]     = 1'b0;
        exp_heard[x]   = 1'b0;
      end
      if (synced && phase == 2'd0) begin
        for (int l = 0; l < NumLinks; l++) begin
          logic send;
          send = !sync_done || (t >= send_from[l] && t <= send_last[l]);
          `CHECK(
              tx_restart[l] == send,
              ("link %0d RESTART select %0b, expected %0b in slot %0d", l, tx_restart[l], send, t))
          if (send) restart_cells++;
        end
      end

      // Events of this cycle. Peer x is heard on RX link (i - x) mod 8 and
      // reached on TX link (x - i) mod 8.
      for (int r = 0; r < NumLinks; r++) begin
        logic fall;
        fall = up_prev[r] && !rx_up[r];
        if (restart_rx[r] || rx_up_rise[r] || fall) begin
          int x;
          x = (CoreId - r + NumCores) % NumCores;
          exp_restart[x] = 1'b1;
          if (!model_quiet(x)) begin
            exp_new[x] = 1'b1;
            periods[x]++;
          end else if (sync_done) begin
            repeats++;
          end
          if (restart_rx[r]) begin
            exp_heard[x] = 1'b1;
            heard_count[x]++;
          end
          if (t + q > quiet_end[x]) quiet_end[x] = t + q;
          if (rx_up_rise[r] && t + q + link_extra() > quiet_end[x])
            quiet_end[x] = t + q + link_extra();
          if (rx_up_rise[r]) begin
            int l;
            l = (x - CoreId + NumLinks) % NumLinks;
            send_from[l] = arbiter_en ? t + CopySlots : t + 1;
            send_last[l] = t + q - 1;
            busy_end[l] = t + q;
          end
        end
      end

      // A down link holds its pair quiet, one cycle behind the link
      for (int r = 0; r < NumLinks; r++) begin
        down_held[(CoreId-r+NumCores)%NumCores] = !rx_up[r];
        up_prev[r] = rx_up[r];
      end

      // The first sync pulse starts the core's own period on every link
      if (synced && !sync_done) begin
        sync_done = 1'b1;
        for (int x = 0; x < NumCores; x++) quiet_end[x] = t + q;
        for (int l = 0; l < NumLinks; l++) begin
          send_from[l] = t;
          send_last[l] = t + q - 1;
          busy_end[l]  = t + q;
        end
      end
    end
    cyc++;
  end

  // ==========================================================================
  // Sequence helpers
  // ==========================================================================

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_slots(int n);
    wait_cycles(4 * n);
  endtask

  task automatic wait_phase(int p);
    @(posedge clk);
    while (!synced || int'(phase) != p) @(posedge clk);
  endtask

  // One register access, set up at the falling edge
  task automatic reg_write_quiet(int value);
    @(negedge clk);
    reg_addr  = AddrQuiet;
    reg_wdata = 32'(value);
    reg_write = 1'b1;
    @(negedge clk);
    reg_write = 1'b0;
    reg_apply = 1'b1;
    @(negedge clk);
    reg_apply = 1'b0;
    `CHECK(int'(pwr_cfg.quiet) == value, ("QUIET %0d not applied", value))
  endtask

  task automatic read_counter(int addr, output int unsigned value);
    @(negedge clk);
    reg_addr = 12'(addr);
    reg_read = 1'b1;
    @(posedge clk);
    value = reg_rdata;
    @(negedge clk);
    reg_read = 1'b0;
  endtask

  // Heard RESTART from peer x, or RX link toward x up again
  task automatic hear(int x);
    heard_req[(CoreId-x+NumLinks)%NumLinks] = 1'b1;
  endtask

  task automatic link_up(int x);
    rise_req[(CoreId-x+NumLinks)%NumLinks] = 1'b1;
  endtask

  // RX link toward x down, and up again with its rise
  task automatic link_down(int x);
    up_req[(CoreId-x+NumLinks)%NumLinks] = 1'b0;
  endtask

  task automatic link_back(int x);
    up_req[(CoreId-x+NumLinks)%NumLinks]   = 1'b1;
    rise_req[(CoreId-x+NumLinks)%NumLinks] = 1'b1;
  endtask

  // Whole slots of peer x's quiet period after the slot of the event, which
  // is a link-up on a core that is not the arbiter
  task automatic measure_quiet(int x, int quiet);
    int expected;
    int slots;
    expected = quiet + 1;
    wait_phase(1);
    link_up(x);
    wait_phase(0);
    slots = 0;
    while (peer_quiet[x]) begin
      wait_slots(1);
      slots++;
    end
    `CHECK(slots == expected,
           ("peer %0d quiet for %0d slots after its event slot, expected %0d", x, slots, expected))
  endtask

  task automatic check_counters();
    for (int x = 0; x < NumCores; x++) begin
      int unsigned value;
      read_counter(SrcBase + SrcStep * x + RestartOffset, value);
      `CHECK(value == periods[x], ("RSQ_RESTART[%0d] %0d, expected %0d", x, value, periods[x]))
      read_counter(SrcBase + SrcStep * x + HeardOffset, value);
      `CHECK(value == heard_count[x],
             ("LNK_RESTART_RX[%0d] %0d, expected %0d", x, value, heard_count[x]))
    end
  endtask

  task automatic start_core(int gap);
    @(negedge clk);
    rst_n   = 1'b0;
    sync_at = -1;
    wait_cycles(4);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(gap);
    sync_at = cyc + 1;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    rst_n         = 1'b0;
    arbiter_en    = 1'b0;
    max_lat       = 6'd40;
    arbiter_req   = 1'b0;
    max_lat_req   = 6'd40;
    sync_at       = -1;
    heard_req     = '0;
    rise_req      = '0;
    up_req        = '1;
    restart_rx    = '0;
    rx_up_rise    = '0;
    rx_up         = '1;
    reg_addr      = '0;
    reg_wdata     = '0;
    reg_write     = 1'b0;
    reg_read      = 1'b0;
    reg_apply     = 1'b0;
    restart_cells = 0;
    repeats       = 0;
    reset_model();

    // Core reset: every peer quiet and every link on RESTART until the
    // period of the first sync pulse ends, with events heard before it and
    // in the first cycle after reset
    $display("[%0d] phase: core reset", cyc);
    rst_n = 1'b0;
    wait_cycles(5);
    @(negedge clk);
    rst_n = 1'b1;
    hear(6);
    wait_cycles(30);
    link_up(2);
    wait_cycles(7);
    sync_at = cyc + 2;
    wait_slots(40);
    hear(5);
    wait_slots(100);
    `CHECK(peer_quiet == '0 && tx_restart == '0, ("first quiet period still running"))

    // Quiet length, the largest of QUIET, 2 ARB_MAX_LAT + 4 and 81 slots
    $display("[%0d] phase: quiet length", cyc);
    measure_quiet(1, 96);
    reg_write_quiet(10);
    measure_quiet(2, 84);
    max_lat_req = 6'd20;
    measure_quiet(3, 81);
    max_lat_req = 6'd63;
    measure_quiet(4, 130);
    reg_write_quiet(200);
    measure_quiet(5, 200);
    reg_write_quiet(255);
    max_lat_req = 6'd0;
    measure_quiet(6, 255);
    reg_write_quiet(82);
    measure_quiet(7, 82);
    reg_write_quiet(96);
    max_lat_req = 6'd40;

    // Repeated RESTART from one peer: one period, every cell counted
    $display("[%0d] phase: repeated RESTART", cyc);
    for (int n = 0; n < 30; n++) begin
      hear(0);
      wait_cycles($urandom_range(4, 40));
    end
    wait_slots(100);

    // Events in every phase, and a lower QUIET committed inside a period
    $display("[%0d] phase: phases and commits", cyc);
    for (int p = 0; p < 4; p++) begin
      wait_phase(p);
      link_up(p + 2);
      hear((p + 5) % NumCores);
    end
    wait_slots(20);
    reg_write_quiet(120);
    hear(2);
    wait_slots(10);
    reg_write_quiet(30);
    hear(2);
    link_up(2);
    wait_slots(200);
    reg_write_quiet(96);

    // Link-up restarts on the arbiter core start their RESTART cells late
    $display("[%0d] phase: arbiter core", cyc);
    arbiter_req = 1'b1;
    for (int p = 0; p < 4; p++) begin
      wait_phase(p);
      link_up(p * 2 + 1);
      wait_slots(3);
    end
    wait_slots(110);
    arbiter_req = 1'b0;

    // Link outages, shorter and longer than the quiet period, one of them
    // down across a second outage's rise, and one rising in its fall cycle
    $display("[%0d] phase: link outages", cyc);
    link_down(1);
    wait_slots(20);
    link_back(1);
    wait_slots(10);
    link_down(5);
    link_down(6);
    wait_slots(150);
    `CHECK(peer_quiet[5] && peer_quiet[6], ("quiet ended while the link is down"))
    hear(5);
    link_back(6);
    wait_slots(60);
    link_back(5);
    wait_cycles(1);
    link_down(5);
    wait_cycles(3);
    link_back(5);
    wait_slots(120);
    `CHECK(peer_quiet == '0, ("quiet still running after the outages"))

    // Random events on every link with random settings
    $display("[%0d] phase: random", cyc);
    for (int n = 0; n < 3000; n++) begin
      int x;
      x = $urandom_range(NumCores - 1);
      if ($urandom_range(3) == 0) link_up(x);
      else if ($urandom_range(9) == 0) begin
        if (up_req[(CoreId-x+NumLinks)%NumLinks]) link_down(x);
        else link_back(x);
      end else hear(x);
      if ($urandom_range(199) == 0) arbiter_req = !arbiter_req;
      if ($urandom_range(299) == 0) max_lat_req = 6'($urandom_range(63));
      if ($urandom_range(299) == 0) reg_write_quiet($urandom_range(255));
      wait_cycles($urandom_range(1, 60));
    end
    for (int x = 0; x < NumCores; x++) if (!up_req[(CoreId-x+NumLinks)%NumLinks]) link_back(x);
    wait_slots(300);
    check_counters();

    // A second reset, and a sync pulse long after it
    $display("[%0d] phase: second reset", cyc);
    start_core(200);
    `CHECK(peer_quiet == '1 && tx_restart == '1, ("not quiet after reset"))
    wait_slots(20);
    hear(3);
    link_up(4);
    wait_slots(300);
    check_counters();

    `CHECK(repeats > 100, ("only %0d restarts inside a period", repeats))
    `CHECK(restart_cells > 1000, ("only %0d RESTART slots", restart_cells))
    $display("[%0d] %0d restarts inside a period, %0d RESTART slots", cyc, repeats, restart_cells);
    $display("%0d passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0) $fatal(1, "tb_mqv_restart failed");
    $finish;
  end

endmodule
