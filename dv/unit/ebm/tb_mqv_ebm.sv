// ============================================================================
// tb_mqv_ebm.sv : egress buffer unit testbench
// ============================================================================

module tb_mqv_ebm #(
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
  localparam int Lanes = 8;
  localparam int Ports = 8;
  localparam int Flows = 256;
  localparam int Cells = EbufCells;
  localparam int CellCountBits = $clog2(Cells + 1);
  localparam int MaxCells = 40;
  localparam core_id_t CoreId = 3'd5;
  localparam longint Watchdog = 3_000_000;
  localparam int Seed = 20261220;

  // ==========================================================================
  // Records
  // ==========================================================================

  class cell_c;
    mqv_flow_t        flow;
    flow_seq_t        seq;
    bit               sop;
    bit               eop;
    bit               lost;
    bit               notice;
    int               len;
    logic      [11:0] skip;
    payload_t         data;
    logic      [11:0] addr;
    longint           wcycle;
  endclass

  class pkt_c;
    byte unsigned data [$];
    int           src;
    int           cls;
    int           port;
  endclass

  // Packet being sent by the far end on one flow
  class tx_c;
    mqv_flow_t flow;
    int        remaining;
    bit        first;
  endclass

  // Reference state of one flow
  class mflow_c;
    bit           seen;
    int           expect_seq;
    int           last_skip;
    int           mode;
    int           cells;
    byte unsigned data       [$];
  endclass

  localparam int ModeIdle = 0;
  localparam int ModeOpen = 1;
  localparam int ModeDiscard = 2;

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic                            clk = 1'b0;
  logic                            rst_ni = 1'b1;
  mqv_rt_cfg_t                     cfg;
  logic                            slot_start;
  logic          [Lanes-1:0]       alloc_valid;
  logic          [Lanes-1:0][11:0] alloc_addr;
  logic          [Lanes-1:0]       wr_valid;
  logic          [Lanes-1:0][11:0] wr_addr;
  payload_t      [Lanes-1:0]       wr_data;
  logic          [      1:0]       rel_valid;
  mqv_rel_cell_t [      1:0]       rel;
  logic                            rel_ready;
  mqv_axis_req_t [Ports-1:0]       axis_req;
  mqv_axis_rsp_t [Ports-1:0]       axis_rsp;
  mqv_ebm_ev_t                     ev;
  logic          [Ports-1:0]       out_free;
  logic          [      1:0]       drop_free;
  port_id_t      [      1:0]       drop_port;
  logic          [CellCountBits-1:0] free_cells;
  logic          [      7:0]       peer_restart = '0;
  logic          [      7:0]       peer_quiet = '0;

  always #1 clk = ~clk;

  mqv_ebm #(
      .Cfg       (Cfg),
      .axis_req_t(mqv_axis_req_t),
      .axis_rsp_t(mqv_axis_rsp_t)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg),
      .core_id_i    (CoreId),
      .slot_start_i (slot_start),
      .peer_restart_i(peer_restart),
      .peer_quiet_i (peer_quiet),
      .alloc_valid_o(alloc_valid),
      .alloc_addr_o (alloc_addr),
      .wr_valid_i   (wr_valid),
      .wr_addr_i    (wr_addr),
      .wr_data_i    (wr_data),
      .rel_valid_i  (rel_valid),
      .rel_i        (rel),
      .rel_ready_o  (rel_ready),
      .axis_req_o   (axis_req),
      .axis_rsp_i   (axis_rsp),
      .ev_o         (ev),
      .out_free_o   (out_free),
      .drop_free_o  (drop_free),
      .drop_port_o  (drop_port),
      .timeout_valid_o(),
      .timeout_flow_o (),
      .free_cells_o (free_cells)
  );

  // ==========================================================================
  // Testbench state
  // ==========================================================================

  int                   passed;
  int                   failed;
  longint               cycle;

  // Release stream: written up to wr_index, released from the front
  cell_c                stream              [    $];
  int                   wr_index;
  cell_c                shown               [    $];
  bit                   hold_release;
  int                   write_pct;
  int                   rel_pct;
  int                   ready_pct;
  bit                   ready_burst         [Ports];

  // Far end
  tx_c                  active              [    $];
  bit                   flow_busy           [Flows];
  flow_seq_t            tx_seq              [Flows];
  logic          [11:0] src_skip            [    8];
  int                   err_pct;
  int                   blocked_src = -1;
  int                   max_len;
  int                   max_active;

  // Reference model and scoreboard
  mflow_c               mflow               [Flows];
  pkt_c                 expect_q            [Flows] [$];
  int                   expect_count;
  int                   model_gap           [Ports];
  int                   model_timeout       [Ports];
  int                   seen_gap            [Ports];
  int                   seen_timeout        [Ports];
  int                   seen_pkt_out        [Ports];
  int                   rx_packets          [Ports];
  byte unsigned         rx_data             [Ports] [$];
  int                   rx_src              [Ports];
  int                   rx_cls              [Ports];
  bit                   rx_open             [Ports];
  mqv_axis_req_t        held_beat           [Ports];
  bit                   held                [Ports];
  int                   fill_addr_seen      [Cells];
  bit                   track_addresses;
  bit                   rel_pair;
  int                   only_port;
  longint               out_cycle;
  longint               since_reset;
  int                   released;
  int                   beats               [Ports];
  int                   generated;

  // ==========================================================================
  // Freed cells and free count, against the cells written and delivered
  // ==========================================================================

  int                   seen_out_free       [Ports];
  int                   seen_drop_free      [Ports];
  int                   out_cells           [Ports];
  int                   stored_released     [Ports];
  longint               cells_written;
  longint               cells_freed;

  // Sampled before the edge, so the count shows the writes and frees of
  // every earlier cycle
  always @(posedge clk) begin
    if (!rst_ni) begin
      cells_written = 0;
      cells_freed   = 0;
    end else begin
      if (int'(free_cells) != Cells - int'(cells_written - cells_freed)) begin
        check(0, $sformatf("free cell count %0d, expected %0d", free_cells,
                           Cells - int'(cells_written - cells_freed)));
      end
      cells_written += $countones(wr_valid);
      for (int p = 0; p < Ports; p++) begin
        if (out_free[p]) begin
          seen_out_free[p]++;
          cells_freed++;
        end
      end
      for (int k = 0; k < 2; k++) begin
        if (drop_free[k]) begin
          seen_drop_free[drop_port[k]]++;
          cells_freed++;
        end
      end
    end
  end

  // ==========================================================================
  // Corner events seen inside the buffer
  // ==========================================================================

  int                   cov_pop_held;
  int                   cov_pop_linked;
  int                   cov_push_at_pop;
  int                   cov_push_at_promote;
  int                   cov_read_blocked;
  int                   cov_same_flow;
  int                   cov_chain_walk;
  int                   cov_full_beat_span;

  always @(posedge clk) begin
    if (rst_ni) begin
      for (int q = 0; q < 32; q++) begin
        bit pop;
        bit push;
        pop = dut.u_pktq.pop_valid_i[q/4] && dut.u_pktq.pop_cls_i[q/4] == 2'(q % 4);
        push = (dut.u_pktq.done_valid_i[0] && dut.u_pktq.push_queue[0] == 5'(q))
            || (dut.u_pktq.done_valid_i[1] && dut.u_pktq.push_queue[1] == 5'(q));
        if (pop && dut.u_pktq.next_valid_q[q]) cov_pop_held++;
        if (pop && !dut.u_pktq.next_valid_q[q] && dut.u_pktq.count_q[q] >= 2) cov_pop_linked++;
        if (pop && push && dut.u_pktq.count_q[q] == 1) cov_push_at_pop++;
        if (push && !dut.u_pktq.head_valid_q[q] && !dut.u_pktq.pending_q[q]
            && dut.u_pktq.next_valid_q[q])
          cov_push_at_promote++;
      end
      cov_read_blocked += $countones(dut.req_valid & dut.req_block);
      cov_same_flow += int'(dut.u_reasm.s1_same_q && (&dut.u_reasm.s1_valid_q));
      for (int w = 0; w < 2; w++) begin
        if (dut.u_drop.gnt_i[w] && dut.u_drop.left_q[w] > 1) cov_chain_walk++;
      end
      for (int p = 0; p < Ports; p++) begin
        if (axis_req[p].tvalid && axis_req[p].tlast && axis_req[p].tkeep == '1)
          cov_full_beat_span++;
      end
    end
  end

  task automatic check_corners();
    check(cov_pop_held > 0, $sformatf("corner: pop with successor held (%0d)", cov_pop_held));
    check(cov_pop_linked > 0, $sformatf("corner: pop with successor linked (%0d)", cov_pop_linked));
    check(cov_push_at_pop > 0, $sformatf(
          "corner: push while the last packet pops (%0d)", cov_push_at_pop));
    check(cov_push_at_promote > 0, $sformatf(
          "corner: push during promotion (%0d)", cov_push_at_promote));
    check(cov_read_blocked > 0, $sformatf(
          "corner: read held for a link write (%0d)", cov_read_blocked));
    check(cov_same_flow > 0, $sformatf(
          "corner: two cells of one flow in a cycle (%0d)", cov_same_flow));
    check(cov_chain_walk > 0, $sformatf("corner: dropped chain walked (%0d)", cov_chain_walk));
    $display(
        "corners: held %0d linked %0d push-at-pop %0d push-at-promote %0d blocked %0d same-flow %0d chain %0d full-last %0d",
        cov_pop_held, cov_pop_linked, cov_push_at_pop, cov_push_at_promote, cov_read_blocked,
        cov_same_flow, cov_chain_walk, cov_full_beat_span);
  endtask

  // ==========================================================================
  // Checks
  // ==========================================================================

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  initial begin
    forever begin
      @(posedge clk);
      if (cycle > Watchdog) begin
        $display("FAIL watchdog at cycle %0d", cycle);
        $display("%0d passed, %0d failed", passed, failed + 1);
        $fatal(1, "watchdog");
      end
    end
  end

  // ==========================================================================
  // Reference model, from the reassembly rules
  // ==========================================================================

  task automatic model_reset();
    for (int f = 0; f < Flows; f++) begin
      mflow[f] = new();
      expect_q[f].delete();
    end
    expect_count = 0;
  endtask

  task automatic model_drop_count(int port);
    model_gap[port]++;
  endtask

  task automatic model_complete(mqv_flow_t flow);
    pkt_c p;
    p      = new();
    p.data = mflow[flow].data;
    p.src  = int'(flow.src);
    p.cls  = int'(flow.cls);
    p.port = int'(flow.port);
    expect_q[flow].push_back(p);
    expect_count++;
  endtask

  task automatic model_append(mqv_flow_t flow, cell_c c);
    int n;
    n = c.eop ? c.len : 240;
    for (int b = 0; b < n; b++) begin
      mflow[flow].data.push_back(c.data[b*8+:8]);
    end
    mflow[flow].cells++;
  endtask

  task automatic model_release(cell_c c);
    mflow_c m;
    bit     gap;
    int     port;
    if (c.notice) return;
    m = mflow[c.flow];
    port = int'(c.flow.port);
    gap  = m.seen && ((int'(c.seq) != m.expect_seq)
                   || (((int'(c.skip) - m.last_skip) & 4095) >= 64));
    m.seen = 1;
    m.expect_seq = (int'(c.seq) + 1) % 64;
    m.last_skip = int'(c.skip);

    if (c.lost) begin
      if (m.mode == ModeOpen) model_drop_count(port);
      if (c.sop || c.eop) m.mode = ModeIdle;
      else if (m.mode == ModeOpen) m.mode = ModeDiscard;
    end else if (c.sop) begin
      if (m.mode == ModeOpen) model_drop_count(port);
      m.data.delete();
      m.cells = 0;
      model_append(c.flow, c);
      if (c.eop) begin
        model_complete(c.flow);
        m.mode = ModeIdle;
      end else begin
        m.mode = ModeOpen;
      end
    end else if (m.mode == ModeOpen) begin
      if (gap) begin
        model_drop_count(port);
        m.mode = c.eop ? ModeIdle : ModeDiscard;
      end else begin
        model_append(c.flow, c);
        if (c.eop) begin
          model_complete(c.flow);
          m.mode = ModeIdle;
        end else if (m.cells == MaxCells) begin
          model_drop_count(port);
          m.mode = ModeDiscard;
        end
      end
    end else begin
      if (m.mode == ModeIdle) model_drop_count(port);
      m.mode = c.eop ? ModeIdle : ModeDiscard;
    end
  endtask

  // A restart of source x, applied when its quiet period ends
  task automatic model_restart(int x);
    for (int f = 0; f < Flows; f++) begin
      if ((f >> 5) == x) begin
        if (mflow[f].mode == ModeOpen) model_drop_count((f >> 2) & 7);
        mflow[f].mode = ModeIdle;
        mflow[f].seen = 0;
      end
    end
  endtask

  task automatic model_timeout_all();
    for (int f = 0; f < Flows; f++) begin
      if (mflow[f].mode == ModeOpen) begin
        model_timeout[(f>>2)&7]++;
        mflow[f].mode = ModeIdle;
      end
    end
  endtask

  // ==========================================================================
  // Far end: packets of random flows, cut into cells, with injected faults
  // ==========================================================================

  function automatic payload_t random_payload();
    payload_t d;
    for (int w = 0; w < PayloadBits / 32; w++) begin
      d[w*32+:32] = $urandom;
    end
    return d;
  endfunction

  function automatic int random_length();
    int r;
    int len;
    r = $urandom_range(99);
    if (r < 40) len = $urandom_range(1, 240);
    else if (r < 70) len = $urandom_range(241, 1500);
    else if (r < 90) len = $urandom_range(1501, 4000);
    else len = $urandom_range(4001, 9600);
    return (len > max_len) ? $urandom_range(1, max_len) : len;
  endfunction

  function automatic cell_c make_cell(mqv_flow_t flow, bit sop, int len, bit eop);
    cell_c c;
    c            = new();
    c.flow       = flow;
    c.seq        = tx_seq[flow];
    c.sop        = sop;
    c.eop        = eop;
    c.len        = len;
    c.skip       = src_skip[flow.src];
    c.data       = random_payload();
    tx_seq[flow] = tx_seq[flow] + 1'b1;
    return c;
  endfunction

  task automatic start_packet();
    tx_c       t;
    mqv_flow_t flow;
    int        tries;
    tries = 0;
    do begin
      flow = mqv_flow_t'($urandom_range(Flows - 1));
      if (only_port >= 0) flow.port = port_id_t'(only_port);
      tries++;
    end while ((flow_busy[flow] || int'(flow.src) == blocked_src) && tries < 64);
    if (flow_busy[flow] || int'(flow.src) == blocked_src) return;
    t           = new();
    t.flow      = flow;
    t.remaining = random_length();
    t.first     = 1;
    // Far end loses the first cell without a sequence gap
    if (err_pct != 0 && $urandom_range(99) < err_pct / 2 && t.remaining > 240) begin
      t.remaining -= 240;
      t.first = 0;
    end
    flow_busy[flow] = 1;
    active.push_back(t);
  endtask

  task automatic generate_cell();
    tx_c   t;
    cell_c c;
    int    pick;
    int    len;
    int    fault;
    bit    abort;
    if (active.size() < max_active) start_packet();
    if (active.size() == 0) return;
    pick  = $urandom_range(active.size() - 1);
    t     = active[pick];
    fault = (err_pct != 0 && $urandom_range(99) < err_pct) ? $urandom_range(1, 4) : 0;
    abort = 0;
    if (fault == 1) begin
      int missing;
      missing = $urandom_range(1, 3);
      tx_seq[t.flow] = tx_seq[t.flow] + flow_seq_t'(missing);
      src_skip[t.flow.src] = src_skip[t.flow.src] + 12'(missing);
    end else if (fault == 2) begin
      src_skip[t.flow.src] = src_skip[t.flow.src] + 12'($urandom_range(64, 200));
    end
    len = (t.remaining > 240) ? 240 : t.remaining;
    t.remaining -= len;
    c = make_cell(t.flow, t.first, len, t.remaining == 0);
    t.first = 0;
    if (fault == 3) c.lost = 1;
    if (fault == 4 && !c.eop) abort = 1;
    stream.push_back(c);
    generated++;
    if (c.eop || abort) begin
      flow_busy[t.flow] = 0;
      active.delete(pick);
    end
  endtask

  // ==========================================================================
  // One cycle of every bus-functional model, driven at the falling edge
  // ==========================================================================

  task automatic sink_port(int p);
    mqv_axis_req_t beat;
    bit            take;
    beat = axis_req[p];
    if (held[p]) begin
      check(
          beat.tvalid && beat.tdata == held_beat[p].tdata && beat.tkeep == held_beat[p].tkeep
            && beat.tlast == held_beat[p].tlast && beat.tid == held_beat[p].tid
            && beat.tuser == held_beat[p].tuser && beat.tdest == held_beat[p].tdest,
          $sformatf("port %0d beat changed under backpressure", p));
    end
    if ($urandom_range(99) < 3) ready_burst[p] = !ready_burst[p];
    take = (ready_pct >= 100) || (!ready_burst[p] && ($urandom_range(99) < ready_pct));
    axis_rsp[p].tready = take;
    held[p] = beat.tvalid && !take;
    held_beat[p] = beat;
    if (beat.tvalid && take) begin
      int keep_bytes;
      beats[p]++;
      keep_bytes = 0;
      for (int b = 0; b < 64; b++) begin
        if (beat.tkeep[b]) keep_bytes = b + 1;
      end
      if (!beat.tlast && beat.tkeep != '1) begin
        check(0, $sformatf("port %0d partial beat before tlast", p));
      end
      if (!rx_open[p]) begin
        rx_open[p] = 1;
        rx_src[p]  = int'(beat.tid);
        rx_cls[p]  = int'(beat.tuser);
      end else if (rx_src[p] != int'(beat.tid) || rx_cls[p] != int'(beat.tuser)) begin
        check(0, $sformatf("port %0d tid or tuser changed inside a packet", p));
      end
      if (beat.tdest != {CoreId, port_id_t'(p)}) begin
        check(0, $sformatf("port %0d tdest %0h", p, beat.tdest));
      end
      for (int b = 0; b < keep_bytes; b++) begin
        rx_data[p].push_back(beat.tdata[b*8+:8]);
      end
      if (beat.tlast) begin
        finish_packet(p);
      end
    end
  endtask

  task automatic finish_packet(int p);
    mqv_flow_t flow;
    pkt_c      want;
    bit        same;
    flow.src   = core_id_t'(rx_src[p]);
    flow.port  = port_id_t'(p);
    flow.cls   = cls_t'(rx_cls[p]);
    rx_open[p] = 0;
    rx_packets[p]++;
    out_cells[p] += (rx_data[p].size() + PayloadBytes - 1) / PayloadBytes;
    if (expect_q[flow].size() == 0) begin
      check(0, $sformatf(
            "port %0d unexpected packet of flow %0h, %0d bytes", p, flow, rx_data[p].size()));
    end else begin
      want = expect_q[flow].pop_front();
      expect_count--;
      same = (want.data.size() == rx_data[p].size());
      if (same) begin
        foreach (want.data[b]) begin
          if (want.data[b] != rx_data[p][b]) same = 0;
        end
      end
      check(same, $sformatf(
            "port %0d flow %0h packet of %0d bytes (expected %0d)",
            p,
            flow,
            rx_data[p].size(),
            want.data.size()
            ));
    end
    rx_data[p].delete();
  endtask

  // One lane timed as the resequencer drives it: the token is seen in the
  // decision cycle, once a slot, and written in the next cycle
  bit                   one_lane;
  bit                   one_lane_due;
  logic          [11:0] one_lane_addr;
  int                   one_lane_written;
  int                   one_lane_missed;
  int                   one_lane_first_miss;

  task automatic drive_one_lane();
    wr_valid = '0;
    if (one_lane_due) begin
      wr_valid[0] = 1'b1;
      wr_addr[0] = one_lane_addr;
      wr_data[0] = stream[wr_index].data;
      stream[wr_index].addr = one_lane_addr;
      stream[wr_index].wcycle = cycle;
      wr_index++;
      one_lane_written++;
      one_lane_due = 0;
    end else if (cycle % 4 == 0 && wr_index < stream.size()) begin
      if (alloc_valid[0]) begin
        one_lane_due  = 1;
        one_lane_addr = alloc_addr[0];
      end else begin
        if (one_lane_missed == 0) one_lane_first_miss = one_lane_written;
        one_lane_missed++;
      end
    end
  endtask

  // A lane writes at most once a slot, as an RX link delivers
  longint lane_last_write[Lanes];

  task automatic drive_writes();
    int order[Lanes];
    if (one_lane) begin
      drive_one_lane();
      return;
    end
    wr_valid = '0;
    for (int l = 0; l < Lanes; l++) order[l] = l;
    order.shuffle();
    for (int i = 0; i < Lanes; i++) begin
      int l;
      l = order[i];
      while (wr_index < stream.size() && stream[wr_index].lost) begin
        stream[wr_index].wcycle = cycle - 1;
        wr_index++;
      end
      if (wr_index < stream.size() && alloc_valid[l] && cycle - lane_last_write[l] >= 4
          && $urandom_range(99) < write_pct) begin
        lane_last_write[l] = cycle;
        wr_valid[l] = 1'b1;
        wr_addr[l] = alloc_addr[l];
        wr_data[l] = stream[wr_index].data;
        stream[wr_index].addr = alloc_addr[l];
        stream[wr_index].wcycle = cycle;
        if (track_addresses) begin
          if (fill_addr_seen[alloc_addr[l]] != 0) begin
            check(0, $sformatf("address %0h handed out twice", alloc_addr[l]));
          end
          fill_addr_seen[alloc_addr[l]]++;
        end
        wr_index++;
      end
    end
  endtask

  task automatic drive_releases();
    int n;
    // A shown release stays until it is taken
    if (shown.size() == 0 && !hold_release && (rel_pair || $urandom_range(99) < rel_pct)) begin
      n = rel_pair ? 2 : $urandom_range(1, 2);
      while (n > 0 && wr_index > 0 && stream[0].wcycle < cycle) begin
        shown.push_back(stream.pop_front());
        wr_index--;
        n--;
      end
    end
    rel_valid = '0;
    for (int k = 0; k < shown.size(); k++) begin
      rel_valid[k]      = 1'b1;
      rel[k]            = '0;
      rel[k].flow       = shown[k].flow;
      rel[k].flow_seq   = shown[k].seq;
      rel[k].sop        = shown[k].sop;
      rel[k].eop        = shown[k].eop;
      rel[k].len        = cell_len_t'(shown[k].len);
      rel[k].addr       = shown[k].lost ? 12'hfff : shown[k].addr;
      rel[k].skip_total = shown[k].skip;
      rel[k].lost       = shown[k].lost && !shown[k].notice;
      rel[k].notice     = shown[k].notice;
      if (shown[k].notice) begin
        rel[k].flow.port = '0;
        rel[k].flow.cls  = '0;
        rel[k].flow_seq  = '0;
        rel[k].addr      = '0;
        rel[k].len       = '0;
      end
    end
    if (rel_ready && shown.size() != 0) begin
      released += shown.size();
      foreach (shown[k]) begin
        if (!shown[k].lost) stored_released[shown[k].flow.port]++;
        model_release(shown[k]);
      end
      shown.delete();
    end
  endtask

  // A lane whose token was used gets the next one at once while every bank
  // has free cells. A freed cell takes two cycles to reach the head of an
  // exhausted bank, hence the margin.
  task automatic check_tokens();
    bit room;
    room = 1;
    for (int b = 0; b < 8; b++) begin
      if (dut.free_count[b] < 3) room = 0;
    end
    if (since_reset > 1 && room && alloc_valid != '1) begin
      check(0, $sformatf("token missing on lanes %b", ~alloc_valid));
    end
  endtask

  task automatic count_events();
    for (int p = 0; p < Ports; p++) begin
      seen_gap[p] += int'(ev.drop_gap[p]);
      seen_timeout[p] += int'(ev.drop_timeout[p]);
      seen_pkt_out[p] += int'(ev.pkt_out[p]);
    end
  endtask

  task automatic step(int gen_per_cycle = 0);
    @(negedge clk);
    cycle++;
    count_events();
    if (!rst_ni) begin
      check(!rel_ready && alloc_valid == '0, "ready or token in reset");
      for (int p = 0; p < Ports; p++) begin
        check(!axis_req[p].tvalid, "tvalid in reset");
      end
      since_reset = 0;
      return;
    end
    since_reset++;
    check_tokens();
    for (int g = 0; g < gen_per_cycle; g++) begin
      if (stream.size() < 96) generate_cell();
    end
    drive_writes();
    drive_releases();
    for (int p = 0; p < Ports; p++) sink_port(p);
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================

  task automatic clear_bench();
    stream.delete();
    shown.delete();
    active.delete();
    wr_index  = 0;
    wr_valid  = '0;
    rel_valid = '0;
    for (int f = 0; f < Flows; f++) flow_busy[f] = 0;
    for (int p = 0; p < Ports; p++) begin
      rx_data[p].delete();
      rx_open[p]       = 0;
      held[p]          = 0;
      model_gap[p]     = 0;
      model_timeout[p] = 0;
      seen_gap[p]      = 0;
      seen_timeout[p]  = 0;
      seen_pkt_out[p]  = 0;
      rx_packets[p]    = 0;
      seen_out_free[p]   = 0;
      seen_drop_free[p]  = 0;
      out_cells[p]       = 0;
      stored_released[p] = 0;
    end
    for (int a = 0; a < Cells; a++) fill_addr_seen[a] = 0;
    model_reset();
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_ni = 1'b0;
    clear_bench();
    for (int i = 0; i < cycles; i++) step();
    @(negedge clk);
    rst_ni = 1'b1;
  endtask

  // Addresses may be reused once a cell has been freed
  task automatic forget_addresses();
    for (int a = 0; a < Cells; a++) fill_addr_seen[a] = 0;
  endtask

  task automatic wait_drained(string phase);
    int quiet_cycles;
    longint start;
    start        = cycle;
    quiet_cycles = 0;
    while (quiet_cycles < 300 && cycle - start < 200000) begin
      step();
      if (stream.size() == 0 && shown.size() == 0 && expect_count == 0 && dut.quiet) begin
        quiet_cycles++;
      end else begin
        quiet_cycles = 0;
      end
    end
    check(quiet_cycles >= 300, $sformatf(
          "%s: drained (%0d cells, %0d packets left)", phase, stream.size(), expect_count));
  endtask

  // The timeout runs only after a skip of the packet's source, so every
  // source shows one, through a loss notice of a flow with no open packet
  task automatic skip_every_source();
    for (int src = 0; src < 8; src++) begin
      mqv_flow_t flow;
      cell_c     c;
      flow.src = core_id_t'(src);
      for (int i = 0; i < 32; i++) begin
        flow.port = port_id_t'(i / 4);
        flow.cls  = cls_t'(i % 4);
        if (mflow[flow].mode != ModeOpen && !flow_busy[flow]) break;
      end
      src_skip[src] = src_skip[src] + 12'd1;
      c      = make_cell(flow, 1, 240, 1);
      c.lost = 1;
      stream.push_back(c);
    end
    while (stream.size() != 0 || shown.size() != 0) step();
    for (int i = 0; i < 20; i++) step();
  endtask

  // Open packets are closed by a short reassembly timeout, then every
  // counter and the free cell count are compared
  task automatic close_and_compare(string phase);
    int free_now;
    wait_drained(phase);
    skip_every_source();
    cfg.reasm_timeout = 12'd1;
    for (int i = 0; i < 800; i++) begin
      slot_start = (cycle % 4 == 0);
      step();
    end
    slot_start = 1'b0;
    model_timeout_all();
    cfg.reasm_timeout = 12'd4095;
    for (int i = 0; i < 100; i++) step();
    for (int p = 0; p < Ports; p++) begin
      check(seen_gap[p] == model_gap[p], $sformatf(
            "%s: port %0d gap drops %0d, expected %0d", phase, p, seen_gap[p], model_gap[p]));
      check(seen_timeout[p] == model_timeout[p], $sformatf(
            "%s: port %0d timeouts %0d, expected %0d", phase, p, seen_timeout[p], model_timeout[p]
            ));
      check(seen_pkt_out[p] == rx_packets[p], $sformatf(
            "%s: port %0d packets out %0d, received %0d", phase, p, seen_pkt_out[p], rx_packets[p]
            ));
    end
    for (int p = 0; p < Ports; p++) begin
      check(seen_out_free[p] == out_cells[p], $sformatf(
            "%s: port %0d cells freed after the host %0d, delivered %0d", phase, p,
            seen_out_free[p], out_cells[p]));
      check(seen_drop_free[p] == stored_released[p] - out_cells[p], $sformatf(
            "%s: port %0d cells freed by drops %0d, expected %0d", phase, p, seen_drop_free[p],
            stored_released[p] - out_cells[p]));
    end
    free_now = int'(dut.free_total) + $countones(alloc_valid);
    check(free_now == Cells && int'(free_cells) == Cells, $sformatf(
          "%s: %0d cells free at the end, %0d counted", phase, free_now, free_cells));
    check(dut.used_q == 0, $sformatf("%s: %0d cells still in use", phase, dut.used_q));
    $display("%s: done at cycle %0d, %0d packets delivered", phase, cycle, total_rx());
  endtask

  function automatic int total_rx();
    int n;
    n = 0;
    for (int p = 0; p < Ports; p++) n += rx_packets[p];
    return n;
  endfunction

  task automatic zero_counts();
    for (int p = 0; p < Ports; p++) begin
      model_gap[p]     = 0;
      model_timeout[p] = 0;
      seen_gap[p]      = 0;
      seen_timeout[p]  = 0;
      seen_pkt_out[p]  = 0;
      rx_packets[p]    = 0;
      seen_out_free[p]   = 0;
      seen_drop_free[p]  = 0;
      out_cells[p]       = 0;
      stored_released[p] = 0;
    end
  endtask

  task automatic run_random(string phase, int cells, int errors, int ready);
    zero_counts();
    err_pct   = errors;
    ready_pct = ready;
    generated = 0;
    while (generated < cells) begin
      step(2);
    end
    close_and_compare(phase);
  endtask

  // --------------------------------------------------------------------------
  // Directed packets
  // --------------------------------------------------------------------------

  task automatic push_packet(mqv_flow_t flow, int bytes);
    int left;
    bit first;
    left  = bytes;
    first = 1;
    while (left > 0) begin
      int len;
      len = (left > 240) ? 240 : left;
      left -= len;
      stream.push_back(make_cell(flow, first, len, left == 0));
      first = 0;
    end
  endtask

  task automatic run_sizes();
    int sizes[] = '{
        1,
        15,
        16,
        63,
        64,
        65,
        127,
        128,
        191,
        192,
        193,
        239,
        240,
        241,
        255,
        256,
        304,
        479,
        480,
        481,
        720,
        959,
        960,
        961,
        1500,
        4000,
        9599,
        9600
    };
    zero_counts();
    ready_pct = 100;
    foreach (sizes[i]) begin
      mqv_flow_t flow;
      flow.src  = core_id_t'(i % 8);
      flow.port = port_id_t'((i * 3) % 8);
      flow.cls  = cls_t'(i % 4);
      push_packet(flow, sizes[i]);
    end
    close_and_compare("sizes");
    check(total_rx() == sizes.size(), "sizes: every packet delivered");
  endtask

  // Each rule of the reassembly table once, on one flow, with the expected
  // outcome written out by hand beside the model's
  task automatic run_rules();
    mqv_flow_t flow;
    cell_c     c;
    zero_counts();
    ready_pct = 100;
    flow      = '{src: 3'd2, port: 3'd6, cls: 2'd1};

    // Whole packet
    push_packet(flow, 700);

    // flow_seq gap inside a packet: dropped with the rest of it
    stream.push_back(make_cell(flow, 1, 240, 0));
    tx_seq[flow] = tx_seq[flow] + 1'b1;
    stream.push_back(make_cell(flow, 0, 240, 0));
    stream.push_back(make_cell(flow, 0, 100, 1));
    push_packet(flow, 300);

    // Loss notice inside a packet
    stream.push_back(make_cell(flow, 1, 240, 0));
    c      = make_cell(flow, 0, 240, 0);
    c.lost = 1;
    stream.push_back(c);
    stream.push_back(make_cell(flow, 0, 50, 1));
    push_packet(flow, 1);

    // 64 cells of the source skipped between two cells in sequence
    stream.push_back(make_cell(flow, 1, 240, 0));
    src_skip[flow.src] = src_skip[flow.src] + 12'd64;
    stream.push_back(make_cell(flow, 0, 10, 1));
    push_packet(flow, 480);

    // Run without sop, counted once
    stream.push_back(make_cell(flow, 0, 240, 0));
    stream.push_back(make_cell(flow, 0, 240, 0));
    stream.push_back(make_cell(flow, 0, 20, 1));
    push_packet(flow, 64);

    // sop while a packet is open
    stream.push_back(make_cell(flow, 1, 240, 0));
    push_packet(flow, 250);

    // Loss notice with no packet open changes nothing
    c      = make_cell(flow, 1, 240, 1);
    c.lost = 1;
    stream.push_back(c);
    push_packet(flow, 240);

    // 63 cells skipped is not a gap
    src_skip[flow.src] = src_skip[flow.src] + 12'd63;
    push_packet(flow, 2);

    // Longer than the maximum packet
    for (int i = 0; i < 40; i++) stream.push_back(make_cell(flow, i == 0, 240, 0));
    stream.push_back(make_cell(flow, 0, 240, 1));
    push_packet(flow, 9600);

    close_and_compare("rules");
    check(rx_packets[6] == 9, $sformatf("rules: %0d packets delivered, expected 9", rx_packets[6]));
    check(model_gap[6] == 6 && seen_gap[6] == 6, $sformatf(
          "rules: gap drops %0d, expected 6", seen_gap[6]));
  endtask

  // --------------------------------------------------------------------------
  // Reassembly timeout
  // --------------------------------------------------------------------------

  // The slow packet loses its tail: its source skips cells, shown by the
  // next release of another flow of that source
  localparam int TailTimeout = 100;

  task automatic run_timeout();
    mqv_flow_t quick;
    mqv_flow_t slow;
    mqv_flow_t other;
    longint    last_cell;
    longint    fired;
    zero_counts();
    ready_pct         = 100;
    quick             = '{src: 3'd1, port: 3'd3, cls: 2'd0};
    slow              = '{src: 3'd4, port: 3'd5, cls: 2'd2};
    other             = '{src: 3'd4, port: 3'd0, cls: 2'd0};
    cfg.reasm_timeout = 12'(TailTimeout);

    stream.push_back(make_cell(slow, 1, 240, 0));
    stream.push_back(make_cell(slow, 0, 240, 0));
    src_skip[4] = src_skip[4] + 12'd2;
    push_packet(other, 100);
    while (stream.size() != 0 || shown.size() != 0) begin
      slot_start = (cycle % 4 == 0);
      step();
    end
    last_cell = cycle;

    // A pause shorter than the timeout keeps the packet
    stream.push_back(make_cell(quick, 1, 240, 0));
    for (int i = 0; i < 40; i++) begin
      slot_start = (cycle % 4 == 0);
      step();
    end
    stream.push_back(make_cell(quick, 0, 240, 0));
    stream.push_back(make_cell(quick, 0, 33, 1));

    // The slow packet is dropped within 64 slots of REASM_TIMEOUT after the
    // release that shows the skip
    fired = 0;
    for (int i = 0; i < 4 * (TailTimeout + 64 + 8); i++) begin
      slot_start = (cycle % 4 == 0);
      step();
      if (ev.drop_timeout[5] && fired == 0) fired = cycle;
    end
    slot_start = 1'b0;
    check(fired != 0 && (fired - last_cell) / 4 >= TailTimeout - 65
          && (fired - last_cell) / 4 <= TailTimeout + 66,
          $sformatf("timeout: lost tail freed %0d slots after the skip", (fired - last_cell) / 4));
    check(seen_timeout[3] == 0, "timeout: short pause kept");
    model_timeout[5]++;
    mflow[slow].mode = ModeIdle;

    // Its late cells find no open packet
    stream.push_back(make_cell(slow, 0, 240, 0));
    stream.push_back(make_cell(slow, 0, 7, 1));
    push_packet(slow, 1000);
    cfg.reasm_timeout = 12'd4095;
    close_and_compare("timeout");
    check(rx_packets[3] == 1 && rx_packets[5] == 1 && rx_packets[0] == 1,
          "timeout: survivors delivered");
  endtask

  // Two packets lose their last cells, eop included, and their sources send
  // nothing more. Each end skip reaches reassembly as a skip notice, and the
  // open packets are dropped by the timeout and their cells freed.
  task automatic run_end_notice();
    mqv_flow_t first;
    mqv_flow_t second;
    mqv_flow_t other;
    cell_c     note;
    longint    noted;
    int        fired[2];
    zero_counts();
    ready_pct         = 100;
    first             = '{src: 3'd2, port: 3'd6, cls: 2'd1};
    second            = '{src: 3'd5, port: 3'd6, cls: 2'd3};
    other             = '{src: 3'd2, port: 3'd1, cls: 2'd0};
    cfg.reasm_timeout = 12'(TailTimeout);

    push_packet(other, 500);
    stream.push_back(make_cell(first, 1, 240, 0));
    for (int k = 0; k < 5; k++) stream.push_back(make_cell(first, 0, 240, 0));
    stream.push_back(make_cell(second, 1, 240, 0));
    stream.push_back(make_cell(second, 0, 240, 0));
    while (stream.size() != 0 || shown.size() != 0) begin
      slot_start = (cycle % 4 == 0);
      step();
    end

    // the lost tails are skipped and only notices follow
    foreach (fired[k]) fired[k] = 0;
    for (int k = 0; k < 2; k++) begin
      mqv_flow_t lost_flow;
      lost_flow = k == 0 ? first : second;
      src_skip[lost_flow.src] = src_skip[lost_flow.src] + 12'(k + 2);
      note        = new();
      note.flow   = '{src: lost_flow.src, port: 3'd0, cls: 2'd0};
      note.lost   = 1;
      note.notice = 1;
      note.skip   = src_skip[lost_flow.src];
      note.wcycle = -1;
      stream.push_back(note);
    end
    noted = cycle;
    for (int i = 0; i < 4 * (TailTimeout + 64 + 8); i++) begin
      slot_start = (cycle % 4 == 0);
      step();
      if (ev.drop_timeout[6]) begin
        if (fired[0] == 0) fired[0] = int'(cycle - noted);
        else if (fired[1] == 0) fired[1] = int'(cycle - noted);
      end
    end
    slot_start = 1'b0;
    foreach (fired[k]) begin
      check(fired[k] != 0 && fired[k] / 4 >= TailTimeout - 65 && fired[k] / 4 <= TailTimeout + 66,
            $sformatf("end notice: open packet %0d dropped %0d slots after the notice", k,
                      fired[k] / 4));
    end
    model_timeout[6] += 2;
    mflow[first].mode  = ModeIdle;
    mflow[second].mode = ModeIdle;
    cfg.reasm_timeout  = 12'd4095;
    close_and_compare("end notice");
    check(rx_packets[1] == 1 && rx_packets[6] == 0, "end notice: other packet delivered");
  endtask

  // A class-3 packet waits far past the timeout while higher classes of its
  // source keep arriving, as under strict priority, and no cell is skipped
  task automatic run_long_wait();
    mqv_flow_t low;
    mqv_flow_t high;
    zero_counts();
    ready_pct         = 100;
    low               = '{src: 3'd6, port: 3'd1, cls: 2'd3};
    high              = '{src: 3'd6, port: 3'd1, cls: 2'd0};
    cfg.reasm_timeout = 12'd20;
    stream.push_back(make_cell(low, 1, 240, 0));
    stream.push_back(make_cell(low, 0, 240, 0));
    for (int n = 0; n < 60; n++) begin
      push_packet(high, 300);
      for (int i = 0; i < 20; i++) begin
        slot_start = (cycle % 4 == 0);
        step();
      end
    end
    stream.push_back(make_cell(low, 0, 99, 1));
    for (int i = 0; i < 200; i++) begin
      slot_start = (cycle % 4 == 0);
      step();
    end
    slot_start = 1'b0;
    check(seen_timeout[1] == 0, "long wait: no timeout drop after 300 slots");
    cfg.reasm_timeout = 12'd4095;
    close_and_compare("long wait");
    check(rx_packets[1] == 61, $sformatf("long wait: %0d packets delivered", rx_packets[1]));
  endtask

  // --------------------------------------------------------------------------
  // A cell meets the timeout scan of its own expired packet
  // --------------------------------------------------------------------------

  // Release the oldest written cell so that it reaches the flow table in the
  // cycle the timeout scan reads the given flow
  task automatic release_at_scan(int target, output bit sent);
    longint start;
    start = cycle;
    sent  = 0;
    while (!sent && cycle - start < 600) begin
      slot_start = (cycle % 4 == 0);
      step();
      if (wr_index != 0 && stream[0].wcycle < cycle && rel_ready
          && 8'(dut.u_reasm.scan_index_q + 1'b1) == 8'(target)) begin
        shown.push_back(stream.pop_front());
        wr_index--;
        rel_valid         = 2'b01;
        rel[0]            = '0;
        rel[0].flow       = shown[0].flow;
        rel[0].flow_seq   = shown[0].seq;
        rel[0].sop        = shown[0].sop;
        rel[0].eop        = shown[0].eop;
        rel[0].len        = cell_len_t'(shown[0].len);
        rel[0].addr       = shown[0].addr;
        rel[0].skip_total = shown[0].skip;
        stored_released[shown[0].flow.port]++;
        model_release(shown.pop_front());
        sent = 1;
      end
    end
  endtask

  // The packet is opened just after the scan passed its flow, then its next
  // cell arrives with the scan's next visit, when the packet is long past
  // the timeout. The cell wins and the packet is kept.
  task automatic run_scan_race();
    mqv_flow_t flow;
    bit        sent;
    zero_counts();
    ready_pct         = 100;
    hold_release      = 1;
    flow              = '{src: 3'd6, port: 3'd2, cls: 2'd3};
    cfg.reasm_timeout = 12'd8;
    stream.push_back(make_cell(flow, 1, 240, 0));
    src_skip[6] = src_skip[6] + 12'd1;
    stream.push_back(make_cell('{src: 3'd6, port: 3'd0, cls: 2'd0}, 1, 80, 1));
    stream.push_back(make_cell(flow, 0, 240, 0));
    stream.push_back(make_cell(flow, 0, 99, 1));
    release_at_scan(int'(flow) + 1, sent);
    check(sent, "scan race: first cell shown");
    // a skip of the source, so the open packet is timed
    release_at_scan(int'(flow) + 3, sent);
    check(sent, "scan race: skip shown");
    release_at_scan(int'(flow), sent);
    check(sent, "scan race: second cell shown in the scan cycle");
    hold_release = 0;
    for (int i = 0; i < 40; i++) begin
      slot_start = (cycle % 4 == 0);
      step();
    end
    slot_start        = 1'b0;
    cfg.reasm_timeout = 12'd4095;
    check(seen_timeout[2] == 0, "scan race: no timeout drop");
    close_and_compare("scan race");
    check(rx_packets[2] == 1 && rx_packets[0] == 1, "scan race: packets delivered");
  endtask

  // --------------------------------------------------------------------------
  // Reset under traffic, then a release waiting at the end of reset
  // --------------------------------------------------------------------------

  task automatic run_reset();
    mqv_flow_t flow;
    cell_c     c;
    int        wait_cycles;
    zero_counts();
    err_pct   = 4;
    ready_pct = 60;
    for (int i = 0; i < 3000 + $urandom_range(500); i++) step(2);

    // Reset with a loss notice shown throughout; it must be taken at the
    // first rising edge with rel_ready high and not before
    @(negedge clk);
    rst_ni = 1'b0;
    clear_bench();
    flow = '{src: 3'd7, port: 3'd0, cls: 2'd3};
    for (int p = 0; p < Ports; p++) axis_rsp[p].tready = 1'b1;
    c        = make_cell(flow, 0, 240, 0);
    c.lost   = 1;
    c.wcycle = -1;
    shown.push_back(c);
    rel_valid         = 2'b01;
    rel[0]            = '0;
    rel[0].flow       = flow;
    rel[0].flow_seq   = c.seq;
    rel[0].lost       = 1'b1;
    rel[0].skip_total = c.skip;
    for (int i = 0; i < 6; i++) step();
    @(negedge clk);
    rst_ni = 1'b1;
    wait_cycles = 0;
    while (shown.size() != 0 && wait_cycles < 10) begin
      @(negedge clk);
      cycle++;
      count_events();
      if (wait_cycles == 0) begin
        check(alloc_valid == '1, "reset: every lane has a token in the first cycle");
      end
      if (rel_ready) begin
        model_release(shown.pop_front());
      end else begin
        wait_cycles++;
      end
    end
    check(wait_cycles == 0, $sformatf(
          "reset: release waited %0d cycles after the first edge", wait_cycles));

    // Then a packet written as soon as the first token appears
    write_pct = 100;
    push_packet(flow, 500);
    for (int i = 0; i < 3000; i++) step(2);
    write_pct = 70;
    close_and_compare("reset");
  endtask

  // --------------------------------------------------------------------------
  // Whole buffer taken, then drained
  // --------------------------------------------------------------------------

  task automatic run_fill();
    int written;
    zero_counts();
    ready_pct    = 80;
    hold_release = 1;
    write_pct    = 100;
    forget_addresses();
    track_addresses = 1;
    for (int i = 0; i < Cells + 64; i++) begin
      mqv_flow_t flow;
      flow = mqv_flow_t'($urandom_range(Flows - 1));
      push_packet(flow, $urandom_range(1, 240));
    end
    for (int i = 0; i < 3000; i++) step();
    written = 0;
    for (int a = 0; a < Cells; a++) written += (fill_addr_seen[a] != 0);
    check(written == Cells && wr_index == Cells, $sformatf(
          "fill: %0d distinct cells written, %0d writes", written, wr_index));
    check(alloc_valid == '0, "fill: no token while the buffer is full");
    hold_release    = 0;
    track_addresses = 0;
    write_pct = 70;
    close_and_compare("fill");
    check(total_rx() == Cells + 64, $sformatf("fill: %0d packets delivered", total_rx()));
  endtask

  // --------------------------------------------------------------------------
  // One receiving lane with the host ports stalled
  // --------------------------------------------------------------------------

  // Only lane 0 writes, once a slot, and nothing leaves, so the seven idle
  // lanes keep their tokens. Lane 0 must still find a token in every slot
  // until the whole buffer is written.
  task automatic run_one_lane();
    zero_counts();
    ready_pct    = 0;
    hold_release = 1;
    for (int i = 0; i < Cells + 16; i++) begin
      mqv_flow_t flow;
      flow = mqv_flow_t'($urandom_range(Flows - 1));
      push_packet(flow, $urandom_range(1, 240));
    end
    one_lane            = 1;
    one_lane_due        = 0;
    one_lane_written    = 0;
    one_lane_missed     = 0;
    one_lane_first_miss = -1;
    for (int i = 0; i < 4 * (Cells + 64); i++) step();
    one_lane = 0;
    check(one_lane_written == Cells, $sformatf(
          "one lane: %0d of %0d cells written", one_lane_written, Cells));
    check(one_lane_first_miss == Cells, $sformatf(
          "one lane: first slot without a token after %0d cells, with %0d cells free",
          one_lane_first_miss, Cells - one_lane_first_miss));
    hold_release = 0;
    ready_pct    = 100;
    close_and_compare("one lane");
    check(total_rx() == Cells + 16, $sformatf("one lane: %0d packets delivered", total_rx()));
  endtask

  // --------------------------------------------------------------------------
  // Eight receiving lanes with one host port ready
  // --------------------------------------------------------------------------

  // Single-cell packets of random flows arrive in the same cycle of every
  // slot, on lane l with a chance of 100 - 10 l percent, so the lanes write
  // at different rates. A cell comes only while the free cells less the
  // cells not yet counted stay at least 16, as the egress credit scheduler
  // grants. A lane sees its token in the decision cycle and writes in the
  // next, as the resequencer does. Only port 0 takes packets, so the buffer
  // fills to the margin and then takes cells as fast as port 0 frees them.
  // No arriving cell may find its lane without a token.
  task automatic run_stalled_hosts();
    localparam int Slots = 1300;
    localparam int Margin = 16;
    cell_c  due        [Lanes];
    int     order      [Lanes];
    int     arrived;
    int     refused;
    int     pending;
    int     first_free;
    int     least_free;
    longint first_cycle;
    zero_counts();
    err_pct     = 0;
    arrived     = 0;
    refused     = 0;
    pending     = 0;
    first_free  = -1;
    first_cycle = -1;
    least_free  = Cells;
    for (int l = 0; l < Lanes; l++) begin
      due[l]   = null;
      order[l] = l;
    end
    for (int i = 0; i < 4 * Slots + 1; i++) begin
      int decided;
      @(negedge clk);
      cycle++;
      since_reset++;
      count_events();
      if (int'(free_cells) < least_free) least_free = int'(free_cells);

      // Writes of the cells taken in the cycle before
      wr_valid = '0;
      for (int l = 0; l < Lanes; l++) begin
        if (due[l] != null) begin
          wr_valid[l] = 1'b1;
          wr_addr[l] = due[l].addr;
          wr_data[l] = due[l].data;
          due[l].wcycle = cycle;
          stream.push_back(due[l]);
          wr_index++;
          due[l] = null;
        end
      end

      // Arrivals. The free count shows a write from the cycle after it.
      decided = 0;
      order.shuffle();
      for (int j = 0; j < Lanes && cycle % 4 == 0 && i < 4 * Slots; j++) begin
        int        l;
        cell_c     c;
        mqv_flow_t flow;
        l = order[j];
        if ($urandom_range(99) < 10 * l) continue;
        if (int'(free_cells) - pending - decided - 1 < Margin) break;
        decided++;
        arrived++;
        flow = mqv_flow_t'($urandom_range(Flows - 1));
        c = make_cell(flow, 1, $urandom_range(1, 240), 1);
        if (alloc_valid[l]) begin
          c.addr = alloc_addr[l];
          due[l] = c;
        end else begin
          if (refused == 0) begin
            first_free  = int'(free_cells);
            first_cycle = cycle;
          end
          refused++;
          c.lost   = 1;
          c.wcycle = cycle - 1;
          stream.push_back(c);
          wr_index++;
        end
      end
      pending = decided;

      drive_releases();
      ready_pct = 100;
      sink_port(0);
      ready_pct = 0;
      for (int p = 1; p < Ports; p++) sink_port(p);
    end
    wr_valid = '0;
    check(refused == 0, $sformatf(
          "stalled hosts: %0d of %0d arriving cells found no token, the first at cycle %0d with %0d cells free",
          refused, arrived, first_cycle, first_free));
    check(least_free <= Margin + Lanes, $sformatf(
          "stalled hosts: buffer filled to %0d free cells", least_free));
    $display("stalled hosts: %0d cells arrived, %0d refused, at least %0d cells free", arrived,
             refused, least_free);
    ready_pct = 100;
    close_and_compare("stalled hosts");
  endtask

  // --------------------------------------------------------------------------
  // Peer restart under traffic
  // --------------------------------------------------------------------------

  function automatic int cells_of_source(int x);
    int n;
    n = 0;
    foreach (stream[i]) n += int'(int'(stream[i].flow.src) == x);
    foreach (shown[i]) n += int'(int'(shown[i].flow.src) == x);
    return n;
  endfunction

  // The far end of source x drops its packets in progress when the pulse
  // comes. The cells of x already on the way are released in the quiet
  // period, as a flush does. A second pulse comes in the same quiet period.
  // After it the flows of x start again at random flow_seq values.
  int restart_open_drops;

  task automatic run_restart(int x);
    int     open_before;
    int     waited;
    longint fired;
    zero_counts();
    err_pct   = 3;
    ready_pct = 70;
    generated = 0;
    while (generated < 4000) step(2);

    blocked_src = x;
    for (int i = active.size() - 1; i >= 0; i--) begin
      if (int'(active[i].flow.src) == x) begin
        flow_busy[active[i].flow] = 0;
        active.delete(i);
      end
    end
    peer_restart[x] = 1'b1;
    peer_quiet[x]   = 1'b1;
    step(2);
    peer_restart[x] = 1'b0;
    for (int i = 0; i < 100; i++) step(2);
    peer_restart[x] = 1'b1;
    step(2);
    peer_restart[x] = 1'b0;
    waited = 0;
    while ((cells_of_source(x) != 0 || waited < 300) && waited < 20000) begin
      step(2);
      waited++;
    end
    check(cells_of_source(x) == 0, "restart: cells of the source released in the quiet period");

    open_before = 0;
    for (int f = 0; f < Flows; f++) begin
      if ((f >> 5) == x && mflow[f].mode == ModeOpen) open_before++;
    end
    model_restart(x);
    peer_quiet[x] = 1'b0;
    fired = 0;
    for (int i = 0; i < 60; i++) begin
      step(2);
      if (fired == 0 && dut.u_reasm.walk_active_q) fired = cycle;
    end
    check(fired != 0 && !dut.u_reasm.walk_active_q, "restart: flows walked after the quiet period");

    for (int f = 0; f < Flows; f++) begin
      if ((f >> 5) == x) tx_seq[f] = flow_seq_t'($urandom);
    end
    blocked_src = -1;
    generated   = 0;
    while (generated < 4000) step(2);
    close_and_compare($sformatf("restart of source %0d", x));
    restart_open_drops += open_before;
    $display("restart of source %0d: %0d open packets dropped", x, open_before);
  endtask

  // --------------------------------------------------------------------------
  // Throughput: two releases per cycle, one beat per cycle on a busy port
  // --------------------------------------------------------------------------

  task automatic run_rate();
    longint start;
    int     rel_start;
    int     beat_start;
    real    rel_rate;
    real    beat_rate;
    zero_counts();
    err_pct   = 0;
    ready_pct = 100;
    write_pct = 100;
    rel_pair  = 1;
    for (int p = 0; p < Ports; p++) ready_burst[p] = 0;

    // Releases spread over every port
    max_len = 1500;
    for (int i = 0; i < 500; i++) step(3);
    start     = cycle;
    rel_start = released;
    for (int i = 0; i < 4000; i++) step(3);
    rel_rate = real'(released - rel_start) / real'(cycle - start);
    check(rel_rate >= 1.9, $sformatf("rate: %0.3f releases per cycle", rel_rate));
    $display("rate: %0.3f releases per cycle", rel_rate);
    close_and_compare("rate spread");

    // Long packets to one port
    zero_counts();
    max_len   = 9600;
    only_port = 3;
    for (int i = 0; i < 1000; i++) step(3);
    start      = cycle;
    beat_start = beats[3];
    for (int i = 0; i < 4000; i++) step(3);
    beat_rate = real'(beats[3] - beat_start) / real'(cycle - start);
    check(beat_rate >= 0.95, $sformatf("rate: %0.3f beats per cycle on one port", beat_rate));
    $display("rate: %0.3f beats per cycle on one port", beat_rate);
    only_port = -1;
    rel_pair  = 0;
    write_pct = 70;
    for (int p = 0; p < Ports; p++) ready_burst[p] = 0;
    close_and_compare("rate port");
  endtask

  // --------------------------------------------------------------------------
  // 64-byte packets to one port at line rate
  // --------------------------------------------------------------------------

  // One-cell packets of random sources and classes come for one port at 31
  // per 20 slots (148.8 Mpps), spread evenly over the slots. Then 140 of them
  // wait complete while the port is stalled, and must leave one every second
  // cycle once it is ready. The 16 packets of margin cover those on their way
  // through reassembly and the master.
  localparam int LinePort = 4;
  localparam int LineSlots = 2000;
  localparam int LineMeasured = 1200;
  localparam int LineBurst = 140;

  task automatic run_line_rate();
    mqv_flow_t flow;
    int        phase;
    int        offered;
    int        rx_start;
    int        waiting;
    longint    start;
    longint    first_out;
    longint    last_out;
    real       per_cycle;
    zero_counts();
    err_pct   = 0;
    ready_pct = 100;
    write_pct = 100;
    rel_pair  = 1;
    for (int p = 0; p < Ports; p++) ready_burst[p] = 0;

    // Steady offer, measured over the last slots
    phase    = 0;
    offered  = 0;
    rx_start = 0;
    for (int i = 0; i < 4 * LineSlots; i++) begin
      if (i == 4 * (LineSlots - LineMeasured)) begin
        offered  = 0;
        rx_start = rx_packets[LinePort];
      end
      phase += 31;
      if (phase >= 80) begin
        phase -= 80;
        flow      = mqv_flow_t'($urandom_range(Flows - 1));
        flow.port = port_id_t'(LinePort);
        push_packet(flow, 64);
        offered++;
      end
      step();
    end
    waiting = stream.size() + shown.size() + expect_count;
    $display("line rate: %0.3f packets per slot delivered, %0d waiting",
             real'(rx_packets[LinePort] - rx_start) / real'(LineMeasured), waiting);
    check(rx_packets[LinePort] - rx_start >= offered - 16, $sformatf(
          "line rate: %0d of %0d packets delivered in %0d slots", rx_packets[LinePort] - rx_start,
          offered, LineMeasured));
    check(waiting <= 16, $sformatf("line rate: %0d packets waiting at the end", waiting));
    wait_drained("line rate");

    // Burst held back, then released at once
    ready_pct = 0;
    for (int n = 0; n < LineBurst; n++) begin
      flow      = mqv_flow_t'($urandom_range(Flows - 1));
      flow.port = port_id_t'(LinePort);
      push_packet(flow, 64);
    end
    while (stream.size() != 0 || shown.size() != 0) step();
    for (int i = 0; i < 100; i++) step();
    ready_pct = 100;
    rx_start  = rx_packets[LinePort];
    start     = cycle;
    first_out = 0;
    while (rx_packets[LinePort] - rx_start < LineBurst && cycle - start < 16 * LineBurst) begin
      step();
      if (rx_packets[LinePort] - rx_start == 1 && first_out == 0) first_out = cycle;
    end
    last_out  = cycle;
    per_cycle = real'(last_out - first_out) / real'(LineBurst - 1);
    $display("line rate: burst of %0d packets at %0.2f cycles per packet", LineBurst, per_cycle);
    check(rx_packets[LinePort] - rx_start == LineBurst && per_cycle <= 2.0, $sformatf(
          "line rate: %0d of %0d waiting packets sent, %0.2f cycles per packet",
          rx_packets[LinePort] - rx_start, LineBurst, per_cycle));
    rel_pair  = 0;
    write_pct = 70;
    close_and_compare("line rate");
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    rst_ni = 1'b0;
    void'($urandom(Seed));
    cfg               = MqvRtCfgReset;
    cfg.reasm_timeout = 12'd4095;
    slot_start        = 1'b0;
    wr_valid          = '0;
    wr_addr           = '0;
    wr_data           = '0;
    rel_valid         = '0;
    rel               = '0;
    axis_rsp          = '0;
    passed            = 0;
    failed            = 0;
    cycle             = 0;
    write_pct         = 70;
    rel_pct           = 80;
    ready_pct         = 100;
    err_pct           = 0;
    max_len           = 9600;
    max_active        = 12;
    hold_release      = 0;
    track_addresses   = 0;
    generated         = 0;
    rel_pair          = 0;
    one_lane          = 0;
    one_lane_due      = 0;
    only_port         = -1;
    released          = 0;
    since_reset       = 0;
    for (int s = 0; s < 8; s++) src_skip[s] = '0;
    for (int f = 0; f < Flows; f++) tx_seq[f] = '0;
    for (int p = 0; p < Ports; p++) ready_burst[p] = 0;
    for (int p = 0; p < Ports; p++) beats[p] = 0;

    apply_reset(5);
    run_sizes();
    run_random("random", 12000, 0, 70);
    run_rules();
    run_random("faults", 12000, 6, 50);
    max_len    = 700;
    max_active = 40;
    run_random("short", 12000, 3, 90);
    max_len    = 9600;
    max_active = 12;
    run_timeout();
    run_long_wait();
    run_scan_race();
    restart_open_drops = 0;
    run_restart(2);
    max_len    = 700;
    max_active = 40;
    run_restart(7);
    check(restart_open_drops > 0, $sformatf(
          "restart: %0d open packets dropped in all", restart_open_drops));
    max_len    = 9600;
    max_active = 12;
    run_rate();
    run_line_rate();
    run_reset();
    run_fill();
    run_one_lane();
    run_stalled_hosts();
    run_end_notice();
    check_corners();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "unit test failed");
    $finish;
  end

endmodule
