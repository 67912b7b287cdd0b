// ============================================================================
// mqv_ebm_reasm.sv : per-flow packet reassembly and drop rules
// ============================================================================

module mqv_ebm_reasm
  import mqv_pkg::*;
  import mqv_ebm_pkg::*;
#(
    parameter mqv_cfg_t Cfg = MqvDefaultCfg
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Only the reassembly timeout is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  mqv_rt_cfg_t                      cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             slot_start_i,
    // Per-peer restart and quiet period
    input  logic          [Cfg.NumCores-1:0] peer_restart_i,
    input  logic          [Cfg.NumCores-1:0] peer_quiet_i,
    // Released cells, lane 0 older
    input  logic          [             1:0] rel_valid_i,
    input  mqv_rel_cell_t [             1:0] rel_i,
    output logic                             rel_ready_o,
    // Room downstream
    input  logic                             link_busy_i,
    input  logic                             drop_busy_i,
    // Cell appends
    output logic          [             1:0] link_valid_o,
    output ebm_link_wr_t  [             1:0] link_o,
    // Complete packets, lane 0 first
    output logic          [             1:0] done_valid_o,
    output ebm_done_t     [             1:0] done_o,
    // Dropped chains: lanes 0 and 1, then the timeout scan
    output logic          [             2:0] drop_valid_o,
    output ebm_drop_t     [             2:0] drop_o,
    // Counter events: lanes 0 and 1, then the restart walk
    output logic          [             2:0] gap_valid_o,
    output port_id_t      [             2:0] gap_port_o,
    output logic                             timeout_valid_o,
    output port_id_t                         timeout_port_o,
    output mqv_flow_t                        timeout_flow_o,
    // No release in flight
    output logic                             idle_o
);

  localparam int unsigned FlowBits = $bits(mqv_flow_t);
  localparam int unsigned Flows = 2 ** FlowBits;
  localparam int unsigned SkipGap = 64;
  localparam int unsigned NumSrc = 2 ** $bits(core_id_t);
  localparam int unsigned SrcFlows = Flows / NumSrc;
  localparam int unsigned WalkBits = $clog2(SrcFlows);

  // ==========================================================================
  // Flow state
  // ==========================================================================

  // FlowRestart is an open packet of a restarted peer, waiting for its drop
  typedef enum logic [1:0] {
    FlowIdle    = 2'd0,
    FlowOpen    = 2'd1,
    FlowDiscard = 2'd2,
    FlowRestart = 2'd3
  } flow_mode_e;

  typedef struct packed {
    logic       seen;
    flow_mode_e mode;
  } flow_ctl_t;

  typedef struct packed {
    flow_seq_t           exp_seq;
    logic [SkipBits-1:0] last_skip;
    ebm_addr_t           head;
    ebm_addr_t           tail;
    pkt_cells_t          cells;
    stamp_t              stamp;
  } flow_data_t;

  typedef struct packed {
    flow_ctl_t  ctl;
    flow_data_t data;
  } flow_state_t;

  typedef struct packed {
    flow_state_t  state;
    logic         link_valid;
    ebm_link_wr_t link;
    logic         done_valid;
    ebm_done_t    done;
    logic         drop_valid;
    ebm_drop_t    drop;
    logic         gap;
  } step_t;

  // ==========================================================================
  // Drop and append rules for one released cell
  // ==========================================================================

  function automatic logic seq_gap(flow_state_t state, flow_seq_t flow_seq,
                                   logic [SkipBits-1:0] skip_total);
    logic [SkipBits-1:0] skipped;
    skipped = skip_total - state.data.last_skip;
    return state.ctl.seen && ((flow_seq != state.data.exp_seq) || (skipped >= SkipBits'(SkipGap)));
  endfunction

  // Notices never reach a step, so their flag is not read here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic step_t reasm_step(flow_state_t state, mqv_rel_cell_t rel, logic gap_in,
                                       stamp_t now);
    /* verilator lint_on UNUSEDSIGNAL */
    step_t      result;
    pkt_cells_t grown;
    logic       open;
    open                          = state.ctl.mode == FlowOpen || state.ctl.mode == FlowRestart;
    result                        = '0;
    grown                         = state.data.cells + 1'b1;
    result.state                  = state;
    result.state.ctl.seen         = 1'b1;
    result.state.data.exp_seq     = rel.flow_seq + 1'b1;
    result.state.data.last_skip   = rel.skip_total;
    result.state.data.stamp       = now;
    result.link.addr              = state.data.tail;
    result.link.data.next         = rel.addr;
    result.done.port              = rel.flow.port;
    result.done.cls               = rel.flow.cls;
    result.done.tail              = rel.addr;
    result.done.pkt.head          = state.data.head;
    result.done.pkt.meta.cells    = grown;
    result.done.pkt.meta.last_len = rel.len;
    result.done.pkt.meta.src      = rel.flow.src;
    result.drop.port              = rel.flow.port;
    result.drop.head              = state.data.head;
    result.drop.cells             = state.data.cells;

    if (rel.lost) begin
      // Loss notice, no buffer behind it
      if (open) begin
        result.drop_valid = 1'b1;
        result.gap        = 1'b1;
      end
      if (rel.sop || rel.eop || state.ctl.mode == FlowRestart) begin
        result.state.ctl.mode = FlowIdle;
      end else if (state.ctl.mode == FlowOpen) begin
        result.state.ctl.mode = FlowDiscard;
      end

    end else if (rel.sop) begin
      // New packet, dropping one left open
      if (open) begin
        result.drop_valid = 1'b1;
        result.gap        = 1'b1;
      end
      result.state.data.head  = rel.addr;
      result.state.data.tail  = rel.addr;
      result.state.data.cells = pkt_cells_t'(1);
      if (rel.eop) begin
        result.done_valid          = 1'b1;
        result.done.pkt.head       = rel.addr;
        result.done.pkt.meta.cells = pkt_cells_t'(1);
        result.state.ctl.mode      = FlowIdle;
      end else begin
        result.state.ctl.mode = FlowOpen;
      end

    end else if (open) begin
      // Append to the open packet. A gap drops it with this cell linked in,
      // and so does the restart of its peer.
      result.link_valid = 1'b1;
      if (gap_in || state.ctl.mode == FlowRestart) begin
        result.drop_valid     = 1'b1;
        result.drop.cells     = grown;
        result.gap            = 1'b1;
        result.state.ctl.mode = rel.eop ? FlowIdle : FlowDiscard;
      end else if (rel.eop) begin
        result.done_valid     = 1'b1;
        result.state.ctl.mode = FlowIdle;
      end else if (grown == pkt_cells_t'(Cfg.MaxPktCells)) begin
        // A maximum-size packet ends in its last cell, so this one is broken
        result.drop_valid     = 1'b1;
        result.drop.cells     = grown;
        result.gap            = 1'b1;
        result.state.ctl.mode = FlowDiscard;
      end else begin
        result.state.data.tail  = rel.addr;
        result.state.data.cells = grown;
      end

    end else begin
      // No open packet: dropped, counted once for each run
      result.drop_valid     = 1'b1;
      result.drop.head      = rel.addr;
      result.drop.cells     = pkt_cells_t'(1);
      result.gap            = (state.ctl.mode == FlowIdle);
      result.state.ctl.mode = rel.eop ? FlowIdle : FlowDiscard;
    end
    return result;
  endfunction

  // ==========================================================================
  // Pipeline registers
  // ==========================================================================

  // S0 holds the accepted releases, S1 their flow states, S2 computes the
  // update and S3 holds its results. A timeout scan rides beside the lanes,
  // one flow per cycle, so every flow is looked at once in 64 slots.
  // The data half has no reset. It is packed, so that synthesis keeps the
  // table in flops instead of taking it for a RAM.
  flow_ctl_t                                  ctl_q           [Flows];
  flow_data_t    [   Flows-1:0]               data_q;

  logic          [         1:0]               s0_valid_q;
  mqv_rel_cell_t [         1:0]               s0_cell_q;
  logic          [         1:0]               s1_valid_q;
  mqv_rel_cell_t [         1:0]               s1_cell_q;
  flow_state_t   [         1:0]               s1_state_q;
  logic                                       s1_same_q;
  logic                                       s1_gap_same_q;
  mqv_flow_t                                  s1_scan_flow_q;
  flow_state_t                                s1_scan_state_q;
  logic          [FlowBits-1:0]               scan_index_q;
  stamp_t                                     now_q;
  logic                                       ready_q;

  step_t         [         1:0]               step;
  logic          [         1:0]               gap;
  flow_state_t                                lane1_state;
  logic                                       scan_conflict;
  logic                                       scan_lost;
  logic                                       scan_hit;
  logic                                       scan_refresh;
  flow_state_t                                scan_next;
  stamp_t                                     scan_age;
  logic          [SkipBits-1:0]               s1_scan_skip_q;
  mqv_flow_t                                  scan_flow;
  logic          [  NumSrc-1:0][SkipBits-1:0] src_skip_q;

  // restart walk through the flows of one source, in the scan slot
  logic          [  NumSrc-1:0]               restart_fire;
  logic          [  NumSrc-1:0]               walk_pending_q;
  logic          [  NumSrc-1:0]               walk_start;
  logic          [  NumSrc-1:0]               walk_retry;
  logic                                       walk_active_q;
  core_id_t                                   walk_src_q;
  logic          [WalkBits-1:0]               walk_index_q;
  logic                                       s1_walk_q;
  logic                                       walk_hit;

  // ==========================================================================
  // S2 update
  // ==========================================================================

  // Lane 1 of the same flow sees lane 0's result. Its gap test against lane
  // 0's cell was made a stage earlier.
  always_comb begin
    gap[0] = seq_gap(s1_state_q[0], s1_cell_q[0].flow_seq, s1_cell_q[0].skip_total);
    step[0] = reasm_step(s1_state_q[0], s1_cell_q[0], gap[0], now_q);
    lane1_state = s1_same_q ? step[0].state : s1_state_q[1];
    gap[1] = s1_same_q ? s1_gap_same_q :
        seq_gap(s1_state_q[1], s1_cell_q[1].flow_seq, s1_cell_q[1].skip_total);
    step[1] = reasm_step(lane1_state, s1_cell_q[1], gap[1], now_q);
  end

  always_comb begin
    scan_conflict = (s1_valid_q[0] && (s1_cell_q[0].flow == s1_scan_flow_q))
                 || (s1_valid_q[1] && (s1_cell_q[1].flow == s1_scan_flow_q));
    scan_age = now_q - s1_scan_state_q.data.stamp;
    scan_lost = s1_scan_skip_q != s1_scan_state_q.data.last_skip;
    scan_hit      = !s1_walk_q && (s1_scan_state_q.ctl.mode == FlowOpen) && scan_lost
                 && (scan_age >= StampBits'(cfg_i.reasm_timeout))
                 && !scan_conflict && !drop_busy_i;
    scan_refresh  = !s1_walk_q && (s1_scan_state_q.ctl.mode == FlowOpen) && !scan_lost
                 && !scan_conflict;
    walk_hit      = s1_walk_q && (s1_scan_state_q.ctl.mode == FlowRestart) && !scan_conflict
                 && !drop_busy_i;
    walk_retry = '0;
    if (s1_walk_q && (s1_scan_state_q.ctl.mode == FlowRestart) && !scan_conflict && drop_busy_i)
    begin
      walk_retry[s1_scan_flow_q.src] = 1'b1;
    end
    scan_next = s1_scan_state_q;
    if (scan_hit || walk_hit) begin
      scan_next.ctl.mode = FlowIdle;
    end
    if (scan_refresh) begin
      scan_next.data.stamp = now_q;
    end
  end

  // ==========================================================================
  // Cells skipped per source
  // ==========================================================================

  // The skip count of the newest release of each source. Releases of a
  // source come in pair order, so a count above a flow's own shows that
  // cells of its source were skipped after its last cell. A skip that ends
  // at a present entry releases it at once, and one that ends at a report's
  // P sends a notice, so the count follows every skip within a few cycles.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_skip_q <= '0;
    end else begin
      for (int unsigned k = 0; k < 2; k++) begin
        if (rel_valid_i[k] && ready_q) begin
          src_skip_q[rel_i[k].flow.src] <= rel_i[k].skip_total;
        end
      end
    end
  end

  // ==========================================================================
  // S3 output register
  // ==========================================================================

  // The results leave through a register, so the flow update and the queue
  // and link writes that follow it fall in different cycles
  logic         [1:0] link_valid_q;
  ebm_link_wr_t [1:0] link_q;
  logic         [1:0] done_valid_q;
  ebm_done_t    [1:0] done_q;
  logic         [2:0] drop_valid_q;
  ebm_drop_t    [2:0] drop_q;
  logic         [2:0] gap_valid_q;
  port_id_t     [2:0] gap_port_q;
  logic               timeout_valid_q;
  mqv_flow_t          timeout_flow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_valid_q    <= '0;
      done_valid_q    <= '0;
      drop_valid_q    <= '0;
      gap_valid_q     <= '0;
      timeout_valid_q <= 1'b0;
    end else begin
      for (int unsigned k = 0; k < 2; k++) begin
        link_valid_q[k] <= s1_valid_q[k] && step[k].link_valid;
        done_valid_q[k] <= s1_valid_q[k] && step[k].done_valid;
        drop_valid_q[k] <= s1_valid_q[k] && step[k].drop_valid;
        gap_valid_q[k]  <= s1_valid_q[k] && step[k].gap;
      end
      drop_valid_q[2] <= scan_hit || walk_hit;
      gap_valid_q[2]  <= walk_hit;
      timeout_valid_q <= scan_hit;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < 2; k++) begin
      link_q[k]     <= step[k].link;
      done_q[k]     <= step[k].done;
      drop_q[k]     <= step[k].drop;
      gap_port_q[k] <= s1_cell_q[k].flow.port;
    end
    drop_q[2].port  <= s1_scan_flow_q.port;
    drop_q[2].head  <= s1_scan_state_q.data.head;
    drop_q[2].cells <= s1_scan_state_q.data.cells;
    gap_port_q[2]   <= s1_scan_flow_q.port;
    timeout_flow_q  <= s1_scan_flow_q;
  end

  assign link_valid_o    = link_valid_q;
  assign link_o          = link_q;
  assign done_valid_o    = done_valid_q;
  assign done_o          = done_q;
  assign drop_valid_o    = drop_valid_q;
  assign drop_o          = drop_q;
  assign gap_valid_o     = gap_valid_q;
  assign gap_port_o      = gap_port_q;
  assign timeout_valid_o = timeout_valid_q;
  assign timeout_port_o  = timeout_flow_q.port;
  assign timeout_flow_o  = timeout_flow_q;

  // ==========================================================================
  // S1 read with forwarding from S2
  // ==========================================================================

  function automatic flow_state_t flow_read(mqv_flow_t flow);
    flow_state_t state;
    if (s1_valid_q[1] && (s1_cell_q[1].flow == flow)) begin
      state = step[1].state;
    end else if (s1_valid_q[0] && (s1_cell_q[0].flow == flow)) begin
      state = step[0].state;
    end else if ((scan_hit || scan_refresh || walk_hit) && (s1_scan_flow_q == flow)) begin
      state = scan_next;
    end else begin
      state = {ctl_q[flow], data_q[flow]};
    end
    return state;
  endfunction

  // The restart walk takes the scan slot and the timeout scan waits
  assign scan_flow = walk_active_q ? mqv_flow_t'({walk_src_q, walk_index_q}) :
      mqv_flow_t'(scan_index_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q   <= '0;
      s1_valid_q   <= '0;
      s1_walk_q    <= 1'b0;
      scan_index_q <= '0;
      now_q        <= '0;
      ready_q      <= 1'b0;
    end else begin
      // A notice carries only the skip count
      s0_valid_q <= rel_valid_i & ~{rel_i[1].notice, rel_i[0].notice} & {2{ready_q}};
      s1_valid_q <= s0_valid_q;
      s1_walk_q  <= walk_active_q;
      if (!walk_active_q) begin
        scan_index_q <= scan_index_q + 1'b1;
      end
      if (slot_start_i) begin
        now_q <= now_q + 1'b1;
      end
      ready_q <= !link_busy_i && !drop_busy_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ready_q) begin
      s0_cell_q <= rel_i;
    end
    s1_cell_q <= s0_cell_q;
    s1_state_q[0] <= flow_read(s0_cell_q[0].flow);
    s1_state_q[1] <= flow_read(s0_cell_q[1].flow);
    s1_same_q <= (&s0_valid_q) && (s0_cell_q[0].flow == s0_cell_q[1].flow);
    s1_gap_same_q   <= (s0_cell_q[1].flow_seq != s0_cell_q[0].flow_seq + 1'b1)
                    || (s0_cell_q[1].skip_total - s0_cell_q[0].skip_total >= SkipBits'(SkipGap));
    s1_scan_flow_q <= scan_flow;
    s1_scan_state_q <= flow_read(scan_flow);
    s1_scan_skip_q <= src_skip_q[scan_flow.src];
  end

  // ==========================================================================
  // Flow table write
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned f = 0; f < Flows; f++) begin
        ctl_q[f] <= '{seen: 1'b0, mode: FlowIdle};
      end
    end else begin
      if (s1_valid_q[0]) begin
        ctl_q[s1_cell_q[0].flow] <= step[0].state.ctl;
      end
      if (s1_valid_q[1]) begin
        ctl_q[s1_cell_q[1].flow] <= step[1].state.ctl;
      end
      if (scan_hit || walk_hit) begin
        ctl_q[s1_scan_flow_q] <= scan_next.ctl;
      end

      // A restart clears every flow of its source at once and marks the
      // open ones for the walk
      for (int unsigned f = 0; f < Flows; f++) begin
        if (restart_fire[f/SrcFlows]) begin
          ctl_q[f].seen <= 1'b0;
          ctl_q[f].mode <= (ctl_q[f].mode == FlowOpen || ctl_q[f].mode == FlowRestart) ?
              FlowRestart : FlowIdle;
        end
      end
    end
  end

  // ==========================================================================
  // Peer restart
  // ==========================================================================

  // A restart of peer x is applied when x's quiet period ends. The flush of
  // x's window is released before then, so its cells still complete or drop
  // their packets under the old state.
  logic [Cfg.NumCores-1:0] restart_seen_q;
  logic [Cfg.NumCores-1:0] restart_q;

  always_comb begin
    restart_fire = '0;
    for (int unsigned x = 0; x < Cfg.NumCores; x++) begin
      restart_fire[x] = restart_seen_q[x] && !restart_q[x] && !peer_restart_i[x] && !peer_quiet_i[x];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_seen_q <= '0;
      restart_q      <= '0;
    end else begin
      restart_seen_q <= (restart_seen_q & ~restart_fire[Cfg.NumCores-1:0]) | peer_restart_i;
      restart_q      <= peer_restart_i;
    end
  end

  // One source is walked at a time, one flow per cycle
  always_comb begin
    walk_start = '0;
    for (int x = NumSrc - 1; x >= 0; x--) begin
      if (walk_pending_q[x]) begin
        walk_start = '0;
        walk_start[x] = !walk_active_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_pending_q <= '0;
      walk_active_q  <= 1'b0;
      walk_src_q     <= '0;
      walk_index_q   <= '0;
    end else begin
      walk_pending_q <= (walk_pending_q & ~walk_start) | restart_fire | walk_retry;
      if (walk_active_q) begin
        walk_index_q <= walk_index_q + 1'b1;
        if (walk_index_q == '1) begin
          walk_active_q <= 1'b0;
        end
      end else if (walk_start != '0) begin
        walk_active_q <= 1'b1;
        walk_index_q  <= '0;
        for (int unsigned x = 0; x < NumSrc; x++) begin
          if (walk_start[x]) walk_src_q <= core_id_t'(x);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q[0]) begin
      data_q[s1_cell_q[0].flow] <= step[0].state.data;
    end
    if (s1_valid_q[1]) begin
      data_q[s1_cell_q[1].flow] <= step[1].state.data;
    end
    if (scan_refresh) begin
      data_q[s1_scan_flow_q].stamp <= now_q;
    end
  end

  assign rel_ready_o = ready_q;
  assign idle_o      = (s0_valid_q == '0) && (s1_valid_q == '0) && (link_valid_q == '0)
                    && (done_valid_q == '0) && (drop_valid_q == '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  for (genvar k = 0; k < 2; k++) begin : g_lane_sva
    a_release_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rel_valid_i[k] && !rel_ready_o |=> rel_valid_i[k] && $stable(
        rel_i[k]
    ));

    a_cell_length :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rel_valid_i[k] && rel_ready_o && !rel_i[k].lost && !rel_i[k].notice
        |-> rel_i[k].len != '0 && rel_i[k].len <= cell_len_t'(PayloadBytes));

    a_open_has_cells :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        s1_valid_q[k] && s1_state_q[k].ctl.mode == FlowOpen |-> s1_state_q[k].data.cells != '0);
  end

  a_scan_drop_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scan_hit |-> !drop_busy_i);
`endif

endmodule
