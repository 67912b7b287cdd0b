// ============================================================================
// mqv_reseq.sv : egress resequencer, per-source window and loss timeout
// ============================================================================

module mqv_reseq
  import mqv_pkg::*;
#(
    parameter mqv_cfg_t Cfg = MqvDefaultCfg,
    localparam int unsigned NumLanes = Cfg.NumLinks,
    localparam int unsigned NumSrc = Cfg.NumCores,
    localparam int unsigned LostBits = $clog2(Cfg.WindowCells) + 1
) (
    input logic        clk_i,
    input logic        rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // only loss_timeout is used here
    input mqv_rt_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        slot_start_i,
    input core_id_t    core_id_i,

    input logic [NumSrc-1:0] peer_restart_i,
    input logic [NumSrc-1:0] peer_quiet_i,

    // the payload is read two cycles after the valid
    input logic         [NumLanes-1:0] rx_valid_i,
    input mqv_rx_cell_t [NumLanes-1:0] rx_i,

    // headers of every good cell, for the sequence reports
    input logic     [NumLanes-1:0] rx_hdr_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the type, src, eop and pair_seq are read
    input mqv_hdr_t [NumLanes-1:0] rx_hdr_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [NumLanes-1:0]       alloc_valid_i,
    input logic [NumLanes-1:0][11:0] alloc_addr_i,

    output logic     [NumLanes-1:0]       wr_valid_o,
    output logic     [NumLanes-1:0][11:0] wr_addr_o,
    output payload_t [NumLanes-1:0]       wr_data_o,

    output logic          [1:0] rel_valid_o,
    output mqv_rel_cell_t [1:0] rel_o,
    input  logic                rel_ready_i,

    // Window events for the egress credit scheduler
    output logic        [NumLanes-1:0]               acc_valid_o,
    output mqv_acc_ev_t [NumLanes-1:0]               acc_o,
    output logic        [  NumSrc-1:0]               lost_valid_o,
    output logic        [  NumSrc-1:0][LostBits-1:0] lost_cells_o,
    output pair_seq_t   [  NumSrc-1:0]               head_o,
    output logic        [  NumSrc-1:0]               drained_o,

    // Sequence reports and restart waits, shared with the scheduler
    output logic        [NumSrc-1:0] report_valid_o,
    output mqv_report_t [NumSrc-1:0] report_o,
    output logic        [NumSrc-1:0] restart_wait_o,

    output mqv_reseq_ev_t              ev_o,
    output logic          [NumSrc-1:0] quiet_drop_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned Window = Cfg.WindowCells;
  localparam int unsigned IdxBits = $clog2(Window);
  localparam int unsigned SrcBits = $clog2(NumSrc);
  localparam int unsigned SeqBits = PairSeqBits;
  localparam int unsigned TimerBits = $bits(cfg_i.loss_timeout);
  localparam int unsigned OutDepth = 8;
  localparam int unsigned OutCntBits = $clog2(OutDepth + 1);
  localparam int unsigned BankBits = 2;
  localparam int unsigned QuietBits = 12;

  typedef logic [SeqBits-1:0] seq_t;
  typedef logic [IdxBits-1:0] idx_t;
  typedef logic [SrcBits-1:0] src_t;

  // entry contents kept in RAM
  typedef struct packed {
    port_id_t    port;
    cls_t        cls;
    flow_seq_t   flow_seq;
    logic        sop;
    logic        eop;
    cell_len_t   len;
    logic [11:0] addr;
    logic        lost;
  } desc_t;

  // ==========================================================================
  // State
  // ==========================================================================

  logic     [  NumSrc-1:0][   Window-1:0] present_q;
  logic     [  NumSrc-1:0][   Window-1:0] group_q;
  seq_t     [  NumSrc-1:0]                head_q;
  logic     [  NumSrc-1:0][ SkipBits-1:0] skip_total_q;
  logic     [  NumSrc-1:0][TimerBits-1:0] timer_q;
  logic     [  NumSrc-1:0]                expired_q;
  logic     [  NumSrc-1:0]                moved;
  logic                                   slot_tick_q;

  // skips in flight, one per source: found in one cycle, applied in the next
  logic     [  NumSrc-1:0]                skip_valid_q;
  seq_t     [  NumSrc-1:0]                skip_dist_q;
  seq_t     [  NumSrc-1:0]                skip_head_q;

  // accepts of the previous cycle, to end a skip before them
  logic     [NumLanes-1:0]                acc_q;
  src_t     [NumLanes-1:0]                acc_src_q;
  seq_t     [NumLanes-1:0]                acc_off_q;
  logic     [NumLanes-1:0][ NumLanes-1:0] acc_before_q;

  // end of stream: P ahead with no entry present, and its mark
  logic     [  NumSrc-1:0]                end_open_q;
  idx_t     [  NumSrc-1:0]                end_idx_q;
  logic     [  NumSrc-1:0]                end_empty_q;
  logic     [  NumSrc-1:0]                tail_new_q;

  // window flushes of restarted peers
  logic     [  NumSrc-1:0]                flush_q;
  logic     [  NumSrc-1:0]                wait_q;
  logic     [  NumSrc-1:0]                restart_wait;
  logic     [  NumSrc-1:0]                flush_done;
  logic     [  NumSrc-1:0]                quiet_q;

  // ==========================================================================
  // Arrival check
  // ==========================================================================

  src_t     [NumLanes-1:0]                rx_src;
  idx_t     [NumLanes-1:0]                rx_idx;
  seq_t     [NumLanes-1:0]                rx_off;
  mqv_hdr_t [NumLanes-1:0]                rx_hdr;
  logic     [NumLanes-1:0]                accept;
  logic     [NumLanes-1:0]                is_late;
  logic     [NumLanes-1:0]                is_dup;
  logic     [NumLanes-1:0]                is_oow;
  logic     [NumLanes-1:0]                is_quiet;
  desc_t    [NumLanes-1:0]                rx_desc;
  logic     [         1:0]                rd_valid;
  src_t     [         1:0]                rd_src;
  idx_t     [         1:0]                rd_idx;
  logic     [  NumSrc-1:0]                skip_apply;
  seq_t     [  NumSrc-1:0]                skip_dist;
  seq_t     [  NumSrc-1:0]                skip_head;

  mqv_reseq_check #(
      .Cfg(Cfg)
  ) u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rx_valid_i   (rx_valid_i),
      .rx_i         (rx_i),
      .present_i    (present_q),
      .head_i       (head_q),
      .quiet_i      (restart_wait),
      .clear_i      (rd_valid),
      .clear_src_i  (rd_src),
      .clear_idx_i  (rd_idx),
      .skip_i       (skip_apply),
      .skip_dist_i  (skip_dist),
      .skip_head_i  (skip_head),
      .alloc_valid_i(alloc_valid_i),
      .alloc_addr_i (alloc_addr_i),
      .hdr_o        (rx_hdr),
      .src_o        (rx_src),
      .idx_o        (rx_idx),
      .off_o        (rx_off),
      .accept_o     (accept),
      .late_o       (is_late),
      .dup_o        (is_dup),
      .oow_o        (is_oow),
      .quiet_o      (is_quiet),
      .wr_valid_o   (wr_valid_o),
      .wr_addr_o    (wr_addr_o),
      .wr_data_o    (wr_data_o)
  );

  // the token is taken in the decision cycle, the write follows a cycle later
  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      rx_desc[l].port     = rx_hdr[l].port;
      rx_desc[l].cls      = rx_hdr[l].cls;
      rx_desc[l].flow_seq = rx_hdr[l].flow_seq;
      rx_desc[l].sop      = rx_hdr[l].sop;
      rx_desc[l].eop      = rx_hdr[l].eop;
      rx_desc[l].len      = rx_hdr[l].len;
      rx_desc[l].addr     = alloc_valid_i[l] ? alloc_addr_i[l] : '0;
      rx_desc[l].lost     = !alloc_valid_i[l];
    end
  end

  // ==========================================================================
  // Accepts and skips for the egress credit scheduler
  // ==========================================================================

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      acc_o[l].flow.src  = rx_hdr[l].src;
      acc_o[l].flow.port = rx_hdr[l].port;
      acc_o[l].flow.cls  = rx_hdr[l].cls;
      acc_o[l].len       = rx_hdr[l].len;
      acc_o[l].stored    = alloc_valid_i[l];
    end
    for (int s = 0; s < NumSrc; s++) begin
      lost_valid_o[s] = skip_apply[s];
      lost_cells_o[s] = skip_apply[s] ? LostBits'(skip_dist[s]) : '0;
    end
  end

  assign acc_valid_o = accept;

  // ==========================================================================
  // Entry store
  // ==========================================================================

  logic  [NumLanes-1:0]               hold_valid;
  src_t  [NumLanes-1:0]               hold_src;
  idx_t  [NumLanes-1:0]               hold_idx;
  logic  [         1:0][BankBits-1:0] rd_bank;
  desc_t [         1:0]               rd_desc;

  mqv_reseq_store #(
      .Cfg   (Cfg),
      .desc_t(desc_t)
  ) u_store (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .load_i      (accept),
      .load_src_i  (rx_src),
      .load_idx_i  (rx_idx),
      .load_desc_i (rx_desc),
      .hold_valid_o(hold_valid),
      .hold_src_o  (hold_src),
      .hold_idx_o  (hold_idx),
      .rd_valid_i  (rd_valid),
      .rd_bank_i   (rd_bank),
      .rd_src_i    (rd_src),
      .rd_idx_i    (rd_idx),
      .rd_desc_o   (rd_desc)
  );

  // ==========================================================================
  // Release selection
  // ==========================================================================

  localparam int unsigned Ahead = 4;

  logic [    NumSrc-1:0][   Ahead-1:0]               ahead_ok;
  logic [    NumSrc-1:0][   Ahead-1:0][BankBits-1:0] ahead_bank;
  logic [    NumSrc-1:0][   Ahead-1:0]               ahead_ok_q;
  logic [    NumSrc-1:0][   Ahead-1:0][BankBits-1:0] ahead_bank_q;
  logic [    NumSrc-1:0][         1:0]               shift_q;
  logic [    NumSrc-1:0]                             stale_q;
  logic [    NumSrc-1:0]                             head_ok;
  logic [    NumSrc-1:0]                             next_ok;
  logic [    NumSrc-1:0]                             head_seen;
  logic [    NumSrc-1:0][BankBits-1:0]               head_bank;
  logic [    NumSrc-1:0][BankBits-1:0]               next_bank;
  logic [    NumSrc-1:0][         1:0]               released;
  logic [   SrcBits-1:0]                             rr_q;
  logic [OutCntBits-1:0]                             out_count;
  logic [           1:0]                             inflight_q;
  logic                                              issue_room;
  logic                                              sel_a_valid;
  src_t                                              sel_a;
  logic                                              sel_two;
  logic                                              sel_b_valid;
  src_t                                              sel_b;
  logic [    NumSrc-1:0]                             notice_q;
  logic                                              note_valid;
  src_t                                              note_src;
  logic [           1:0]                             note_lane;
  logic [           1:0]                             lane_valid;

  // Lookahead of the first entries from each head, a cycle before the
  // selection. An entry can be read once its holding register has written
  // the RAM. A cell accepted in the lookahead cycle is seen a cycle later.
  always_comb begin
    for (int s = 0; s < NumSrc; s++) begin
      automatic idx_t h_idx = head_q[s][IdxBits-1:0];
      head_seen[s] = present_q[s][h_idx];
      for (int k = 0; k < Ahead; k++) begin
        automatic idx_t a_idx = h_idx + idx_t'(k);
        automatic logic pend = 1'b0;
        for (int l = 0; l < NumLanes; l++) begin
          if (hold_valid[l] && hold_src[l] == src_t'(s) && hold_idx[l] == a_idx) pend = 1'b1;
        end
        ahead_ok[s][k]   = present_q[s][a_idx] && !pend;
        ahead_bank[s][k] = {group_q[s][a_idx], a_idx[0]};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_ok_q <= '0;
      shift_q    <= '0;
      stale_q    <= '0;
    end else begin
      ahead_ok_q <= ahead_ok;
      shift_q    <= released;
      stale_q    <= moved;
    end
  end

  always_ff @(posedge clk_i) begin
    ahead_bank_q <= ahead_bank;
  end

  // The lookahead was taken before the previous cycle's releases, so it is
  // read past the entries released then. A skip makes it void for a cycle.
  always_comb begin
    for (int s = 0; s < NumSrc; s++) begin
      head_ok[s]   = !stale_q[s] && ahead_ok_q[s][shift_q[s]];
      next_ok[s]   = head_ok[s] && ahead_ok_q[s][shift_q[s]+2'd1];
      head_bank[s] = ahead_bank_q[s][shift_q[s]];
      next_bank[s] = ahead_bank_q[s][shift_q[s]+2'd1];
    end
  end

  assign issue_room = 32'(out_count) + 32'(inflight_q) + 2 <= OutDepth;

  // lane 0 takes the first ready source from the pointer, lane 1 the next
  // entry of that source or the head of another source in another bank
  always_comb begin
    sel_a_valid = 1'b0;
    sel_a       = '0;
    sel_two     = 1'b0;
    sel_b_valid = 1'b0;
    sel_b       = '0;
    for (int k = NumSrc - 1; k >= 0; k--) begin
      automatic src_t s = src_t'((int'(rr_q) + k) % NumSrc);
      if (head_ok[s]) begin
        sel_a_valid = issue_room;
        sel_a       = s;
      end
    end

    // A flushing source goes first, so that its flush ends within its bound.
    for (int k = NumSrc - 1; k >= 0; k--) begin
      automatic src_t s = src_t'((int'(rr_q) + k) % NumSrc);
      if (head_ok[s] && flush_q[s]) begin
        sel_a_valid = issue_room;
        sel_a       = s;
      end
    end
    // A skip notice takes the second lane, or the first when nothing is read
    note_valid = 1'b0;
    note_src   = '0;
    for (int s = NumSrc - 1; s >= 0; s--) begin
      if (notice_q[s]) begin
        note_valid = issue_room;
        note_src   = src_t'(s);
      end
    end

    if (note_valid) begin
      sel_two = 1'b0;
    end else if (sel_a_valid && next_ok[sel_a]) begin
      sel_two = 1'b1;
    end else if (sel_a_valid) begin
      for (int k = NumSrc - 1; k >= 1; k--) begin
        automatic src_t s = src_t'((int'(sel_a) + k) % NumSrc);
        if (head_ok[s] && head_bank[s] != head_bank[sel_a]) begin
          sel_b_valid = 1'b1;
          sel_b       = s;
        end
      end
    end
  end

  always_comb begin
    released = '0;
    if (sel_a_valid) released[sel_a] = sel_two ? 2'd2 : 2'd1;
    if (sel_b_valid) released[sel_b] = 2'd1;
  end

  always_comb begin
    note_lane  = !note_valid ? 2'b00 : sel_a_valid ? 2'b10 : 2'b01;
    rd_valid   = {sel_two || sel_b_valid, sel_a_valid};
    lane_valid = rd_valid | note_lane;
    rd_src[0]  = sel_a;
    rd_idx[0]  = head_q[sel_a][IdxBits-1:0];
    rd_bank[0] = head_bank[sel_a];
    if (sel_two) begin
      rd_src[1]  = sel_a;
      rd_idx[1]  = head_q[sel_a][IdxBits-1:0] + idx_t'(1);
      rd_bank[1] = next_bank[sel_a];
    end else begin
      rd_src[1]  = sel_b;
      rd_idx[1]  = head_q[sel_b][IdxBits-1:0];
      rd_bank[1] = head_bank[sel_b];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q <= '0;
    end else if (sel_a_valid) begin
      rr_q <= src_t'((int'(sel_a) + 1) % NumSrc);
    end
  end

  // ==========================================================================
  // Release output
  // ==========================================================================

  logic          [1:0]               rd_valid_q;
  logic          [1:0]               note_q;
  src_t          [1:0]               rd_src_q;
  logic          [1:0][SkipBits-1:0] rd_skip_q;
  mqv_rel_cell_t [1:0]               push_cell;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= '0;
      note_q     <= '0;
      inflight_q <= '0;
    end else begin
      rd_valid_q <= lane_valid;
      note_q     <= note_lane;
      inflight_q <= 2'(lane_valid[0]) + 2'(lane_valid[1]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int r = 0; r < 2; r++) begin
      rd_src_q[r]  <= note_lane[r] ? note_src : rd_src[r];
      rd_skip_q[r] <= skip_total_q[note_lane[r]?note_src : rd_src[r]];
    end
  end

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      push_cell[r].flow.src   = core_id_t'(rd_src_q[r]);
      push_cell[r].flow.port  = rd_desc[r].port;
      push_cell[r].flow.cls   = rd_desc[r].cls;
      push_cell[r].flow_seq   = rd_desc[r].flow_seq;
      push_cell[r].sop        = rd_desc[r].sop;
      push_cell[r].eop        = rd_desc[r].eop;
      push_cell[r].len        = rd_desc[r].len;
      push_cell[r].addr       = rd_desc[r].addr;
      push_cell[r].skip_total = rd_skip_q[r];
      push_cell[r].lost       = rd_desc[r].lost;
      push_cell[r].notice     = 1'b0;
      if (note_q[r]) begin
        push_cell[r]            = '0;
        push_cell[r].flow.src   = core_id_t'(rd_src_q[r]);
        push_cell[r].skip_total = rd_skip_q[r];
        push_cell[r].notice     = 1'b1;
      end
    end
  end

  logic [NumSrc-1:0] out_held;

  mqv_reseq_out #(
      .Depth (OutDepth),
      .NumSrc(NumSrc)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (rd_valid_q),
      .push_cell_i(push_cell),
      .rel_valid_o(rel_valid_o),
      .rel_o      (rel_o),
      .rel_ready_i(rel_ready_i),
      .count_o    (out_count),
      .held_src_o (out_held)
  );

  // Head and drain flag of each source. The head in cycle c counts the
  // entries read and skipped before c. The flag is set in cycle c exactly
  // when every entry of the source read in c or before has passed the
  // release handshake in c or earlier. An entry read in cycle r therefore
  // clears it from r, through the read register and the queue, until the
  // cycle of its handshake, which is r + 2 at the earliest. Skip notices
  // carry no entry and leave the flag alone.
  always_comb begin
    for (int s = 0; s < NumSrc; s++) begin
      drained_o[s] = !out_held[s];
      for (int r = 0; r < 2; r++) begin
        if (rd_valid[r] && rd_src[r] == src_t'(s)) drained_o[s] = 1'b0;
        if (rd_valid_q[r] && !note_q[r] && rd_src_q[r] == src_t'(s)) drained_o[s] = 1'b0;
      end
    end
  end

  assign head_o = head_q;

  // ==========================================================================
  // Loss skip: find the first present entry, then apply
  // ==========================================================================

  // Lowest set bit of a vector in a tree of two-input steps.
  function automatic logic [IdxBits:0] first_set(input logic [Window-1:0] vec);
    logic [Window-1:0]              found;
    logic [Window-1:0][IdxBits-1:0] pos;
    for (int i = 0; i < Window; i++) begin
      found[i] = vec[i];
      pos[i]   = idx_t'(i);
    end
    for (int step = 1; step < Window; step *= 2) begin
      for (int i = 0; i + step < Window; i += 2 * step) begin
        if (!found[i] && found[i+step]) begin
          found[i] = 1'b1;
          pos[i]   = pos[i+step];
        end
      end
    end
    return {found[0], pos[0]};
  endfunction

  logic [  NumSrc-1:0]               hole;
  logic [  NumSrc-1:0]               due;
  logic [  NumSrc-1:0]               pick;
  logic [  NumSrc-1:0]               find_valid_q;
  seq_t [  NumSrc-1:0]               find_dist;
  logic [  NumSrc-1:0]               find_found;
  logic [  NumSrc-1:0][NumLanes-1:0] in_range;
  logic [NumLanes-1:0][NumLanes-1:0] acc_before;

  // A hole is a missing head with a later entry present, or with no entry
  // present and the last report's P ahead. The P term was registered a cycle
  // earlier, so it is void for a cycle after the head moves.
  always_comb begin
    for (int s = 0; s < NumSrc; s++) begin
      hole[s] = !head_seen[s] && (|present_q[s] ||
          (end_open_q[s] && !stale_q[s] && shift_q[s] == '0 && !quiet_q[s]));
    end
  end

  // A missing head is also due once an entry after it has aged, so that
  // runs of missing entries between present ones need no timeout each.
  logic [NumSrc-1:0] aged;

  mqv_reseq_age #(
      .Cfg      (Cfg),
      .TimerBits(TimerBits)
  ) u_age (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .slot_start_i  (slot_start_i),
      .slot_tick_i   (slot_tick_q),
      .loss_timeout_i(cfg_i.loss_timeout),
      .head_i        (head_q),
      .clear_i       (quiet_q),
      .accept_i      (accept),
      .src_i         (rx_src),
      .off_i         (rx_off),
      .aged_o        (aged)
  );

  // Every source has a search of its own, so the skips of all sources whose
  // timers expire at one slot start land together in phase 2. The search
  // takes two cycles, so a source is picked in the slot-start cycle in which
  // its timer expires.
  always_comb begin
    for (int s = 0; s < NumSrc; s++) begin
      due[s]  = expired_q[s] || flush_q[s] || aged[s] ||
          (slot_tick_q && (timer_q[s] + TimerBits'(1) >= cfg_i.loss_timeout || timer_q[s] == '1));
      pick[s] = due[s] && hole[s] && !find_valid_q[s] && !skip_valid_q[s];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      find_valid_q <= '0;
    end else begin
      find_valid_q <= pick;
    end
  end

  // The head of a source with a hole stays put until its skip, and the
  // entries hold the cells accepted in the pick cycle, so the search reads
  // them directly. The end mark stands in for the first present entry when
  // no entry was present in the pick cycle.
  for (genvar s = 0; s < NumSrc; s++) begin : g_find
    logic [Window-1:0] stop;
    logic [Window-1:0] upper;
    logic [ IdxBits:0] first_up;
    logic [ IdxBits:0] first_all;
    idx_t              h_idx;
    idx_t              pos;

    always_comb begin
      h_idx = head_q[s][IdxBits-1:0];
      for (int i = 0; i < Window; i++) begin
        stop[i]  = present_q[s][i] || (end_open_q[s] && end_idx_q[s] == idx_t'(i));
        upper[i] = stop[i] && idx_t'(i) >= h_idx;
      end
      first_up      = first_set(upper);
      first_all     = first_set(stop);
      find_found[s] = first_all[IdxBits];
      pos           = first_up[IdxBits] ? first_up[IdxBits-1:0] : first_all[IdxBits-1:0];
      find_dist[s]  = seq_t'(idx_t'(pos - h_idx));
    end
  end

  // Accepts of the same source with a lower offset, for the skip cycle
  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      for (int m = 0; m < NumLanes; m++) begin
        acc_before[l][m] = rx_src[l] == rx_src[m] && rx_off[m] < rx_off[l];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_valid_q <= '0;
      acc_q        <= '0;
    end else begin
      for (int s = 0; s < NumSrc; s++) begin
        skip_valid_q[s] <= find_valid_q[s] && find_found[s] && find_dist[s] != '0;
      end
      acc_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NumSrc; s++) begin
      skip_dist_q[s] <= find_dist[s];
      skip_head_q[s] <= head_q[s] + find_dist[s];
    end
    acc_src_q    <= rx_src;
    acc_off_q    <= rx_off;
    acc_before_q <= acc_before;
  end

  // Cells accepted in the finding cycle may fall inside the range to be
  // skipped. The skip then ends before the first of them and still lands in
  // phase 2, and a head cell among them cancels it.
  always_comb begin
    for (int s = 0; s < NumSrc; s++) begin
      for (int l = 0; l < NumLanes; l++) begin
        in_range[s][l] = acc_q[l] && acc_src_q[l] == src_t'(s) && acc_off_q[l] < skip_dist_q[s];
      end
      skip_dist[s] = skip_dist_q[s];
      skip_head[s] = skip_head_q[s];
      for (int l = 0; l < NumLanes; l++) begin
        if (in_range[s][l] && (in_range[s] & acc_before_q[l]) == '0) begin
          skip_dist[s] = acc_off_q[l];
          skip_head[s] = head_q[s] + acc_off_q[l];
        end
      end
      skip_apply[s] = skip_valid_q[s] && skip_dist[s] != '0;
    end
  end

  // An end skip stops at P, or before a cell that arrived meanwhile, which
  // is then released. At P it releases no entry, so a notice carries the new
  // skip count to reassembly.
  logic [NumSrc-1:0] end_find_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_find_q <= '0;
      notice_q   <= '0;
    end else begin
      end_find_q <= find_valid_q & end_open_q;
      for (int s = 0; s < NumSrc; s++) begin
        notice_q[s] <= (notice_q[s] && !(note_valid && note_src == src_t'(s))) ||
            (skip_apply[s] && end_find_q[s] && skip_dist[s] == skip_dist_q[s]);
      end
    end
  end

  // ==========================================================================
  // Heads, entries and timers
  // ==========================================================================


  // Slot starts are taken one cycle late, as the cells are, so a cell keeps
  // its place before or after a slot start as seen at the RX output.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_tick_q <= 1'b0;
    end else begin
      slot_tick_q <= slot_start_i;
    end
  end

  always_comb begin
    // A released head was present, so its hole flag already restarts the
    // timer. Only a skip or the end of a flush moves the head otherwise.
    moved = skip_apply | flush_done;
  end

  // ==========================================================================
  // Flush on a peer restart
  // ==========================================================================

  // A flush releases the present entries and skips the missing ones before
  // them at once, without the timer. It ends when the window is empty, and
  // the head then returns to 0. Cells of the source are dropped from the
  // cycle after the pulse until the restart wait ends, because the scheduler
  // ignores the releases of the source until then.
  always_comb begin
    for (int s = 0; s < NumSrc; s++) begin
      flush_done[s] = flush_q[s] && present_q[s] == '0 && !find_valid_q[s] && !skip_valid_q[s];
    end
  end

  // Every peer is quiet from reset until the first quiet period ends, and the
  // reset value covers the cycle before the registered level follows. The
  // window is empty after reset, so no wait for a flush is needed.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= '0;
      quiet_q <= '1;
    end else begin
      flush_q <= peer_restart_i | (flush_q & ~flush_done);
      quiet_q <= peer_quiet_i | peer_restart_i | (flush_q & ~flush_done);
    end
  end

  // Accepts set entries through a row per lane and source and a column per
  // lane and index, so an accept drives eight gates rather than the window.
  logic [  NumSrc-1:0][Window-1:0] present_clear;
  logic [  NumSrc-1:0][Window-1:0] present_set;
  logic [  NumSrc-1:0][Window-1:0] odd_set;
  logic [NumLanes-1:0][NumSrc-1:0] set_row;
  logic [NumLanes-1:0][Window-1:0] set_col;

  always_comb begin
    present_clear = '0;
    for (int r = 0; r < 2; r++) begin
      if (rd_valid[r]) present_clear[rd_src[r]][rd_idx[r]] = 1'b1;
    end
    present_set = '0;
    odd_set     = '0;
    for (int l = 0; l < NumLanes; l++) begin
      set_col[l] = Window'(1) << rx_idx[l];
      for (int s = 0; s < NumSrc; s++) begin
        set_row[l][s] = accept[l] && rx_src[l] == src_t'(s);
        if (set_row[l][s]) begin
          present_set[s] = present_set[s] | set_col[l];
          if (l % 2 == 1) odd_set[s] = odd_set[s] | set_col[l];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      present_q <= '0;
    end else begin
      present_q <= (present_q & ~present_clear) | present_set;
    end
  end

  logic [NumSrc-1:0] accept_src;

  always_comb begin
    accept_src = '0;
    for (int l = 0; l < NumLanes; l++) begin
      accept_src = accept_src | set_row[l];
    end
  end

  // Empty windows, the first cell of a source into one, and those that stay
  // empty
  logic [NumSrc-1:0] win_empty;
  logic [NumSrc-1:0] first_in;
  logic [NumSrc-1:0] stay_empty;

  always_comb begin
    for (int s = 0; s < NumSrc; s++) begin
      win_empty[s] = present_q[s] == '0;
    end
  end

  assign first_in   = win_empty & accept_src;
  assign stay_empty = win_empty & ~accept_src;

  // ==========================================================================
  // Sequence reports
  // ==========================================================================

  // Every cell of a source below the P of its last report has been stamped, so
  // missing entries before P with no entry present are lost once the timer
  // expires. Reports are taken on the source's static path, here and in the
  // egress credit scheduler, outside the restart wait.
  logic        [NumSrc-1:0] report_in;
  mqv_report_t [NumSrc-1:0] report;
  seq_t        [NumSrc-1:0] tail_q;
  logic        [NumSrc-1:0] tail_valid_q;
  seq_t        [NumSrc-1:0] tail_dist;
  logic        [NumSrc-1:0] tail_ahead;

  // The wait runs from a restart pulse until the quiet period and the flush
  // have ended and the last release of the flush has reached the scheduler.
  // The quiet period outlasts every cell and report of the earlier epoch on
  // the static link, so a report taken after the wait is one of the new epoch.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      wait_q <= peer_restart_i | (wait_q & (quiet_q | ~drained_o));
    end
  end

  assign restart_wait   = wait_q | quiet_q;
  assign restart_wait_o = restart_wait;

  always_comb begin
    for (int s = 0; s < NumSrc; s++) begin
      automatic logic [SrcBits-1:0] link = SrcBits'(core_id_i) - src_t'(s);
      report_in[s] = rx_hdr_valid_i[link] && rx_hdr_i[link].src == core_id_t'(s) &&
          (rx_hdr_i[link].ctype == CellIdle || rx_hdr_i[link].ctype == CellSleep) &&
          rx_hdr_i[link].eop && !peer_restart_i[s] && !restart_wait[s];
      report[s].port = rx_hdr_i[link].port;
      report[s].cls = rx_hdr_i[link].cls;
      report[s].count = {rx_hdr_i[link].sop, rx_hdr_i[link].flow_seq};
      report[s].pos = rx_hdr_i[link].pair_seq;
    end
  end

  assign report_valid_o = report_in;
  assign report_o       = report;

  // P is used while it lies 1 to Window entries beyond the head
  always_comb begin
    for (int s = 0; s < NumSrc; s++) begin
      tail_dist[s]  = tail_q[s] - head_q[s];
      tail_ahead[s] = tail_valid_q[s] && tail_dist[s] != '0 && 32'(tail_dist[s]) <= Window;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q       <= '0;
      tail_valid_q <= '0;
      tail_new_q   <= '0;
    end else begin
      tail_new_q <= '0;
      for (int s = 0; s < NumSrc; s++) begin
        if (peer_restart_i[s]) begin
          tail_valid_q[s] <= 1'b0;
        end else begin
          if (report_in[s]) begin
            tail_q[s]       <= report[s].pos;
            tail_valid_q[s] <= 1'b1;
            tail_new_q[s]   <= !tail_valid_q[s] || report[s].pos != tail_q[s];
          end else if (!tail_ahead[s]) begin
            tail_valid_q[s] <= 1'b0;
          end
        end
      end
    end
  end

  // A P a whole window ahead sits on the head's own index, so the mark goes
  // one entry back and the last entry waits for a second timeout.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_open_q  <= '0;
      end_empty_q <= '0;
    end else begin
      for (int s = 0; s < NumSrc; s++) begin
        end_empty_q[s] <= stay_empty[s];
        end_open_q[s]  <= tail_ahead[s] && stay_empty[s] && !quiet_q[s] && !peer_restart_i[s];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NumSrc; s++) begin
      end_idx_q[s] <= tail_q[s][IdxBits-1:0] - idx_t'(32'(tail_dist[s]) == Window);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q       <= '0;
      skip_total_q <= '0;
      timer_q      <= '0;
      expired_q    <= '0;
    end else begin
      // releases
      if (sel_a_valid) begin
        head_q[sel_a] <= head_q[sel_a] + (sel_two ? seq_t'(2) : seq_t'(1));
      end
      if (sel_b_valid) begin
        head_q[sel_b] <= head_q[sel_b] + seq_t'(1);
      end

      // skips
      for (int s = 0; s < NumSrc; s++) begin
        if (skip_apply[s]) begin
          head_q[s]       <= skip_head[s];
          skip_total_q[s] <= skip_total_q[s] + SkipBits'(skip_dist[s]);
        end
      end

      // flushed windows
      for (int s = 0; s < NumSrc; s++) begin
        if (flush_done[s]) begin
          head_q[s] <= '0;
        end
      end

      // Loss timers count slot starts while a hole stays open. With no entry
      // present a new P restarts the timer, because the cells just below it
      // may still be on their way, and so does the first cell into an empty
      // window, whose skip would otherwise cover cells sent beside it.
      for (int s = 0; s < NumSrc; s++) begin
        if (moved[s] || !hole[s] || (tail_new_q[s] && end_empty_q[s]) || first_in[s]) begin
          timer_q[s]   <= '0;
          expired_q[s] <= 1'b0;
        end else if (slot_tick_q) begin
          if (timer_q[s] != '1) begin
            timer_q[s] <= timer_q[s] + TimerBits'(1);
          end
          if (timer_q[s] + TimerBits'(1) >= cfg_i.loss_timeout || timer_q[s] == '1) begin
            expired_q[s] <= 1'b1;
          end
        end
      end
    end
  end

  // lane group of each entry, read only while the entry is present
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NumSrc; s++) begin
      group_q[s] <= (group_q[s] & ~present_set[s]) | odd_set[s];
    end
  end

  // ==========================================================================
  // Counter events
  // ==========================================================================

  // Lane outcomes are registered before they are counted per source, so the
  // count adders stay off the accept path.
  logic          [NumLanes-1:0]                 late_q;
  logic          [NumLanes-1:0]                 dup_q;
  logic          [NumLanes-1:0]                 oow_q;
  logic          [NumLanes-1:0]                 nobuf_q;
  logic          [NumLanes-1:0]                 quiet_lane_q;
  logic          [  NumSrc-1:0][ QuietBits-1:0] quiet_pend_q;
  src_t          [NumLanes-1:0]                 ev_src_q;
  logic          [  NumSrc-1:0]                 lost_valid_q;
  logic          [  NumSrc-1:0][EvLostBits-1:0] lost_q;
  mqv_reseq_ev_t                                ev_d;
  mqv_reseq_ev_t                                ev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_q       <= '0;
      dup_q        <= '0;
      oow_q        <= '0;
      nobuf_q      <= '0;
      quiet_lane_q <= '0;
      lost_valid_q <= '0;
    end else begin
      late_q       <= is_late;
      dup_q        <= is_dup;
      oow_q        <= is_oow;
      nobuf_q      <= accept & ~alloc_valid_i;
      quiet_lane_q <= is_quiet;
      lost_valid_q <= skip_apply;
    end
  end

  always_ff @(posedge clk_i) begin
    ev_src_q <= rx_src;
    for (int s = 0; s < NumSrc; s++) begin
      lost_q[s] <= EvLostBits'(skip_dist[s]);
    end
  end

  always_comb begin
    ev_d = '0;
    for (int s = 0; s < NumSrc; s++) begin
      for (int l = 0; l < NumLanes; l++) begin
        if (ev_src_q[l] == src_t'(s)) begin
          ev_d.late[s]          = ev_d.late[s] + ev_count_t'(late_q[l]);
          ev_d.dup[s]           = ev_d.dup[s] + ev_count_t'(dup_q[l]);
          ev_d.out_of_window[s] = ev_d.out_of_window[s] + ev_count_t'(oow_q[l]);
          ev_d.no_buffer[s]     = ev_d.no_buffer[s] + ev_count_t'(nobuf_q[l]);
        end
      end
    end
    for (int s = 0; s < NumSrc; s++) begin
      if (lost_valid_q[s]) begin
        ev_d.lost[s] = lost_q[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_q <= '0;
    end else begin
      ev_q <= ev_d;
    end
  end

  assign ev_o = ev_q;

  // Quiet drops feed a counter that takes one event per cycle, so a burst of
  // up to eight in a cycle is kept as a backlog and drained one per cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_pend_q <= '0;
    end else begin
      for (int s = 0; s < NumSrc; s++) begin
        automatic ev_count_t dropped = '0;
        for (int l = 0; l < NumLanes; l++) begin
          dropped = dropped + ev_count_t'(quiet_lane_q[l] && ev_src_q[l] == src_t'(s));
        end
        quiet_pend_q[s] <= quiet_pend_q[s] + QuietBits'(dropped) - QuietBits'(quiet_drop_o[s]);
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NumSrc; s++) begin
      quiet_drop_o[s] = quiet_pend_q[s] != '0;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // next pair_seq each source must release, kept apart from the heads
  seq_t [NumSrc-1:0] expect_q;
  logic [NumSrc-1:0] skip_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q <= '0;
    end else begin
      if (sel_a_valid) expect_q[sel_a] <= expect_q[sel_a] + (sel_two ? seq_t'(2) : seq_t'(1));
      if (sel_b_valid) expect_q[sel_b] <= expect_q[sel_b] + seq_t'(1);
      for (int s = 0; s < NumSrc; s++) begin
        if (skip_apply[s]) expect_q[s] <= expect_q[s] + skip_dist[s];
        if (flush_done[s]) expect_q[s] <= '0;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NumSrc; s++) begin
      skip_clear[s] = 1'b1;
      for (int i = 0; i < Window; i++) begin
        if (32'(i) < 32'(skip_dist[s]) &&
            present_q[s][idx_t'(head_q[s][IdxBits-1:0] + idx_t'(i))]) begin
          skip_clear[s] = 1'b0;
        end
      end
    end
  end

  a_release_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sel_a_valid |-> head_q[sel_a] == expect_q[sel_a] && present_q[sel_a][rd_idx[0]]);

  a_release_second :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sel_b_valid |-> head_q[sel_b] == expect_q[sel_b] && sel_b != sel_a &&
      present_q[sel_b][rd_idx[1]]);

  a_no_double_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sel_two |-> present_q[sel_a][rd_idx[1]] && !sel_b_valid);

  for (genvar s = 0; s < NumSrc; s++) begin : g_skip_sva
    a_skip_only_missing :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        skip_apply[s] |-> skip_clear[s] && skip_dist[s] != '0 &&
        !(sel_a_valid && sel_a == src_t'(s)) && !(sel_b_valid && sel_b == src_t'(s)));

    // verilog_format: off
    a_skip_lands_in_phase_two :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        skip_valid_q[s] |-> $past(slot_tick_q, 2) || $past(expired_q[s], 2) ||
        $past(flush_q[s], 2) || $past(aged[s], 2));
    // verilog_format: on

    a_flush_no_accept :
    assert property (@(posedge clk_i) disable iff (!rst_ni) flush_q[s] |-> !accept_src[s]);

    a_quiet_backlog :
    assert property (@(posedge clk_i) disable iff (!rst_ni) quiet_pend_q[s] <= QuietBits'(4000));
  end

  // An end skip stops at the P it was found with, or before a cell that
  // arrived meanwhile.
  seq_t [NumSrc-1:0] end_pos_q;
  seq_t [NumSrc-1:0] end_pos_find_q;

  always_ff @(posedge clk_i) begin
    end_pos_q      <= tail_q;
    end_pos_find_q <= end_pos_q;
  end

  for (genvar s = 0; s < NumSrc; s++) begin : g_end_sva
    a_end_skip_at_report :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        skip_apply[s] && end_find_q[s] |->
        32'(seq_t'(end_pos_find_q[s] - skip_head[s])) < 32'(Window));

    a_end_only_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        find_valid_q[s] && end_open_q[s] |-> present_q[s] == '0);

    a_no_report_in_restart :
    assert property (@(posedge clk_i) disable iff (!rst_ni) tail_valid_q[s] |-> !wait_q[s]);
  end

  a_rel_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(out_count) + 32'(inflight_q) <= OutDepth);

  // Entries read and not yet through the release handshake, per source
  logic [NumSrc-1:0][4:0] rel_pending_q;
  logic [NumSrc-1:0][1:0] rel_read;
  logic [NumSrc-1:0][1:0] rel_shaken;

  always_comb begin
    for (int s = 0; s < NumSrc; s++) begin
      rel_read[s]   = '0;
      rel_shaken[s] = '0;
      for (int r = 0; r < 2; r++) begin
        rel_read[s] = rel_read[s] + 2'(rd_valid[r] && rd_src[r] == src_t'(s));
        rel_shaken[s] = rel_shaken[s] + 2'(rel_ready_i && rel_valid_o[r] && !rel_o[r].notice &&
            rel_o[r].flow.src == core_id_t'(s));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_pending_q <= '0;
    end else begin
      for (int s = 0; s < NumSrc; s++) begin
        rel_pending_q[s] <= rel_pending_q[s] + 5'(rel_read[s]) - 5'(rel_shaken[s]);
      end
    end
  end

  for (genvar s = 0; s < NumSrc; s++) begin : g_drained_sva
    a_drained_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        drained_o[s] == (rel_pending_q[s] + 5'(rel_read[s]) == 5'(rel_shaken[s])));
  end

  initial begin
    assert (Window >= 4 && Window <= 256 && (Window & (Window - 1)) == 0)
    else $fatal(1, "WindowCells must be a power of two from 4 to 256");
    assert (NumLanes == 8 && NumSrc <= 8 && NumSrc >= 2)
    else $fatal(1, "resequencer sized for eight lanes and up to eight sources");
  end
`endif

endmodule
