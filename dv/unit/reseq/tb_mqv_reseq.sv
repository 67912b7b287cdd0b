// ============================================================================
// tb_mqv_reseq.sv : resequencer unit test against a reference model
// ============================================================================

module tb_mqv_reseq #(
    // Egress buffer size, 512 for the small chassis build
    parameter int EbufCells = 4096
);
  import mqv_pkg::*;

  function automatic mqv_cfg_t tb_cfg();
    mqv_cfg_t c = MqvDefaultCfg;
    c.EbufCells = EbufCells;
    return c;
  endfunction

  localparam mqv_cfg_t Cfg = tb_cfg();
  localparam int NumLanes = Cfg.NumLinks;
  localparam int NumSrc = Cfg.NumCores;
  localparam int Window = Cfg.WindowCells;
  localparam int SeqSpace = 512;
  localparam int LateStart = SeqSpace - Window / 2;
  localparam int LostBits = $clog2(Window) + 1;
  localparam longint Watchdog = 2_000_000;

  // ==========================================================================
  // Clock, reset, slots
  // ==========================================================================

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  int     phase = 0;
  logic   slot_start;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("FATAL watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // phase 0 is the slot start; the slot counter runs through reset
  always @(negedge clk) phase <= (phase + 1) % 4;
  assign slot_start = phase == 0;

  // ==========================================================================
  // DUT
  // ==========================================================================

  mqv_rt_cfg_t                        cfg;
  logic          [NumLanes-1:0]       rx_valid;
  mqv_rx_cell_t  [NumLanes-1:0]       rx;
  logic          [NumLanes-1:0]       alloc_valid;
  logic          [NumLanes-1:0][11:0] alloc_addr;
  logic          [NumLanes-1:0]       wr_valid;
  logic          [NumLanes-1:0][11:0] wr_addr;
  payload_t      [NumLanes-1:0]       wr_data;
  logic          [         1:0]       rel_valid;
  mqv_rel_cell_t [         1:0]       rel;
  logic                               rel_ready;
  mqv_reseq_ev_t                      ev;
  logic          [NumLanes-1:0]       acc_valid;
  mqv_acc_ev_t   [NumLanes-1:0]       acc;
  logic          [  NumSrc-1:0]       lost_valid;
  logic          [  NumSrc-1:0][LostBits-1:0] lost_cells;
  logic          [  NumSrc-1:0]       peer_restart;
  logic          [  NumSrc-1:0]       peer_quiet;
  logic          [  NumSrc-1:0]       quiet_drop;
  pair_seq_t     [  NumSrc-1:0]       rsq_head;
  logic          [  NumSrc-1:0]       rsq_drained;
  logic          [NumLanes-1:0]       rpt_valid;
  mqv_hdr_t      [NumLanes-1:0]       rpt_hdr;
  logic          [  NumSrc-1:0]       rpt_taken;
  mqv_report_t   [  NumSrc-1:0]       rpt_out;
  logic          [  NumSrc-1:0]       restart_wait;

  mqv_reseq #(
      .Cfg(Cfg)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .slot_start_i (slot_start),
      .core_id_i    (3'd0),
      .peer_restart_i(peer_restart),
      .peer_quiet_i (peer_quiet),
      .rx_valid_i   (rx_valid),
      .rx_i         (rx),
      .rx_hdr_valid_i(rpt_valid),
      .rx_hdr_i     (rpt_hdr),
      .alloc_valid_i(alloc_valid),
      .alloc_addr_i (alloc_addr),
      .wr_valid_o   (wr_valid),
      .wr_addr_o    (wr_addr),
      .wr_data_o    (wr_data),
      .rel_valid_o  (rel_valid),
      .rel_o        (rel),
      .rel_ready_i  (rel_ready),
      .acc_valid_o  (acc_valid),
      .acc_o        (acc),
      .lost_valid_o (lost_valid),
      .lost_cells_o (lost_cells),
      .head_o       (rsq_head),
      .drained_o    (rsq_drained),
      .report_valid_o(rpt_taken),
      .report_o     (rpt_out),
      .restart_wait_o(restart_wait),
      .ev_o         (ev),
      .quiet_drop_o (quiet_drop)
  );

  // counters read back over APB
  mqv_apb_req_t       apb_req;
  mqv_apb_rsp_t       apb_rsp;
  mqv_rt_cfg_t        regs_cfg;
  logic               irq;
  logic         [7:0] clk_hold;
  mqv_pwr_ev_t        pwr_ev;

  always_comb begin
    pwr_ev            = '0;
    pwr_ev.quiet_drop = quiet_drop;
  end

  mqv_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .core_id_i   (3'd0),
      .arbiter_en_i(1'b0),
      .synced_i    (1'b1),
      .slot_i      ('0),
      .slot_start_i(slot_start),
      .apb_req_i   (apb_req),
      .apb_rsp_o   (apb_rsp),
      .cfg_o       (regs_cfg),
      .sync_err_i  (1'b0),
      .ing_ev_i    ('0),
      .link_ev_i   ('0),
      .reseq_ev_i  (ev),
      .ebm_ev_i    ('0),
      .pwr_ev_i    (pwr_ev),
      .clk_hold_o  (clk_hold),
      .irq_o       (irq)
  );

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================

  int passed = 0;
  int failed = 0;
  string test_name = "";

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL [%s] cycle %0d: %s", test_name, cycle, what);
    end
  endtask

  // ==========================================================================
  // Cell drivers, one schedule per lane
  // ==========================================================================

  typedef struct {
    longint at;
    int     src;
    int     seq;
    int     tag;
  } cell_t;

  cell_t  lane_q       [NumLanes] [$];
  longint lane_last    [NumLanes];
  int     next_tag = 1;

  function automatic payload_t payload_of(input int tag);
    payload_t p;
    for (int i = 0; i < PayloadBits / 32; i++) p[i*32+:32] = tag ^ (i * 32'h9e37_79b9);
    return p;
  endfunction

  // header fields derived from the tag so that the check needs only the tag
  function automatic mqv_hdr_t header_of(input int src, input int seq, input int tag);
    mqv_hdr_t h;
    h          = '0;
    h.ctype    = CellData;
    h.src      = core_id_t'(src);
    h.dst      = 3'd0;
    h.port     = port_id_t'(tag);
    h.cls      = cls_t'(tag >> 3);
    h.flow_seq = flow_seq_t'(tag >> 5);
    h.sop      = tag[11];
    h.eop      = tag[12];
    h.len      = cell_len_t'(1 + (tag % 240));
    h.pair_seq = pair_seq_t'(seq);
    return h;
  endfunction

  // schedule one arrival at or after a cycle; returns its tag
  function automatic int send(input int lane, input int src, input int seq, input longint at);
    cell_t c;
    c.at  = at;
    c.src = src;
    c.seq = seq % SeqSpace;
    c.tag = next_tag++;
    lane_q[lane].push_back(c);
    return c.tag;
  endfunction

  function automatic bit lanes_idle();
    for (int l = 0; l < NumLanes; l++) if (lane_q[l].size() != 0) return 0;
    return 1;
  endfunction

  // Inputs change on the falling edge. A cell stays on its lane for the two
  // cycles after its valid, as the RX link holds it, and is unknown after.
  always @(negedge clk) begin
    for (int l = 0; l < NumLanes; l++) begin
      rx_valid[l] <= 1'b0;
      if (cycle + 1 - lane_last[l] >= 3) rx[l] <= 'x;
      if (lane_q[l].size() != 0 && lane_q[l][0].at <= cycle + 1 &&
          cycle + 1 - lane_last[l] >= 4) begin
        rx_valid[l]  <= 1'b1;
        rx[l].hdr    <= header_of(lane_q[l][0].src, lane_q[l][0].seq, lane_q[l][0].tag);
        rx[l].data   <= payload_of(lane_q[l][0].tag);
        lane_last[l] <= cycle + 1;
        void'(lane_q[l].pop_front());
      end
    end
  end

  // ==========================================================================
  // Sequence reports
  // ==========================================================================

  typedef struct {
    longint at;
    int     src;
    int     pos;
  } report_t;

  report_t rpt_q[$];

  // one IDLE cell with a report of P at or after a cycle, on the source's
  // static path toward core 0
  task automatic report(input int src, input int pos, input longint at);
    report_t r;
    r.at  = at;
    r.src = src;
    r.pos = pos % SeqSpace;
    rpt_q.push_back(r);
  endtask

  always @(negedge clk) begin
    rpt_valid <= '0;
    rpt_hdr   <= '0;
    if (rpt_q.size() != 0 && rpt_q[0].at <= cycle + 1) begin
      automatic int       link = (NumLanes - rpt_q[0].src) % NumLanes;
      automatic mqv_hdr_t h = '0;
      h.ctype         = CellIdle;
      h.src           = core_id_t'(rpt_q[0].src);
      h.eop           = 1'b1;
      h.pair_seq      = pair_seq_t'(rpt_q[0].pos);
      rpt_valid[link] <= 1'b1;
      rpt_hdr[link]   <= h;
      void'(rpt_q.pop_front());
    end
  end

  // ==========================================================================
  // Peer restarts and quiet periods
  // ==========================================================================

  // A pulse due in cycle c is seen by the edge that ends cycle c, and the
  // quiet period follows from the next cycle
  longint restart_cycle[NumSrc][$];
  longint quiet_from   [NumSrc][$];
  longint quiet_to     [NumSrc][$];

  always @(negedge clk) begin
    for (int s = 0; s < NumSrc; s++) begin
      peer_restart[s] <= 1'b0;
      if (restart_cycle[s].size() != 0 && restart_cycle[s][0] <= cycle) begin
        peer_restart[s] <= 1'b1;
        void'(restart_cycle[s].pop_front());
      end
      while (quiet_to[s].size() != 0 && quiet_to[s][0] <= cycle) begin
        void'(quiet_from[s].pop_front());
        void'(quiet_to[s].pop_front());
      end
      peer_quiet[s] <= quiet_from[s].size() != 0 && cycle >= quiet_from[s][0];
    end
  end

  // Pulses of one source are scheduled in order. A pulse inside a quiet
  // period extends it.
  task automatic restart_at(input int src, input longint at, input int quiet_cycles);
    restart_cycle[src].push_back(at);
    if (quiet_to[src].size() != 0 && quiet_to[src][$] > at) begin
      quiet_to[src][$] = at + 1 + quiet_cycles;
    end else begin
      quiet_from[src].push_back(at + 1);
      quiet_to[src].push_back(at + 1 + quiet_cycles);
    end
  endtask

  function automatic longint quiet_end(input int src);
    return quiet_to[src].size() != 0 ? quiet_to[src][$] : -1;
  endfunction

  task automatic restart_clear();
    for (int s = 0; s < NumSrc; s++) begin
      restart_cycle[s].delete();
      quiet_from[s].delete();
      quiet_to[s].delete();
    end
  endtask

  // Cycles from each pulse to the end of its flush inside the unit
  longint flush_start[NumSrc];
  longint flush_longest = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < NumSrc; s++) begin
        if (peer_restart[s]) flush_start[s] = cycle;
        if (dut.flush_done[s] && cycle - flush_start[s] > flush_longest)
          flush_longest = cycle - flush_start[s];
        if ($test$plusargs("trace_flush") && dut.flush_q[s])
          $display("FLUSH cyc %0d src %0d head %0d hole %0b pick %0b find %0b skip %0b dist %0d sel %0b/%0d %0b/%0d",
                   cycle, s, dut.head_q[s], dut.hole[s], dut.pick[s], dut.find_valid_q[s],
                   dut.skip_apply[s], dut.skip_dist[s], dut.sel_a_valid, dut.sel_a,
                   dut.sel_b_valid, dut.sel_b);
      end
    end
  end

  // ==========================================================================
  // Egress buffer tokens
  // ==========================================================================

  bit starve[NumLanes];
  int free_q[$];
  bit in_use[EbufCells];
  int mem_tag[EbufCells];
  int token[NumLanes];
  bit token_ok[NumLanes];
  bit ready_random = 0;
  int ready_pct = 100;
  bit ready_stall = 0;

  task automatic ebm_reset();
    free_q.delete();
    for (int a = 0; a < EbufCells; a++) begin
      in_use[a] = 0;
      free_q.push_back(a);
    end
    for (int l = 0; l < NumLanes; l++) begin
      token[l]    = free_q.pop_front();
      token_ok[l] = 1;
      starve[l]   = 0;
    end
  endtask

  always @(negedge clk) begin
    for (int l = 0; l < NumLanes; l++) begin
      if (!token_ok[l] && free_q.size() != 0) begin
        token[l]    = free_q.pop_front();
        token_ok[l] = 1;
      end
      alloc_valid[l] <= token_ok[l] && !starve[l];
      alloc_addr[l]  <= 12'(token[l]);
    end
    rel_ready <= !ready_stall && (ready_random ? ($urandom_range(99) < ready_pct) : 1'b1);
  end

  // ==========================================================================
  // Reference model of the specification
  // ==========================================================================

  typedef struct {
    bit present;
    int seq;
    int tag;
    bit lost;
    int slot;
  } entry_t;

  typedef struct {
    int tag;
    bit lost;
    int skip_total;
    int seq;
  } expect_t;

  entry_t  m_win       [NumSrc] [Window];
  int      m_head      [NumSrc];
  int      m_timer     [NumSrc];
  longint  m_skip_at   [NumSrc];
  int      m_skip_total[NumSrc];
  expect_t m_rel       [NumSrc] [     $];
  int m_late[NumSrc], m_dup[NumSrc], m_oow[NumSrc], m_nobuf[NumSrc], m_lost[NumSrc];
  int d_late[NumSrc], d_dup[NumSrc], d_oow[NumSrc], d_nobuf[NumSrc], d_lost[NumSrc];
  int m_quiet[NumSrc], d_quiet[NumSrc];
  int rel_count;
  int m_flushes;
  int m_slot;

  // P of the last report taken, and the restart wait. The wait ends once
  // the quiet period has ended and every release of the flush has passed
  // the handshake, two cycles later at the unit's outputs.
  int      m_tail      [NumSrc];
  bit      m_tail_ok   [NumSrc];
  bit      m_wait      [NumSrc];
  int      m_wait_free [NumSrc];

  // Skip counts of the notices due from end skips, and of those seen
  int      m_notice    [NumSrc] [$];
  int      d_notice    [NumSrc] [$];
  int      d_notices;
  int      rpt_passed;

  // Accepts and skips of the model, due at the unit's outputs one cycle later
  typedef struct {
    bit          valid;
    mqv_acc_ev_t ev;
  } acc_expect_t;

  // The model releases a head as it arrives, and the unit some cycles later,
  // so a skip can land up to a slot apart. Skip sizes are compared in order.
  acc_expect_t acc_due[NumLanes];
  int          lost_due[NumSrc][$];
  int m_acc[NumSrc], m_stored[NumSrc], d_acc[NumSrc], d_stored[NumSrc], d_lost_cells[NumSrc];

  // Cycles in which the model skips and the unit reports a skip, for the
  // tests that place a skip exactly
  longint m_skip_cycle[NumSrc][$];
  longint d_skip_cycle[NumSrc][$];

  task automatic model_reset();
    for (int s = 0; s < NumSrc; s++) begin
      for (int i = 0; i < Window; i++) m_win[s][i].present = 0;
      m_head[s]       = 0;
      m_timer[s]      = 0;
      m_skip_at[s]    = -1;
      m_skip_total[s] = 0;
      m_tail[s]       = 0;
      m_tail_ok[s]    = 0;
      m_wait[s]       = 0;
      m_wait_free[s]  = 0;
      m_notice[s].delete();
      d_notice[s].delete();
      d_notices       = 0;
      rpt_passed      = 0;
      m_rel[s].delete();
      m_late[s]  = 0;
      m_dup[s]   = 0;
      m_oow[s]   = 0;
      m_nobuf[s] = 0;
      m_lost[s]  = 0;
      d_late[s]  = 0;
      d_dup[s]   = 0;
      d_oow[s]   = 0;
      d_nobuf[s] = 0;
      d_lost[s]  = 0;
      m_quiet[s] = 0;
      d_quiet[s] = 0;
      m_acc[s]        = 0;
      m_stored[s]     = 0;
      d_acc[s]        = 0;
      d_stored[s]     = 0;
      d_lost_cells[s] = 0;
      lost_due[s].delete();
      m_skip_cycle[s].delete();
      d_skip_cycle[s].delete();
    end
    for (int l = 0; l < NumLanes; l++) acc_due[l].valid = 0;
    rel_count = 0;
    m_flushes = 0;
    m_slot    = 0;
  endtask

  function automatic bit m_any(input int s);
    bit any = 0;
    for (int i = 0; i < Window; i++) any |= m_win[s][i].present;
    return any;
  endfunction

  function automatic int m_tail_dist(input int s);
    return (m_tail[s] - m_head[s] + SeqSpace) % SeqSpace;
  endfunction

  // P in use: 1 to Window entries beyond the head
  function automatic bit m_tail_ahead(input int s);
    return m_tail_ok[s] && m_tail_dist(s) >= 1 && m_tail_dist(s) <= Window;
  endfunction

  function automatic bit m_hole(input int s);
    return !m_win[s][m_head[s]%Window].present &&
        (m_any(s) || m_tail_ahead(s));
  endfunction

  // entries a skip covers: up to the first present one, or else up to P,
  // at most Window - 1
  function automatic int m_skip_gap(input int s);
    int gap = 0;
    if (!m_any(s)) return m_tail_dist(s) == Window ? Window - 1 : m_tail_dist(s);
    while (!m_win[s][(m_head[s]+gap)%Window].present) gap++;
    return gap;
  endfunction

  // An entry accepted in slot k has aged from the start of slot k +
  // LOSS_TIMEOUT, for a timeout of 2 to 255 slots
  function automatic bit m_aged(input int s);
    int lt = int'(cfg.loss_timeout);
    if (lt < 2 || lt > 255) return 0;
    for (int i = 0; i < Window; i++)
    if (m_win[s][i].present && m_win[s][i].slot <= m_slot - lt) return 1;
    return 0;
  endfunction

  // The skip lands in phase 2 of the slot whose start completes the
  // timeout: the unit finds the first present entry in phase 1. A hole
  // uncovered by a release in mid-slot behind an aged entry is skipped a
  // few cycles after the unit's own release, which trails the model's.
  localparam int SkipLag = 2;
  localparam int AgedLag = 5;

  always @(posedge clk) begin
    if (rst_n) begin
      automatic bit hole_before[NumSrc];
      automatic bit empty_before[NumSrc];
      automatic bit first_in[NumSrc];
      for (int s = 0; s < NumSrc; s++) begin
        hole_before[s]  = m_hole(s);
        empty_before[s] = !m_any(s);
        first_in[s]     = 0;
      end

      // scheduler events of the cells and skips of the previous edge
      for (int l = 0; l < NumLanes; l++) begin
        check(acc_valid[l] == acc_due[l].valid && (!acc_valid[l] || acc[l] == acc_due[l].ev),
              $sformatf("lane %0d accept event %0b %p, expected %0b %p (quiet %b flush %b)", l,
                        acc_valid[l], acc[l], acc_due[l].valid, acc_due[l].ev, dut.quiet_q,
                        dut.flush_q));
        if (acc_valid[l]) begin
          d_acc[int'(acc[l].flow.src)]++;
          if (acc[l].stored) d_stored[int'(acc[l].flow.src)]++;
        end
        acc_due[l].valid = 0;
      end
      for (int s = 0; s < NumSrc; s++) begin
        if (lost_valid[s]) begin
          automatic int want = lost_due[s].size() != 0 ? lost_due[s].pop_front() : 0;
          check(int'(lost_cells[s]) == want, $sformatf(
                "src %0d skip of %0d cells, expected %0d", s, lost_cells[s], want));
          d_lost_cells[s] += int'(lost_cells[s]);
          d_skip_cycle[s].push_back(cycle);
        end
      end

      // skips due in this cycle come before the arrivals
      for (int s = 0; s < NumSrc; s++) begin
        if (m_skip_at[s] == cycle) begin
          if ($test$plusargs("trace")) $display("SKIP cyc %0d phase %0d src %0d", cycle, phase, s);
          m_skip_at[s] = -1;
          if (m_hole(s)) begin
            automatic int gap = m_skip_gap(s);
            automatic bit at_end = !m_any(s);
            m_head[s]       = (m_head[s] + gap) % SeqSpace;
            m_skip_total[s] = (m_skip_total[s] + gap) % 4096;
            m_lost[s] += gap;
            lost_due[s].push_back(gap);
            m_skip_cycle[s].push_back(cycle + 1);
            m_timer[s] = 0;
            if (at_end) m_notice[s].push_back(m_skip_total[s]);
          end
        end
      end

      // arrivals in lane order
      for (int l = 0; l < NumLanes; l++) begin
        if (rx_valid[l] && (peer_quiet[int'(rx[l].hdr.src)] || peer_restart[int'(rx[l].hdr.src)]
            || m_wait[int'(rx[l].hdr.src)]))
        begin
          m_quiet[int'(rx[l].hdr.src)]++;
        end else if (rx_valid[l]) begin
          automatic int s = int'(rx[l].hdr.src);
          automatic int q = int'(rx[l].hdr.pair_seq);
          automatic int off = (q - m_head[s] + SeqSpace) % SeqSpace;
          if ($test$plusargs("trace"))
            $display(
                "ARR cyc %0d phase %0d slot_start %0b src %0d seq %0d",
                cycle,
                phase,
                slot_start,
                s,
                q
            );
          if (off < Window) begin
            if (m_win[s][q%Window].present) begin
              m_dup[s]++;
            end else begin
              m_win[s][q%Window].present = 1;
              m_win[s][q%Window].seq = q;
              m_win[s][q%Window].tag = int'(rx[l].data[31:0]);
              m_win[s][q%Window].lost = !alloc_valid[l];
              m_win[s][q%Window].slot = m_slot + int'(slot_start);
              if (!alloc_valid[l]) m_nobuf[s]++;
              m_acc[s]++;
              if (empty_before[s]) first_in[s] = 1;
              if (alloc_valid[l]) m_stored[s]++;
              acc_due[l].valid          = 1;
              acc_due[l].ev.flow.src    = core_id_t'(s);
              acc_due[l].ev.flow.port   = rx[l].hdr.port;
              acc_due[l].ev.flow.cls    = rx[l].hdr.cls;
              acc_due[l].ev.len         = rx[l].hdr.len;
              acc_due[l].ev.stored      = alloc_valid[l];
            end
          end else if (off < LateStart) begin
            m_oow[s]++;
          end else begin
            m_late[s]++;
          end
        end
      end

      // loss timers at the slot start, from the state before the arrivals
      if (slot_start) begin
        m_slot++;
        for (int s = 0; s < NumSrc; s++) begin
          if (hole_before[s]) begin
            m_timer[s]++;
            if ($test$plusargs("trace") && s == 5)
              $display("TICK cyc %0d src %0d timer %0d", cycle, s, m_timer[s]);
            if ((m_timer[s] >= int'(cfg.loss_timeout) || m_aged(s)) && m_skip_at[s] < 0)
              m_skip_at[s] = cycle + SkipLag;
          end else begin
            m_timer[s] = 0;
          end
        end
      end

      // the first cell into an empty window restarts the timer
      for (int s = 0; s < NumSrc; s++) begin
        if (first_in[s]) m_timer[s] = 0;
      end

      // A restart flushes the window: present entries are released in
      // order, each run of missing entries before one is skipped, and the
      // head returns to 0.
      for (int s = 0; s < NumSrc; s++) begin
        if (peer_restart[s]) begin
          m_tail_ok[s] = 0;
          m_wait[s]    = 1;
          while (m_hole(s) || m_win[s][m_head[s]%Window].present) begin
            if (m_win[s][m_head[s]%Window].present) begin
              expect_t e;
              e.tag = m_win[s][m_head[s]%Window].tag;
              e.lost = m_win[s][m_head[s]%Window].lost;
              e.skip_total = m_skip_total[s];
              e.seq = m_head[s];
              m_rel[s].push_back(e);
              m_win[s][m_head[s]%Window].present = 0;
              m_head[s] = (m_head[s] + 1) % SeqSpace;
            end else begin
              automatic int gap = 0;
              while (!m_win[s][(m_head[s]+gap)%Window].present) gap++;
              m_head[s]       = (m_head[s] + gap) % SeqSpace;
              m_skip_total[s] = (m_skip_total[s] + gap) % 4096;
              m_lost[s] += gap;
              lost_due[s].push_back(gap);
            end
          end
          m_head[s]    = 0;
          m_timer[s]   = 0;
          m_skip_at[s] = -1;
          m_flushes++;
        end
      end

      // in-order release
      for (int s = 0; s < NumSrc; s++) begin
        while (m_win[s][m_head[s]%Window].present) begin
          expect_t e;
          e.tag = m_win[s][m_head[s]%Window].tag;
          e.lost = m_win[s][m_head[s]%Window].lost;
          e.skip_total = m_skip_total[s];
          e.seq = m_head[s];
          m_rel[s].push_back(e);
          m_win[s][m_head[s]%Window].present = 0;
          m_head[s] = (m_head[s] + 1) % SeqSpace;
          m_timer[s] = 0;
          m_skip_at[s] = -1;
        end
        if (m_skip_at[s] < 0 && m_hole(s) && m_aged(s)) m_skip_at[s] = cycle + AgedLag;
      end

      // restart waits
      for (int s = 0; s < NumSrc; s++) begin
        if (peer_restart[s] || peer_quiet[s] || m_rel[s].size() != 0) begin
          m_wait_free[s] = 0;
        end else if (m_wait[s]) begin
          m_wait_free[s]++;
          if (m_wait_free[s] > 2) m_wait[s] = 0;
        end
      end

      // reports, and a P that the head has reached or passed is dropped
      for (int s = 0; s < NumSrc; s++) begin
        automatic int link = (NumLanes - s) % NumLanes;
        if (rpt_valid[link] && !peer_restart[s] && !peer_quiet[s] && !m_wait[s]) begin
          if (!m_any(s) && (!m_tail_ok[s] || m_tail[s] != int'(rpt_hdr[link].pair_seq)))
            m_timer[s] = 0;
          m_tail[s]    = int'(rpt_hdr[link].pair_seq);
          m_tail_ok[s] = 1;
        end else if (!m_tail_ahead(s)) begin
          m_tail_ok[s] = 0;
        end
      end
    end
  end

  // ==========================================================================
  // Head and drain flag toward the egress credit scheduler
  // ==========================================================================

  // Positions of each source that are released through the handshake or
  // skipped, and the first position from which they are not all done. The
  // flag of a cycle must be set exactly when that position is the head and
  // the source reads no entry in the cycle, with the handshakes of the cycle
  // counted and its skip not yet. A read shows as a head move without a
  // skip in the next cycle, so each cycle is checked one cycle later.
  bit     hd_check = 0;
  bit     hd_done       [NumSrc][SeqSpace];
  int     hd_end        [NumSrc];
  bit     hd_seen;
  bit     hd_was_drained[NumSrc];
  int     hd_was_head   [NumSrc];
  int     hd_was_end    [NumSrc];
  int     hd_was_skip   [NumSrc];
  longint hd_waits;
  longint hd_skip_ahead;

  function automatic void hd_reset();
    foreach (hd_done[s, q]) hd_done[s][q] = 1'b0;
    foreach (hd_end[s]) hd_end[s] = 0;
    hd_seen       = 0;
    hd_waits      = 0;
    hd_skip_ahead = 0;
  endfunction

  function automatic void hd_advance(input int s);
    while (hd_done[s][hd_end[s]]) begin
      hd_done[s][hd_end[s]] = 1'b0;
      hd_end[s] = (hd_end[s] + 1) % SeqSpace;
    end
  endfunction

  task automatic hd_step();
    for (int s = 0; s < NumSrc; s++) begin
      hd_advance(s);
      if (hd_seen) begin
        automatic bit read = int'(rsq_head[s]) != (hd_was_head[s] + hd_was_skip[s]) % SeqSpace;
        check(hd_was_drained[s] == (hd_was_end[s] == hd_was_head[s] && !read), $sformatf(
              "src %0d drain flag %0b with head %0d, releases done up to %0d, read %0b", s,
              hd_was_drained[s], hd_was_head[s], hd_was_end[s], read));
      end
      hd_was_drained[s] = rsq_drained[s];
      hd_was_head[s]    = int'(rsq_head[s]);
      hd_was_end[s]     = hd_end[s];
      hd_was_skip[s]    = lost_valid[s] ? int'(lost_cells[s]) : 0;
      if (!rsq_drained[s]) hd_waits++;
      if (lost_valid[s]) begin
        if (hd_end[s] != int'(rsq_head[s])) hd_skip_ahead++;
        for (int k = 0; k < int'(lost_cells[s]); k++) begin
          hd_done[s][(int'(rsq_head[s]) + k) % SeqSpace] = 1'b1;
        end
        hd_advance(s);
      end
    end
    hd_seen = 1;
  endtask

  // ==========================================================================
  // Checks on the DUT outputs
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      // egress writes
      for (int l = 0; l < NumLanes; l++) begin
        if (wr_valid[l]) begin
          automatic int a = int'(wr_addr[l]);
          check(alloc_valid[l] && a == token[l], $sformatf(
                "write uses the lane token: lane %0d addr %0d token %0d valid %0d ok %0d",
                l,
                a,
                token[l],
                alloc_valid[l],
                token_ok[l]
                ));
          check(!in_use[a], "write to a cell in use");
          in_use[a]  = 1;
          mem_tag[a] = int'(wr_data[l][31:0]);
          check(wr_data[l] == payload_of(mem_tag[a]), "payload written whole");
          token_ok[l] = 0;
        end
      end

      // releases, lane 0 first
      if (rel_ready) begin
        for (int k = 0; k < 2; k++) begin
          if (rel_valid[k] && rel[k].notice) begin
            automatic int s = int'(rel[k].flow.src);
            d_notice[s].push_back(int'(rel[k].skip_total));
          end else if (rel_valid[k]) begin
            automatic int s = int'(rel[k].flow.src);
            rel_count++;
            if (m_rel[s].size() == 0) begin
              check(0, $sformatf("release from source %0d with none expected", s));
            end else begin
              automatic expect_t  e = m_rel[s].pop_front();
              automatic mqv_hdr_t h = header_of(s, e.seq, e.tag);
              hd_done[s][e.seq] = 1'b1;
              check(rel[k].lost == e.lost, $sformatf("src %0d seq %0d lost flag", s, e.seq));
              check(int'(rel[k].skip_total) == e.skip_total, $sformatf(
                    "src %0d seq %0d skip_total %0d expected %0d",
                    s,
                    e.seq,
                    rel[k].skip_total,
                    e.skip_total
                    ));
              check(
                  rel[k].flow.port == h.port && rel[k].flow.cls == h.cls &&
                    rel[k].flow_seq == h.flow_seq && rel[k].sop == h.sop &&
                    rel[k].eop == h.eop && rel[k].len == h.len,
                  $sformatf("src %0d seq %0d header fields", s, e.seq));
              if (!e.lost) begin
                automatic int a = int'(rel[k].addr);
                check(in_use[a] && mem_tag[a] == e.tag, $sformatf(
                      "src %0d seq %0d data at address %0d", s, e.seq, a));
                in_use[a] = 0;
                free_q.push_back(a);
              end
            end
          end
        end
        check(!(rel_valid[1] && !rel_valid[0]), "lane 1 valid without lane 0");
      end
      if (hd_check) hd_step();

      // notices in the order of their skips, each with the count after it
      for (int s = 0; s < NumSrc; s++) begin
        while (m_notice[s].size() != 0 && d_notice[s].size() != 0) begin
          automatic int want = m_notice[s].pop_front();
          automatic int seen = d_notice[s].pop_front();
          check(seen == want, $sformatf("src %0d notice skip count %0d expected %0d", s, seen,
                                        want));
          d_notices++;
        end
      end

      // reports passed on to the scheduler, outside the restart wait
      for (int s = 0; s < NumSrc; s++) begin
        automatic int link = (NumLanes - s) % NumLanes;
        if (rpt_taken[s]) begin
          check(rpt_valid[link] && int'(rpt_out[s].pos) == int'(rpt_hdr[link].pair_seq) &&
                rpt_out[s].port == rpt_hdr[link].port && rpt_out[s].cls == rpt_hdr[link].cls &&
                rpt_out[s].count == {rpt_hdr[link].sop, rpt_hdr[link].flow_seq},
                $sformatf("src %0d report fields", s));
          check(!peer_restart[s] && !restart_wait[s], $sformatf(
                "src %0d report passed on in its restart wait", s));
          rpt_passed++;
        end
      end

      // counter pulses
      for (int s = 0; s < NumSrc; s++) begin
        d_late[s] += int'(ev.late[s]);
        d_dup[s] += int'(ev.dup[s]);
        d_oow[s] += int'(ev.out_of_window[s]);
        d_nobuf[s] += int'(ev.no_buffer[s]);
        d_lost[s] += int'(ev.lost[s]);
        d_quiet[s] += int'(quiet_drop[s]);
      end
    end
  end

  // ==========================================================================
  // Counters over APB
  // ==========================================================================

  // RSQ_LOST, RSQ_LATE, RSQ_DUP, RSQ_OUT_OF_WINDOW and RSQ_NO_BUFFER of source s
  localparam int RsqBase = 'h600;
  localparam int RsqStride = 'h40;
  localparam int RsqStep = 'h08;
  localparam int QuietBase = 'hC40;
  localparam int QuietStride = 'h20;

  task automatic apb_read(input int addr, output logic [31:0] data);
    @(negedge clk);
    apb_req       = '0;
    apb_req.psel  = 1'b1;
    apb_req.paddr = 12'(addr);
    apb_req.pstrb = 4'hF;
    @(negedge clk);
    apb_req.penable = 1'b1;
    #0.5;
    data = apb_rsp.prdata;
    check(apb_rsp.pready && !apb_rsp.pslverr, $sformatf("APB read of 0x%03x", addr));
    @(negedge clk);
    apb_req = '0;
  endtask

  function automatic int rsq_addr(input int s, input int field);
    return RsqBase + RsqStride * s + RsqStep * field;
  endfunction

  task automatic check_apb_counters();
    string names[5] = '{"RSQ_LOST", "RSQ_LATE", "RSQ_DUP", "RSQ_OUT_OF_WINDOW", "RSQ_NO_BUFFER"};
    for (int s = 0; s < NumSrc; s++) begin
      int expected[5] = '{m_lost[s], m_late[s], m_dup[s], m_oow[s], m_nobuf[s]};
      for (int f = 0; f < 5; f++) begin
        logic [31:0] value;
        apb_read(rsq_addr(s, f), value);
        check(int'(value) == expected[f], $sformatf(
              "APB %s of source %0d reads %0d, expected %0d", names[f], s, value, expected[f]));
      end
      begin
        logic [31:0] value;
        apb_read(QuietBase + QuietStride * s, value);
        check(int'(value) == m_quiet[s], $sformatf(
              "APB RSQ_QUIET_DROP of source %0d reads %0d, expected %0d", s, value, m_quiet[s]));
      end
    end
  endtask

  // ==========================================================================
  // Test helpers
  // ==========================================================================

  // Quiet cycles of every peer from reset, as a core gives after its own reset
  int reset_quiet = 0;

  task automatic do_reset(input int loss_timeout);
    rst_n = 1'b0;
    for (int l = 0; l < NumLanes; l++) begin
      lane_q[l].delete();
      lane_last[l] = -100;
    end
    ready_random = 0;
    ready_stall = 0;
    hd_check = 0;
    rpt_q.delete();
    hd_reset();
    restart_clear();
    if (reset_quiet > 0) begin
      for (int s = 0; s < NumSrc; s++) begin
        quiet_from[s].push_back(0);
        quiet_to[s].push_back(cycle + 4 + reset_quiet);
      end
    end
    flush_longest = 0;
    cfg = MqvRtCfgReset;
    cfg.loss_timeout = 10'(loss_timeout);
    ebm_reset();
    model_reset();
    repeat (4) @(posedge clk);
    // release just after an edge, as the reset synchroniser does
    #0.5 rst_n = 1'b1;
  endtask

  // schedule time of an arrival in phase 0, some slots ahead; a cell due at
  // cycle c is sampled by the edge that sees the phase after c's
  function automatic longint slot_cycle(input int slots_ahead);
    longint c = cycle + 1;
    while ((phase + (c - cycle) + 3) % 4 != 0) c++;
    return c + 4 * slots_ahead;
  endfunction

  task automatic drain(input int max_cycles);
    int n = 0;
    while (n < max_cycles) begin
      bit busy = !lanes_idle() || rpt_q.size() != 0;
      for (int s = 0; s < NumSrc; s++) begin
        if (m_rel[s].size() != 0 || restart_cycle[s].size() != 0 || cycle < quiet_end(s)) busy = 1;
      end
      if (dut.flush_q != '0) busy = 1;
      if (!busy) break;
      @(posedge clk);
      n++;
    end
    repeat (300) @(posedge clk);
    for (int s = 0; s < NumSrc; s++) begin
      check(m_rel[s].size() == 0, $sformatf("source %0d: %0d releases missing", s, m_rel[s].size()
            ));
      check(m_notice[s].size() == 0 && d_notice[s].size() == 0, $sformatf(
            "source %0d: %0d notices missing, %0d unexpected", s, m_notice[s].size(),
            d_notice[s].size()));
    end
  endtask

  task automatic check_counters();
    for (int s = 0; s < NumSrc; s++) begin
      check(d_late[s] == m_late[s], $sformatf(
            "src %0d RSQ_LATE %0d expected %0d", s, d_late[s], m_late[s]));
      check(d_dup[s] == m_dup[s], $sformatf(
            "src %0d RSQ_DUP %0d expected %0d", s, d_dup[s], m_dup[s]));
      check(d_oow[s] == m_oow[s], $sformatf(
            "src %0d RSQ_OUT_OF_WINDOW %0d expected %0d", s, d_oow[s], m_oow[s]));
      check(d_nobuf[s] == m_nobuf[s], $sformatf(
            "src %0d RSQ_NO_BUFFER %0d expected %0d", s, d_nobuf[s], m_nobuf[s]));
      check(d_lost[s] == m_lost[s], $sformatf(
            "src %0d RSQ_LOST %0d expected %0d", s, d_lost[s], m_lost[s]));
      check(d_acc[s] == m_acc[s] && d_stored[s] == m_stored[s], $sformatf(
            "src %0d accept events %0d (%0d stored), expected %0d (%0d)", s, d_acc[s],
            d_stored[s], m_acc[s], m_stored[s]));
      check(d_lost_cells[s] == m_lost[s], $sformatf(
            "src %0d cells declared lost %0d expected %0d", s, d_lost_cells[s], m_lost[s]));
      check(d_quiet[s] == m_quiet[s], $sformatf(
            "src %0d RSQ_QUIET_DROP %0d expected %0d", s, d_quiet[s], m_quiet[s]));
    end
  endtask

  task automatic begin_test(input string name, input int loss_timeout);
    test_name = name;
    do_reset(loss_timeout);
    @(posedge clk);
  endtask

  task automatic end_test(input int max_cycles);
    drain(max_cycles);
    if (hd_check) begin
      for (int s = 0; s < NumSrc; s++) begin
        check(int'(rsq_head[s]) == m_head[s] && rsq_drained[s], $sformatf(
              "src %0d head %0d drained %0b at rest, model head %0d", s, rsq_head[s],
              rsq_drained[s], m_head[s]));
      end
    end
    check_counters();
    check_apb_counters();
    $display("[%s] done at cycle %0d, %0d releases", test_name, cycle, rel_count);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // fabric of static and discharge slots over eight links of fixed latency
  task automatic t_reorder(input int slots, input int drop_pct, input bit backpressure);
    int     lat     [NumLanes];
    int     next_seq[  NumSrc];
    longint base;
    for (int l = 0; l < NumLanes; l++) lat[l] = $urandom_range(32 * 4);
    lat[$urandom_range(NumLanes-1)] = 0;
    lat[$urandom_range(NumLanes-1)] = 32 * 4;
    for (int s = 0; s < NumSrc; s++) next_seq[s] = 0;
    ready_random = backpressure;
    ready_pct = 60;
    base = slot_cycle(1);
    for (int t = 0; t < slots; t++) begin
      if ($urandom_range(99) < 10) begin
        // discharge slot: one source on every link, picks in link order
        int s = $urandom_range(NumSrc - 1);
        int picks = $urandom_range(NumLanes);
        for (int l = 0; l < picks; l++) begin
          if ($urandom_range(99) >= drop_pct) void'(send(l, s, next_seq[s], base + 4 * t + lat[l]));
          next_seq[s]++;
        end
      end else begin
        // static slot: link l carries source l
        for (int l = 0; l < NumLanes; l++) begin
          if ($urandom_range(99) < 45) begin
            if ($urandom_range(99) >= drop_pct)
              void'(send(l, l, next_seq[l], base + 4 * t + lat[l]));
            next_seq[l]++;
          end
        end
      end
    end
  endtask

  // eight cells of one source in one cycle of every slot
  task automatic t_rate(input int slots, input bit parity_split);
    longint base = slot_cycle(1);
    int     seq = 0;
    for (int t = 0; t < slots; t++) begin
      int order[NumLanes];
      for (int l = 0; l < NumLanes; l++) order[l] = l;
      order.shuffle();
      for (int l = 0; l < NumLanes; l++) begin
        int q;
        // two slots of even then odd numbers put every write of a cycle on
        // one index parity
        if (parity_split) q = (t / 2) * 16 + 2 * order[l] + (t % 2);
        else q = seq + order[l];
        void'(send(l, 2, q, base + 4 * t));
      end
      seq += NumLanes;
    end
  endtask

  // window classes from a fixed head of 0, then the pair_seq wrap
  task automatic t_window();
    longint c = slot_cycle(1);
    int seqs[$] = '{255, 1, 256, 383, 384, 511, 128};
    foreach (seqs[i]) void'(send(i % NumLanes, 4, seqs[i], c));
    c += 40;
    // offsets 2..254 and then the head release everything
    for (int q = 2; q < 255; q++) begin
      if (q != 128) void'(send(q % NumLanes, 4, q, c + 4 * (q / NumLanes)));
    end
    c += 4 * 40;
    void'(send(0, 4, 0, c));
    // through the wrap: 256 to 511 and 0 to 300 of the next lap, in order
    c += 40;
    for (int n = 0; n < 556; n++) begin
      void'(send(n % NumLanes, 4, (256 + n) % SeqSpace, c + 4 * (n / NumLanes)));
    end
  endtask

  // duplicates: same cycle, while held, after release
  task automatic t_dup();
    longint c = slot_cycle(1);
    void'(send(0, 6, 1, c));
    void'(send(1, 6, 1, c));
    void'(send(2, 6, 1, c + 8));
    void'(send(3, 6, 2, c + 8));
    void'(send(4, 6, 2, c + 8));
    void'(send(5, 6, 0, c + 20));
    void'(send(6, 6, 0, c + 40));
    void'(send(7, 6, 2, c + 40));
    void'(send(0, 6, 3, c + 41));
  endtask

  // The missing cell arrives some slots after the hole opened. The hole
  // opens when cell 1 is seen, in the cycle after it arrives.
  task automatic t_timeout(input int lt, input int arrive_slot, input int arrive_phase,
                           input int src);
    longint c = slot_cycle(1);
    void'(send(0, src, 1, c));
    void'(send(1, src, 2, c + 1));
    void'(send(2, src, 0, c + 4 * arrive_slot + arrive_phase));
    void'(send(3, src, 3, c + 4 * (arrive_slot + 2)));
  endtask

  // The last cells of a source are lost and only reports follow. Cells 0 to
  // 4 arrive and 5 to 9 are lost, then 10 to 13 arrive and 14 to 20 are
  // lost, with a stale report behind the head between the two ends.
  task automatic t_end_stream(input int lt, input int src);
    longint c = slot_cycle(1);
    for (int q = 0; q < 5; q++) void'(send(q, src, q, c));
    report(src, 10, c + 9);
    report(src, 10, c + 4 * (lt + 6) + 1);
    for (int q = 10; q < 14; q++) void'(send(q % NumLanes, src, q, c + 4 * (lt + 10)));
    report(src, 12, c + 4 * (lt + 12) + 1);
    report(src, 21, c + 4 * (lt + 13) + 1);
  endtask

  // The stream ends across the pair_seq wrap: 0 to 507 arrive, 508 to 3
  // are lost and the report gives P = 4. A late cell of the lost run
  // follows the skip.
  task automatic t_end_wrap(input int lt);
    longint c = slot_cycle(1);
    for (int n = 0; n < 508; n++) void'(send(n % NumLanes, 5, n, c + 4 * (n / NumLanes)));
    c += 4 * (508 / NumLanes + 4);
    report(5, 4, c + 1);
    void'(send(0, 5, 2, c + 4 * (lt + 8)));
  endtask

  // A whole window lost: P is 256 beyond the head, so two skips. Then a P
  // beyond the window is not used, and the next cell ends the skip as before.
  task automatic t_end_window(input int lt);
    longint c = slot_cycle(1);
    report(2, Window, c + 1);
    c += 4 * (2 * lt + 8);
    report(2, Window + 300, c + 1);
    void'(send(1, 2, Window + 3, c + 4 * (lt + 8)));
  endtask

  // A report is taken from the end of the restart wait, so a stream lost
  // whole after the restart is skipped one timeout after the first report
  // beyond it. A report inside the quiet period is dropped. The source then
  // sends cells 5 and 6, 6 is lost and the last report ends the stream again.
  task automatic t_end_restart(input int lt);
    longint c = slot_cycle(1);
    for (int q = 0; q < 3; q++) void'(send(q, 4, q, c));
    report(4, 6, c + 9);
    restart_at(4, c + 4 * 4, 40);
    report(4, 3, c + 4 * 10 + 1);
    report(4, 5, c + 4 * 20 + 1);
    void'(send(3, 4, 5, c + 4 * (lt + 28)));
    report(4, 7, c + 4 * (lt + 30) + 1);
  endtask

  // The first stream after a restart is lost whole, and the reports that
  // follow come before and after the end of the flush of a full window.
  task automatic t_first_stream_lost(input int lt);
    longint c = slot_cycle(1);
    for (int q = 1; q < Window; q++) void'(send(q % NumLanes, 6, q, c + 4 * (q / NumLanes)));
    c += 4 * (Window / NumLanes + 2);
    restart_at(6, c, 8);
    for (int k = 0; k < 48; k++) report(6, 64, c + 4 * k + 1);
  endtask

  // a cell after its own timeout skip
  task automatic t_late_after_skip(input int lt);
    longint c = slot_cycle(1);
    void'(send(0, 1, 5, c));
    void'(send(1, 1, 6, c + 4));
    void'(send(2, 1, 0, c + 4 * (lt + 4)));
    void'(send(3, 1, 3, c + 4 * (lt + 5)));
    void'(send(4, 1, 7, c + 4 * (lt + 6)));
  endtask

  // Source 1 waits near its timeout behind a hole, then its head is released
  // on release lane 1 beside source 0 and the next entry is missing too,
  // behind an entry that has just arrived. The second hole must get a whole
  // timeout of its own from the head advance.
  task automatic t_lane1_restart(input int lt, input int refill_slots);
    longint c = slot_cycle(1);
    void'(send(2, 1, 1, c));
    c += 4 * (lt - 2);
    void'(send(0, 0, 0, c));
    void'(send(1, 1, 0, c));
    void'(send(5, 1, 3, c));
    void'(send(3, 1, 2, c + 4 * refill_slots));
    void'(send(4, 1, 4, c + 4 * (refill_slots + 2)));
  endtask

  // Runs of missing entries between entries that arrived together. Once the
  // first run is skipped, the others are skipped as soon as the head reaches
  // them, because the entries behind them have aged. A cell of the second
  // run that arrives a slot later is late.
  task automatic t_aged_holes(input int lt, input int src);
    longint c = slot_cycle(1);
    int     seqs[NumLanes] = '{1, 2, 3, 5, 6, 7, 9, 10};
    for (int l = 0; l < NumLanes; l++) void'(send(l, src, seqs[l], c));
    void'(send(0, src, 4, c + 4 * (lt + 2)));
    void'(send(1, src, 11, c + 4 * (lt + 3)));
  endtask

  // releases of one source on lane 1 beside another on lane 0
  int lane1_pairs = 0;

  always @(posedge clk) begin
    if (rst_n && rel_ready && rel_valid[0] && rel_valid[1] &&
        rel[0].flow.src != rel[1].flow.src && int'(rel[1].flow.src) == 1)
      lane1_pairs++;
  end

  // no egress token: entries become loss notices
  task automatic t_no_buffer();
    longint c = slot_cycle(1);
    starve[1] = 1;
    starve[3] = 1;
    for (int n = 0; n < 64; n++) void'(send(n % NumLanes, 0, n, c + 4 * (n / NumLanes)));
  endtask

  // One source on all eight lanes, two lanes in each phase, so cells of one
  // source arrive in every cycle. Order within a slot is random.
  task automatic t_stagger(input int slots);
    longint base = slot_cycle(1);
    for (int t = 0; t < slots; t++) begin
      int order[NumLanes];
      for (int l = 0; l < NumLanes; l++) order[l] = l;
      order.shuffle();
      for (int l = 0; l < NumLanes; l++) begin
        void'(send(l, 2, t * NumLanes + order[l], base + 4 * t + l % 4));
      end
    end
  endtask

  // Copies in one cycle, in consecutive cycles and two cycles apart. The
  // head of source 6 is held back, so no copy meets a release.
  task automatic t_dup_cycles();
    longint c = slot_cycle(1);
    void'(send(0, 6, 1, c));
    void'(send(3, 6, 1, c));
    void'(send(7, 6, 1, c));
    void'(send(1, 6, 2, c + 1));
    void'(send(2, 6, 2, c + 2));
    void'(send(4, 6, 3, c + 1));
    void'(send(5, 6, 3, c + 3));
    for (int k = 0; k < NumLanes; k++) void'(send(k, 6, 4, c + 8 + k));
    // one pair_seq from two sources
    void'(send(0, 6, 5, c + 20));
    void'(send(1, 5, 5, c + 20));
    // a copy in the next cycle beside a third in that cycle
    void'(send(2, 6, 6, c + 24));
    void'(send(3, 6, 6, c + 25));
    void'(send(4, 6, 6, c + 25));
    for (int q = 0; q < 5; q++) void'(send(q, 5, q, c + 30));
    // the head releases all, then a copy of a released cell is late
    void'(send(5, 6, 0, c + 40));
    void'(send(6, 6, 3, c + 80));
  endtask

  // Accepts of the skipping source in the finding cycle and in the skip
  // cycle, past the skipped range, beside accepts of another source.
  task automatic t_skip_accept(input int lt);
    longint c = slot_cycle(1);
    longint f = c + 4 * lt + 1;
    void'(send(0, 5, 2, c));
    void'(send(1, 5, 5, f));
    void'(send(2, 4, 0, f));
    void'(send(0, 5, 1, f + 1));
    void'(send(3, 5, 3, f + 1));
    void'(send(4, 5, 4, f + 1));
    // out of the window before the skip, inside it after
    void'(send(5, 5, 257, f + 1));
    void'(send(6, 5, 2, f + 1));
    void'(send(7, 4, 1, f + 1));
    void'(send(1, 5, 0, f + 5));
    void'(send(0, 5, 6, f + 5));
  endtask

  // A cell inside the range to be skipped, but not at the head, is accepted
  // in the cycle before the skip lands. The skip still lands in phase 2 and
  // ends before that cell.
  task automatic t_skip_inside(input int lt, input int src);
    longint c = slot_cycle(1);
    void'(send(0, src, 3, c));
    void'(send(3, src, 2, c));
    void'(send(1, src, 1, c + 4 * lt + 1));
    void'(send(2, src, 0, c + 4 * lt + 3));
  endtask

  // Holes of several sources that open in one cycle expire at one slot start
  task automatic t_skip_together(input int lt, input int first_src, input int sources);
    longint c = slot_cycle(1);
    for (int k = 0; k < sources; k++) void'(send(k, first_src + k, 2 + k, c));
  endtask

  // Every skip of the unit lands in the cycle of the model's
  function automatic bit skips_placed(input int src);
    if (m_skip_cycle[src].size() != d_skip_cycle[src].size()) return 0;
    foreach (m_skip_cycle[src][k]) if (m_skip_cycle[src][k] != d_skip_cycle[src][k]) return 0;
    return 1;
  endfunction

  function automatic string skip_cycles(input int src);
    return $sformatf("model %p unit %p", m_skip_cycle[src], d_skip_cycle[src]);
  endfunction

  // Bursts of eight events of one kind in one cycle of every slot
  task automatic t_bursts(input int late_slots, input int oow_slots, input int dup_slots);
    longint base = slot_cycle(1);
    int     t = 0;
    for (int n = 0; n < late_slots; n++, t++) begin
      for (int l = 0; l < NumLanes; l++) begin
        void'(send(l, 3, 384 + (n * NumLanes + l) % 128, base + 4 * t));
      end
    end
    for (int n = 0; n < oow_slots; n++, t++) begin
      for (int l = 0; l < NumLanes; l++) begin
        void'(send(l, 4, 256 + (n * NumLanes + l) % 128, base + 4 * t));
      end
    end
    // the first slot is accepted behind a missing head, the rest are copies
    for (int n = 0; n < dup_slots; n++, t++) begin
      for (int l = 0; l < NumLanes; l++) void'(send(l, 6, 1 + l, base + 4 * t));
    end
    void'(send(0, 6, 0, base + 4 * t));
  endtask

  // A cell of the next lap arrives in the cycle that its index is released:
  // one entry, two of one source, and one on each release lane. A lone cell
  // is selected for release four cycles after it arrives.
  localparam int ReleaseLag = 4;

  task automatic t_next_lap();
    longint c = slot_cycle(1);
    void'(send(0, 1, 0, c));
    void'(send(1, 1, 256, c + ReleaseLag));
    void'(send(2, 1, 1, c + 20));
    void'(send(3, 1, 2, c + 20));
    void'(send(4, 1, 258, c + 20 + ReleaseLag));
    void'(send(5, 1, 257, c + 20 + ReleaseLag));
    void'(send(5, 1, 3, c + 40));
    void'(send(6, 2, 0, c + 40));
    void'(send(7, 2, 256, c + 40 + ReleaseLag));
    void'(send(0, 1, 259, c + 40 + ReleaseLag));
  endtask

  // Decisions whose lookup was changed by the accepts or releases of the
  // cycle before, counted to show that a test reaches the forwarding
  int fwd_filled = 0;
  int fwd_released = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int l = 0; l < NumLanes; l++) begin
        if (dut.u_check.valid_q[l]) begin
          for (int m = 0; m < NumLanes; m++) begin
            if (dut.u_check.acc_q[m] && dut.u_check.acc_src_q[m] == dut.u_check.src[l] &&
                dut.u_check.acc_idx_q[m] == dut.u_check.idx[l])
              fwd_filled++;
          end
          for (int r = 0; r < 2; r++) begin
            if (dut.u_check.clear_q[r] && dut.u_check.clear_src_q[r] == dut.u_check.src[l] &&
                dut.u_check.clear_idx_q[r] == dut.u_check.idx[l])
              fwd_released++;
          end
        end
      end
    end
  end

  // Flush with holes, drops in the quiet period and a second pulse in it,
  // then the source starts again from pair_seq 0
  localparam int QuietCycles = 4 * 96;
  // 4 r + (p + r) / 2 + 8 cycles for r runs of missing entries and p present
  localparam int FlushBound = 4 * Window / 2 + Window / 2 + 8;

  task automatic t_flush(input int src);
    longint c = slot_cycle(1);
    int present[5] = '{2, 3, 5, 9, 10};
    foreach (present[i]) void'(send(i, src, present[i], c));
    restart_at(src, c + 40, QuietCycles);
    void'(send(5, src, 11, c + 60));
    void'(send(6, src, 12, c + 60));
    for (int q = 0; q < 4; q++) void'(send(q, (src + 1) % NumSrc, q, c + 64));
    restart_at(src, c + 200, QuietCycles);
    void'(send(7, src, 0, c + 220));
    c += 200 + QuietCycles + 8;
    for (int q = 0; q < 24; q++) void'(send(q % NumLanes, src, q, c + 4 * (q / NumLanes)));
  endtask

  // Reassembly holds the flush releases past the end of the quiet period, and
  // the first cell of the new epoch arrives in between. It is dropped as
  // quiet, and the next one is accepted once the wait has ended.
  longint held_cell_at;
  bit     held_cell_wait;

  task automatic t_flush_held(input int src);
    longint c = slot_cycle(1);
    int present[3] = '{2, 3, 5};
    foreach (present[i]) void'(send(i, src, present[i], c));
    restart_at(src, c + 40, 40);
    held_cell_at = c + 4 * 40;
    void'(send(0, src, 0, held_cell_at));
    void'(send(1, src, 1, c + 4 * 120));
  endtask

  always @(posedge clk) begin
    if (rst_n && cycle == held_cell_at + 1) held_cell_wait = restart_wait[4] && !peer_quiet[4];
  end

  // Every other entry of a full window present: 128 runs of missing entries
  task automatic t_flush_sparse(input int src);
    longint c = slot_cycle(1);
    for (int n = 0; n < Window / 2; n++) begin
      void'(send(n % NumLanes, src, 2 * n + 1, c + 4 * (n / NumLanes)));
    end
    restart_at(src, c + 4 * (Window / 2 / NumLanes) + 40, QuietCycles * 2);
  endtask

  // Traffic as in t_reorder, with restarts of random sources. A restarted
  // source sends nothing new until its quiet period has ended, then starts
  // from pair_seq 0; its cells already on the way are dropped or flushed.
  task automatic t_restart_traffic(input int slots, input int drop_pct);
    int     lat      [NumLanes];
    int     next_seq [  NumSrc];
    int     resume   [  NumSrc];
    longint base;
    for (int l = 0; l < NumLanes; l++) lat[l] = $urandom_range(32 * 4);
    for (int s = 0; s < NumSrc; s++) begin
      next_seq[s] = 0;
      resume[s]   = 0;
    end
    base = slot_cycle(1);
    for (int t = 0; t < slots; t++) begin
      if ($urandom_range(999) < 4) begin
        int s = $urandom_range(NumSrc - 1);
        if (t >= resume[s]) begin
          int pulse = 4 * t + $urandom_range(160);
          restart_at(s, base + pulse, QuietCycles);
          if ($urandom_range(1)) restart_at(s, base + pulse + $urandom_range(200), QuietCycles);
          resume[s]   = (pulse + 200 + QuietCycles + 8) / 4;
          next_seq[s] = 0;
        end
      end
      if ($urandom_range(99) < 10) begin
        int s = $urandom_range(NumSrc - 1);
        int picks = $urandom_range(NumLanes);
        if (t >= resume[s]) begin
          for (int l = 0; l < picks; l++) begin
            if ($urandom_range(99) >= drop_pct) void'(send(l, s, next_seq[s], base + 4 * t + lat[l]));
            next_seq[s]++;
          end
        end
      end else begin
        for (int l = 0; l < NumLanes; l++) begin
          if (t >= resume[l] && $urandom_range(99) < 45) begin
            if ($urandom_range(99) >= drop_pct)
              void'(send(l, l, next_seq[l], base + 4 * t + lat[l]));
            next_seq[l]++;
          end
        end
      end
    end
  endtask

  // eight entries per cycle without a token
  task automatic t_no_buffer_burst(input int slots);
    longint base = slot_cycle(1);
    for (int l = 0; l < NumLanes; l++) starve[l] = 1;
    for (int t = 0; t < slots; t++) begin
      for (int l = 0; l < NumLanes; l++) void'(send(l, 2, t * NumLanes + l, base + 4 * t));
    end
  endtask

  // Latency of a lone head cell from the check input to the egress write and
  // to the release, measured for the record
  longint lat_rx = -1;
  longint lat_wr = -1;
  longint lat_rel = -1;
  longint lat_late_rx = -1;
  longint lat_late_ctr = -1;

  always @(posedge clk) begin
    if (rst_n && test_name == "latency") begin
      if (rx_valid != '0 && lat_rx < 0) lat_rx = cycle;
      if (wr_valid != '0 && lat_wr < 0) lat_wr = cycle;
      if (rel_valid[0] && lat_rel < 0) lat_rel = cycle;
      if (rx_valid[0] && rx[0].hdr.src == 3'd7 && lat_late_rx < 0) lat_late_rx = cycle;
      // RSQ_LATE of source 7
      if (u_regs.u_counters.g_ctr[133].count_q != '0 && lat_late_ctr < 0) lat_late_ctr = cycle;
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    if (!$value$plusargs("seed=%d", next_tag)) next_tag = 1;
    void'($urandom(32'd20261220));
    rx_valid = '0;
    alloc_valid = '0;
    apb_req = '0;
    rel_ready = 1'b1;
    cfg = MqvRtCfgReset;

    begin_test("reorder, 8 links, 32 slots skew", 48);
    t_reorder(3000, 0, 0);
    end_test(200_000);
    check(m_lost[0] + m_lost[1] + m_lost[7] == 0, "no skip in fault-free traffic");

    begin_test("reorder with backpressure", 48);
    t_reorder(3000, 0, 1);
    end_test(200_000);

    begin_test("reorder with lost cells", 48);
    t_reorder(3000, 2, 0);
    end_test(200_000);

    // Releases held in the output queue for long stretches, with skips
    // behind them, while every cycle's head and drain flag are checked
    begin_test("head and drain flag under backpressure", 48);
    hd_check = 1;
    t_reorder(3000, 2, 1);
    fork
      begin
        for (int k = 0; k < 60; k++) begin
          repeat (200) @(posedge clk);
          ready_stall = 1;
          repeat (8 + $urandom_range(16)) @(posedge clk);
          ready_stall = 0;
        end
      end
    join_none
    end_test(200_000);
    disable fork;
    ready_stall = 0;
    $display("drain flag clear in %0d source cycles, %0d skips behind a release on its way",
             hd_waits, hd_skip_ahead);
    check(hd_waits > 10000 && hd_skip_ahead > 0, $sformatf(
          "backpressure held releases: %0d waiting source cycles, %0d skips ahead",
          hd_waits, hd_skip_ahead));

    begin_test("head and drain flag, reorder with backpressure", 48);
    hd_check = 1;
    t_reorder(2000, 0, 1);
    end_test(200_000);

    begin_test("eight per slot, one source", 48);
    t_rate(2000, 0);
    end_test(100_000);

    begin_test("eight per slot, one index parity per cycle", 48);
    t_rate(1000, 1);
    end_test(100_000);

    begin_test("window edges and pair_seq wrap", 1000);
    t_window();
    end_test(100_000);
    check(m_oow[4] == 2 && m_late[4] == 2, "window classes of the table");

    begin_test("duplicates", 48);
    t_dup();
    end_test(10_000);
    check(m_dup[6] == 3 && m_late[6] == 2, "duplicate and late copies");

    // The hole opens in slot 0 and the timer reaches 48 at the start of
    // slot 48, so the skip lands in phase 2 of slot 48.
    begin_test("timeout one slot under", 48);
    t_timeout(48, 47, 0, 5);
    end_test(10_000);
    check(m_lost[5] == 0 && m_late[5] == 0, "cell one slot inside the timeout kept");

    begin_test("timeout one slot over", 48);
    t_timeout(48, 49, 0, 5);
    end_test(10_000);
    check(m_lost[5] == 1 && m_late[5] == 1, "cell one slot past the timeout late");

    begin_test("timeout, head in the finding cycle", 48);
    t_timeout(48, 48, 1, 5);
    end_test(10_000);
    check(m_lost[5] == 0 && m_late[5] == 0, "head before the skip lands");

    begin_test("timeout, head in the skip cycle", 48);
    t_timeout(48, 48, 2, 5);
    end_test(10_000);
    check(m_lost[5] == 1 && m_late[5] == 1, "skip wins over a cell in its cycle");

    begin_test("staging model: static overtake plus skew", 4);
    // trail of 3.5 slots from the staging model against a timeout of 4
    t_timeout(4, 3, 3, 3);
    end_test(10_000);
    check(m_lost[3] == 0 && m_late[3] == 0, "3.5 slots of trail inside a timeout of 4");

    begin_test("fabric model: trail equal to the timeout", 1);
    t_timeout(1, 1, 3, 3);
    end_test(10_000);
    check(m_lost[3] == 1 && m_late[3] == 1, "a trail of one slot is late at a timeout of 1");

    begin_test("late cell after its timeout skip", 8);
    t_late_after_skip(8);
    end_test(10_000);
    check(m_late[1] == 2 && m_lost[1] == 5, "late after skip");

    // The refill comes one slot inside a fresh timeout but well past the
    // first one, so it is kept only if the head advance restarted the timer.
    begin_test("timer restart after a lane 1 release", 8);
    lane1_pairs = 0;
    t_lane1_restart(8, 7);
    end_test(10_000);
    check(lane1_pairs == 1, "source 1 head released on lane 1 beside source 0");
    check(m_lost[1] == 0 && m_late[1] == 0, "second hole kept inside its own timeout");

    begin_test("timeout after a lane 1 release", 8);
    lane1_pairs = 0;
    t_lane1_restart(8, 9);
    end_test(10_000);
    check(lane1_pairs == 1, "source 1 head released on lane 1 beside source 0");
    check(m_lost[1] == 1 && m_late[1] == 1, "second hole skipped after its own timeout");

    // Three runs of one cell each, all behind entries of one slot. Each
    // skip follows the previous one within eight cycles.
    begin_test("runs behind aged entries", 8);
    t_aged_holes(8, 2);
    end_test(10_000);
    check(m_lost[2] == 3 && m_late[2] == 1 && d_skip_cycle[2].size() == 3 &&
          d_skip_cycle[2][1] - d_skip_cycle[2][0] <= 8 &&
          d_skip_cycle[2][2] - d_skip_cycle[2][1] <= 8, $sformatf(
          "runs behind aged entries skipped in one slot: lost %0d, late %0d, skips at %p",
          m_lost[2], m_late[2], d_skip_cycle[2]));

    begin_test("token starvation", 48);
    t_no_buffer();
    end_test(10_000);
    check(m_nobuf[0] == 16, "lost entries without a token");

    begin_test("eight lanes of one source, two per cycle", 48);
    t_stagger(2000);
    end_test(100_000);

    begin_test("duplicates in one and in consecutive cycles", 48);
    fwd_filled = 0;
    t_dup_cycles();
    end_test(10_000);
    check(m_dup[6] == 13 && m_late[6] == 1 && m_dup[5] == 0, "copies across lanes and cycles");
    check(fwd_filled == 4, $sformatf("copies one cycle behind an accept: %0d", fwd_filled));

    begin_test("next lap in the release cycle", 48);
    fwd_released = 0;
    t_next_lap();
    end_test(10_000);
    check(m_dup[1] == 0 && m_dup[2] == 0 && m_oow[1] == 0 && m_lost[1] == 252,
          "next-lap cells accepted");
    check(fwd_released == 5, $sformatf(
          "cells one cycle behind their index's release: %0d", fwd_released));

    begin_test("skip beside accepts", 8);
    t_skip_accept(8);
    end_test(10_000);
    check(m_lost[5] == 252 && m_late[5] == 2 && m_dup[5] == 1 && m_oow[5] == 0,
          "skip cycle accepts, late and duplicate");

    begin_test("non-head cell before the skip lands", 48);
    t_skip_inside(48, 5);
    end_test(10_000);
    check(m_lost[5] == 1 && m_late[5] == 1 && skips_placed(5), $sformatf(
          "skip of the head alone in phase 2, then the old head late: %s", skip_cycles(5)));

    begin_test("skips of eight sources at one slot start", 48);
    t_skip_together(48, 0, NumSrc);
    repeat (4 * 60) @(posedge clk);
    for (int s = 0; s < NumSrc; s++) begin
      check(m_lost[s] == 2 + s && skips_placed(s), $sformatf(
            "source %0d skip of %0d cells in phase 2: %s", s, m_lost[s], skip_cycles(s)));
    end
    end_test(10_000);

    begin_test("counter bursts", 1000);
    t_bursts(200, 100, 100);
    end_test(100_000);
    begin
      logic [31:0] value;
      apb_read(rsq_addr(3, 1), value);
      check(value == 1600, $sformatf("RSQ_LATE after 200 slots of eight reads %0d", value));
      apb_read(rsq_addr(4, 3), value);
      check(value == 800, $sformatf("RSQ_OUT_OF_WINDOW after 100 slots of eight reads %0d", value));
      apb_read(rsq_addr(6, 2), value);
      check(value == 792, $sformatf("RSQ_DUP after 99 slots of eight copies reads %0d", value));
    end

    begin_test("no token on any lane", 48);
    t_no_buffer_burst(32);
    end_test(10_000);
    begin
      logic [31:0] value;
      apb_read(rsq_addr(2, 4), value);
      check(value == 256, $sformatf("RSQ_NO_BUFFER after 32 slots of eight reads %0d", value));
    end

    begin_test("lost end of a stream", 8);
    hd_check = 1;
    t_end_stream(8, 3);
    end_test(20_000);
    check(m_lost[3] == 5 + 7 && d_lost[3] == 12, $sformatf(
          "end of stream: %0d cells lost, expected 12", d_lost[3]));

    begin_test("lost end of a stream, timeout 48", 48);
    hd_check = 1;
    t_end_stream(48, 7);
    end_test(40_000);
    check(d_lost[7] == 12, $sformatf("end of stream: %0d cells lost, expected 12", d_lost[7]));

    begin_test("lost end of a stream across the wrap", 8);
    hd_check = 1;
    t_end_wrap(8);
    end_test(40_000);
    check(d_lost[5] == 8 && d_late[5] == 1, $sformatf(
          "end across the wrap: %0d lost, %0d late, expected 8 and 1", d_lost[5], d_late[5]));

    begin_test("lost window at the end of a stream", 8);
    hd_check = 1;
    t_end_window(8);
    end_test(40_000);
    check(d_lost[2] == Window + 3, $sformatf(
          "whole window: %0d lost, expected %0d", d_lost[2], Window + 3));

    begin_test("report after a restart", 8);
    t_end_restart(8);
    end_test(40_000);
    check(d_lost[4] == 5 + 1 && d_notices == 2, $sformatf(
          "after a restart: %0d lost and %0d notices, expected 6 and 2", d_lost[4], d_notices));

    begin_test("first stream after a restart lost whole", 8);
    t_first_stream_lost(8);
    end_test(40_000);
    check(d_lost[6] == 1 + 64 && d_notices == 1 && rel_count == Window - 1 && rpt_passed > 0,
          $sformatf("first stream lost: %0d lost, %0d notices, %0d releases, %0d reports",
                    d_lost[6], d_notices, rel_count, rpt_passed));

    begin_test("restart flush and quiet drops", 1000);
    t_flush(3);
    end_test(10_000);
    check(m_lost[3] == 6 && m_quiet[3] == 3 && m_quiet[4] == 0 && m_flushes == 2 &&
          rel_count == 5 + 4 + 24, $sformatf(
          "flush: lost %0d, quiet drops %0d, flushes %0d, releases %0d", m_lost[3], m_quiet[3],
          m_flushes, rel_count));

    begin_test("restart wait held past the flush", 8);
    held_cell_wait = 0;
    ready_stall = 1;
    t_flush_held(4);
    repeat (4 * 80) @(posedge clk);
    ready_stall = 0;
    end_test(10_000);
    check(held_cell_wait && m_quiet[4] == 1 && m_lost[4] == 3 + 1 && rel_count == 3 + 1,
          $sformatf("held flush: wait %0b at the new cell, quiet drops %0d, lost %0d, releases %0d",
                    held_cell_wait, m_quiet[4], m_lost[4], rel_count));

    // Source 2 reports P = 100 of its earlier epoch from the first cycle after
    // reset, then starts again from pair_seq 0 after the quiet period.
    reset_quiet = 200;
    test_name = "core reset, reports of an earlier epoch";
    do_reset(8);
    for (int k = 0; k < 8; k++) report(2, 100, cycle + k);
    for (int k = 2; k < 50; k++) report(2, 100, cycle + 4 * k + 1);
    check(restart_wait == '1, "restart wait of every source in the first cycle after reset");
    reset_quiet = 0;
    for (int q = 0; q < 4; q++) void'(send(q, 2, q, quiet_end(2) + 8 + 4 * (q / 2)));
    end_test(10_000);
    check(d_lost[2] == 0 && d_late[2] == 0 && d_oow[2] == 0 && rel_count == 4 && rpt_passed == 0,
          $sformatf("reset: lost %0d, late %0d, out of window %0d, releases %0d, reports taken %0d",
                    d_lost[2], d_late[2], d_oow[2], rel_count, rpt_passed));

    begin_test("restart flush of a sparse window", 1000);
    t_flush_sparse(6);
    end_test(10_000);
    check(m_lost[6] == Window / 2 && rel_count == Window / 2, $sformatf(
          "sparse flush: lost %0d, releases %0d", m_lost[6], rel_count));
    check(flush_longest <= FlushBound, $sformatf(
          "sparse flush took %0d cycles, bound %0d", flush_longest, FlushBound));
    $display("sparse flush of %0d runs took %0d cycles", Window / 2, flush_longest);

    begin_test("restarts under traffic", 48);
    t_restart_traffic(4000, 2);
    end_test(200_000);
    $display("restarts under traffic: %0d flushes, %0d quiet drops, %0d lost", m_flushes,
             m_quiet.sum(), m_lost.sum());

    check(m_flushes >= 5 && m_quiet.sum() > 0, $sformatf(
          "restarts under traffic: %0d flushes, %0d quiet drops", m_flushes, m_quiet.sum()));

    begin_test("restarts under traffic with backpressure", 48);
    ready_random = 1;
    ready_pct = 70;
    t_restart_traffic(3000, 1);
    end_test(200_000);
    check(m_flushes >= 5 && m_quiet.sum() > 0, $sformatf(
          "restarts with backpressure: %0d flushes, %0d quiet drops", m_flushes, m_quiet.sum()));

    begin_test("latency", 48);
    void'(send(0, 0, 0, slot_cycle(1)));
    void'(send(0, 7, 400, slot_cycle(10)));
    end_test(1_000);
    check(lat_rx >= 0 && lat_wr >= 0 && lat_rel >= 0 && lat_late_ctr >= 0,
          "latency cells written, released and counted");
    $display("latency from the check input: egress write %0d cycles, release %0d cycles",
             lat_wr - lat_rx, lat_rel - lat_rx);
    $display("latency from the check input to RSQ_LATE: %0d cycles", lat_late_ctr - lat_late_rx);

    // reset in mid-traffic, then a cell in the first cycle after reset
    begin_test("reset in mid-traffic", 48);
    t_reorder(200, 0, 1);
    repeat (300) @(posedge clk);
    test_name = "first cycle after reset";
    rst_n = 1'b0;
    for (int l = 0; l < NumLanes; l++) lane_q[l].delete();
    repeat (3) @(posedge clk);
    ebm_reset();
    model_reset();
    for (int l = 0; l < NumLanes; l++) lane_last[l] = -100;
    // Reset ends just after this edge, and the cells are driven at the
    // next falling edge, so the first edge after reset takes them.
    @(posedge clk);
    #0.5 rst_n = 1'b1;
    void'(send(3, 3, 0, cycle + 1));
    void'(send(4, 6, 0, cycle + 1));
    end_test(10_000);
    check(rel_count == 2, "both cells of the first cycle released");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_mqv_reseq failed");
    $finish;
  end

endmodule
