// ============================================================================
// mqv_reseq.sv : egress resequencer, per-source window and loss timeout
// ============================================================================

module mqv_reseq
  import mqv_pkg::*;
#(
    parameter mqv_cfg_t Cfg = MqvDefaultCfg,
    localparam int unsigned NumLanes = Cfg.NumLinks,
    localparam int unsigned NumSrc = Cfg.NumCores
) (
    input logic        clk_i,
    input logic        rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // only loss_timeout is used here
    input mqv_rt_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        slot_start_i,

    input logic         [NumLanes-1:0] rx_valid_i,
    input mqv_rx_cell_t [NumLanes-1:0] rx_i,

    input logic [NumLanes-1:0]       alloc_valid_i,
    input logic [NumLanes-1:0][11:0] alloc_addr_i,

    output logic     [NumLanes-1:0]       wr_valid_o,
    output logic     [NumLanes-1:0][11:0] wr_addr_o,
    output payload_t [NumLanes-1:0]       wr_data_o,

    output logic          [1:0] rel_valid_o,
    output mqv_rel_cell_t [1:0] rel_o,
    input  logic                rel_ready_i,

    output mqv_reseq_ev_t ev_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned Window = Cfg.WindowCells;
  localparam int unsigned IdxBits = $clog2(Window);
  localparam int unsigned SrcBits = $clog2(NumSrc);
  localparam int unsigned SeqBits = PairSeqBits;
  localparam int unsigned SeqSpace = 1 << SeqBits;
  localparam int unsigned LateStart = SeqSpace - Window / 2;
  localparam int unsigned TimerBits = $bits(cfg_i.loss_timeout);
  localparam int unsigned OutDepth = 8;
  localparam int unsigned OutCntBits = $clog2(OutDepth + 1);
  localparam int unsigned EvBits = 6;
  localparam int unsigned LostBits = 12;
  localparam int unsigned BankBits = 2;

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

  logic  [  NumSrc-1:0][   Window-1:0] present_q;
  logic  [  NumSrc-1:0][   Window-1:0] group_q;
  seq_t  [  NumSrc-1:0]                head_q;
  logic  [  NumSrc-1:0][ SkipBits-1:0] skip_total_q;
  logic  [  NumSrc-1:0][TimerBits-1:0] timer_q;
  logic  [  NumSrc-1:0]                expired_q;

  // skip in flight: found in one cycle, applied in the next
  logic                                skip_valid_q;
  src_t                                skip_src_q;
  seq_t                                skip_dist_q;
  seq_t                                skip_head_q;

  // accepts of the previous cycle, to abort a skip that they overlap
  logic  [NumLanes-1:0]                acc_q;
  src_t  [NumLanes-1:0]                acc_src_q;
  seq_t  [NumLanes-1:0]                acc_off_q;

  // ==========================================================================
  // Arrival check
  // ==========================================================================

  src_t  [NumLanes-1:0]                rx_src;
  seq_t  [NumLanes-1:0]                rx_seq;
  idx_t  [NumLanes-1:0]                rx_idx;
  seq_t  [NumLanes-1:0]                rx_off;
  logic  [NumLanes-1:0]                is_late;
  logic  [NumLanes-1:0]                is_oow;
  logic  [NumLanes-1:0]                is_dup;
  logic  [NumLanes-1:0]                accept;
  desc_t [NumLanes-1:0]                rx_desc;
  logic                                skip_abort;
  logic                                skip_apply;

  // A skip and a cell of the skipped range in one cycle: the skip wins and
  // the cell is late. Offsets are taken from the head after the skip.
  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      automatic logic in_window;
      automatic logic behind_skip;
      automatic seq_t eff_off;

      rx_src[l]   = rx_i[l].hdr.src[SrcBits-1:0];
      rx_seq[l]   = rx_i[l].hdr.pair_seq;
      rx_idx[l]   = rx_seq[l][IdxBits-1:0];
      rx_off[l]   = rx_seq[l] - head_q[rx_src[l]];

      behind_skip = 1'b0;
      eff_off     = rx_off[l];
      if (skip_apply && rx_src[l] == skip_src_q) begin
        behind_skip = rx_off[l] < skip_dist_q;
        eff_off     = rx_seq[l] - skip_head_q;
      end

      in_window = !behind_skip && 32'(eff_off) < Window;
      is_late[l] = rx_valid_i[l] && (behind_skip || 32'(eff_off) >= LateStart);
      is_oow[l]  = rx_valid_i[l] && !behind_skip && 32'(eff_off) >= Window &&
                   32'(eff_off) < LateStart;

      // the lower lane wins between two copies in one cycle
      is_dup[l] = rx_valid_i[l] && in_window && present_q[rx_src[l]][rx_idx[l]];
      for (int m = 0; m < l; m++) begin
        if (rx_valid_i[m] && rx_i[m].hdr.src == rx_i[l].hdr.src && rx_seq[m] == rx_seq[l] &&
            in_window) begin
          is_dup[l] = rx_valid_i[l];
        end
      end
      accept[l]           = rx_valid_i[l] && in_window && !is_dup[l];

      rx_desc[l].port     = rx_i[l].hdr.port;
      rx_desc[l].cls      = rx_i[l].hdr.cls;
      rx_desc[l].flow_seq = rx_i[l].hdr.flow_seq;
      rx_desc[l].sop      = rx_i[l].hdr.sop;
      rx_desc[l].eop      = rx_i[l].hdr.eop;
      rx_desc[l].len      = rx_i[l].hdr.len;
      rx_desc[l].addr     = alloc_valid_i[l] ? alloc_addr_i[l] : '0;
      rx_desc[l].lost     = !alloc_valid_i[l];
    end
  end

  // payload goes straight to the egress buffer with the lane's token
  for (genvar l = 0; l < NumLanes; l++) begin : g_write
    assign wr_valid_o[l] = accept[l] && alloc_valid_i[l];
    assign wr_addr_o[l]  = alloc_addr_i[l];
    assign wr_data_o[l]  = rx_i[l].data;
  end

  // ==========================================================================
  // Entry store
  // ==========================================================================

  logic  [NumLanes-1:0]               hold_valid;
  src_t  [NumLanes-1:0]               hold_src;
  idx_t  [NumLanes-1:0]               hold_idx;
  logic  [         1:0]               rd_valid;
  logic  [         1:0][BankBits-1:0] rd_bank;
  src_t  [         1:0]               rd_src;
  idx_t  [         1:0]               rd_idx;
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

  logic [    NumSrc-1:0]               head_ok;
  logic [    NumSrc-1:0]               next_ok;
  logic [    NumSrc-1:0]               head_seen;
  logic [    NumSrc-1:0][BankBits-1:0] head_bank;
  logic [   SrcBits-1:0]               rr_q;
  logic [OutCntBits-1:0]               out_count;
  logic [           1:0]               inflight_q;
  logic                                issue_room;
  logic                                sel_a_valid;
  src_t                                sel_a;
  logic                                sel_two;
  logic                                sel_b_valid;
  src_t                                sel_b;

  // An entry can be read once its holding register has written the RAM.
  always_comb begin
    for (int s = 0; s < NumSrc; s++) begin
      automatic idx_t h_idx = head_q[s][IdxBits-1:0];
      automatic idx_t n_idx = h_idx + idx_t'(1);
      automatic logic h_pend = 1'b0;
      automatic logic n_pend = 1'b0;
      for (int l = 0; l < NumLanes; l++) begin
        if (hold_valid[l] && hold_src[l] == src_t'(s)) begin
          if (hold_idx[l] == h_idx) h_pend = 1'b1;
          if (hold_idx[l] == n_idx) n_pend = 1'b1;
        end
      end
      head_seen[s] = present_q[s][h_idx];
      head_ok[s]   = head_seen[s] && !h_pend;
      next_ok[s]   = head_ok[s] && present_q[s][n_idx] && !n_pend;
      head_bank[s] = {group_q[s][h_idx], h_idx[0]};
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
    if (sel_a_valid && next_ok[sel_a]) begin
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
    rd_valid   = {sel_two || sel_b_valid, sel_a_valid};
    rd_src[0]  = sel_a;
    rd_idx[0]  = head_q[sel_a][IdxBits-1:0];
    rd_bank[0] = head_bank[sel_a];
    if (sel_two) begin
      rd_src[1]  = sel_a;
      rd_idx[1]  = head_q[sel_a][IdxBits-1:0] + idx_t'(1);
      rd_bank[1] = {group_q[sel_a][rd_idx[1]], rd_idx[1][0]};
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
  src_t          [1:0]               rd_src_q;
  logic          [1:0][SkipBits-1:0] rd_skip_q;
  mqv_rel_cell_t [1:0]               push_cell;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= '0;
      inflight_q <= '0;
    end else begin
      rd_valid_q <= rd_valid;
      inflight_q <= 2'(rd_valid[0]) + 2'(rd_valid[1]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int r = 0; r < 2; r++) begin
      rd_src_q[r]  <= rd_src[r];
      rd_skip_q[r] <= skip_total_q[rd_src[r]];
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
    end
  end

  mqv_reseq_out #(
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (rd_valid_q),
      .push_cell_i(push_cell),
      .rel_valid_o(rel_valid_o),
      .rel_o      (rel_o),
      .rel_ready_i(rel_ready_i),
      .count_o    (out_count)
  );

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

  logic [NumSrc-1:0] hole;
  logic              find_valid;
  src_t              find_src;
  logic [ IdxBits:0] first_up;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ IdxBits:0] first_all;
  /* verilator lint_on UNUSEDSIGNAL */
  idx_t              find_pos;
  seq_t              find_dist;

  // a hole is a missing head with a later entry present
  always_comb begin
    for (int s = 0; s < NumSrc; s++) begin
      hole[s] = !head_seen[s] && |present_q[s];
    end
  end

  // one source per two cycles, lowest number first
  always_comb begin
    automatic logic [Window-1:0] vec;
    automatic logic [Window-1:0] upper;
    automatic idx_t              h_idx;
    find_valid = 1'b0;
    find_src   = '0;
    for (int s = NumSrc - 1; s >= 0; s--) begin
      if (expired_q[s] && hole[s]) begin
        find_valid = !skip_valid_q;
        find_src   = src_t'(s);
      end
    end
    vec   = present_q[find_src];
    h_idx = head_q[find_src][IdxBits-1:0];
    for (int i = 0; i < Window; i++) begin
      upper[i] = vec[i] && idx_t'(i) >= h_idx;
    end
    first_up  = first_set(upper);
    first_all = first_set(vec);
    // a hole has a present entry, so first_all always finds one
    find_pos  = first_up[IdxBits] ? first_up[IdxBits-1:0] : first_all[IdxBits-1:0];
    find_dist = seq_t'(idx_t'(find_pos - h_idx));
  end

  // Cells accepted in the finding cycle may fill the range to be skipped.
  // The skip is then dropped and found again from the new entries.
  always_comb begin
    skip_abort = 1'b0;
    for (int l = 0; l < NumLanes; l++) begin
      if (acc_q[l] && acc_src_q[l] == skip_src_q && acc_off_q[l] < skip_dist_q) begin
        skip_abort = 1'b1;
      end
    end
  end

  assign skip_apply = skip_valid_q && !skip_abort;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_valid_q <= 1'b0;
      acc_q        <= '0;
    end else begin
      skip_valid_q <= find_valid && find_dist != '0;
      acc_q        <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    skip_src_q  <= find_src;
    skip_dist_q <= find_dist;
    skip_head_q <= head_q[find_src] + find_dist;
    acc_src_q   <= rx_src;
    acc_off_q   <= rx_off;
  end

  // ==========================================================================
  // Heads, entries and timers
  // ==========================================================================

  logic [NumSrc-1:0] moved;

  always_comb begin
    // A released head was present, so its hole flag already restarts the
    // timer. Only a skip moves the head past a missing entry.
    moved = '0;
    if (skip_apply) moved[skip_src_q] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      present_q    <= '0;
      head_q       <= '0;
      skip_total_q <= '0;
      timer_q      <= '0;
      expired_q    <= '0;
    end else begin
      // releases
      if (sel_a_valid) begin
        present_q[sel_a][head_q[sel_a][IdxBits-1:0]] <= 1'b0;
        if (sel_two) begin
          present_q[sel_a][rd_idx[1]] <= 1'b0;
          head_q[sel_a] <= head_q[sel_a] + seq_t'(2);
        end else begin
          head_q[sel_a] <= head_q[sel_a] + seq_t'(1);
        end
      end
      if (sel_b_valid) begin
        present_q[sel_b][head_q[sel_b][IdxBits-1:0]] <= 1'b0;
        head_q[sel_b] <= head_q[sel_b] + seq_t'(1);
      end

      // skip
      if (skip_apply) begin
        head_q[skip_src_q]       <= skip_head_q;
        skip_total_q[skip_src_q] <= skip_total_q[skip_src_q] + SkipBits'(skip_dist_q);
      end

      // accepted entries
      for (int l = 0; l < NumLanes; l++) begin
        if (accept[l]) begin
          present_q[rx_src[l]][rx_idx[l]] <= 1'b1;
        end
      end

      // loss timers count slot starts while a hole stays open
      for (int s = 0; s < NumSrc; s++) begin
        if (moved[s] || !hole[s]) begin
          timer_q[s]   <= '0;
          expired_q[s] <= 1'b0;
        end else if (slot_start_i) begin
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
    for (int l = 0; l < NumLanes; l++) begin
      if (accept[l]) begin
        group_q[rx_src[l]][rx_idx[l]] <= 1'(l % 2);
      end
    end
  end

  // ==========================================================================
  // Counter events
  // ==========================================================================

  // Several lanes can hit one source in a cycle while the event is one pulse
  // per cycle, so the surplus drains from a small count.
  logic [NumSrc-1:0][  EvBits-1:0] late_pend_q;
  logic [NumSrc-1:0][  EvBits-1:0] dup_pend_q;
  logic [NumSrc-1:0][  EvBits-1:0] oow_pend_q;
  logic [NumSrc-1:0][  EvBits-1:0] nobuf_pend_q;
  logic [NumSrc-1:0][LostBits-1:0] lost_pend_q;
  logic [NumSrc-1:0][         3:0] late_new;
  logic [NumSrc-1:0][         3:0] dup_new;
  logic [NumSrc-1:0][         3:0] oow_new;
  logic [NumSrc-1:0][         3:0] nobuf_new;
  logic [NumSrc-1:0][ SeqBits-1:0] lost_new;

  always_comb begin
    late_new  = '0;
    dup_new   = '0;
    oow_new   = '0;
    nobuf_new = '0;
    lost_new  = '0;
    for (int l = 0; l < NumLanes; l++) begin
      late_new[rx_src[l]]  = late_new[rx_src[l]] + 4'(is_late[l]);
      dup_new[rx_src[l]]   = dup_new[rx_src[l]] + 4'(is_dup[l]);
      oow_new[rx_src[l]]   = oow_new[rx_src[l]] + 4'(is_oow[l]);
      nobuf_new[rx_src[l]] = nobuf_new[rx_src[l]] + 4'(accept[l] && !alloc_valid_i[l]);
    end
    if (skip_apply) begin
      lost_new[skip_src_q] = skip_dist_q;
    end
  end

  function automatic logic [EvBits-1:0] drain(input logic [EvBits-1:0] pend, input logic [3:0] add,
                                              input logic pulse);
    logic [EvBits:0] sum;
    sum = {1'b0, pend} + (EvBits + 1)'(add) - (EvBits + 1)'(pulse);
    return sum[EvBits] ? '1 : sum[EvBits-1:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_pend_q  <= '0;
      dup_pend_q   <= '0;
      oow_pend_q   <= '0;
      nobuf_pend_q <= '0;
      lost_pend_q  <= '0;
    end else begin
      for (int s = 0; s < NumSrc; s++) begin
        automatic logic [LostBits:0] lost_sum;
        late_pend_q[s]  <= drain(late_pend_q[s], late_new[s], ev_o.late[s]);
        dup_pend_q[s]   <= drain(dup_pend_q[s], dup_new[s], ev_o.dup[s]);
        oow_pend_q[s]   <= drain(oow_pend_q[s], oow_new[s], ev_o.out_of_window[s]);
        nobuf_pend_q[s] <= drain(nobuf_pend_q[s], nobuf_new[s], ev_o.no_buffer[s]);
        lost_sum = {1'b0, lost_pend_q[s]} + (LostBits + 1)'(lost_new[s]) -
                   (LostBits + 1)'(ev_o.lost[s]);
        lost_pend_q[s] <= lost_sum[LostBits] ? '1 : lost_sum[LostBits-1:0];
      end
    end
  end

  always_comb begin
    ev_o = '0;
    for (int s = 0; s < NumSrc; s++) begin
      ev_o.late[s]          = late_pend_q[s] != '0 || late_new[s] != '0;
      ev_o.dup[s]           = dup_pend_q[s] != '0 || dup_new[s] != '0;
      ev_o.out_of_window[s] = oow_pend_q[s] != '0 || oow_new[s] != '0;
      ev_o.no_buffer[s]     = nobuf_pend_q[s] != '0 || nobuf_new[s] != '0;
      ev_o.lost[s]          = lost_pend_q[s] != '0 || lost_new[s] != '0;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // next pair_seq each source must release, kept apart from the heads
  seq_t [NumSrc-1:0] expect_q;
  logic              skip_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q <= '0;
    end else begin
      if (sel_a_valid) expect_q[sel_a] <= expect_q[sel_a] + (sel_two ? seq_t'(2) : seq_t'(1));
      if (sel_b_valid) expect_q[sel_b] <= expect_q[sel_b] + seq_t'(1);
      if (skip_apply) expect_q[skip_src_q] <= expect_q[skip_src_q] + skip_dist_q;
    end
  end

  always_comb begin
    skip_clear = 1'b1;
    for (int i = 0; i < Window; i++) begin
      if (32'(i) < 32'(skip_dist_q) &&
          present_q[skip_src_q][idx_t'(head_q[skip_src_q][IdxBits-1:0] + idx_t'(i))]) begin
        skip_clear = 1'b0;
      end
    end
  end

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane_assert
    a_rx_spacing :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rx_valid_i[l] |=> !rx_valid_i[l] ##1 !rx_valid_i[l] ##1 !rx_valid_i[l]);

    a_rx_data_only :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rx_valid_i[l] |-> rx_i[l].hdr.ctype == CellData && 32'(rx_i[l].hdr.src) < NumSrc);

    a_accept_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        accept[l] |-> !present_q[rx_src[l]][rx_idx[l]] &&
        (skip_apply && rx_src[l] == skip_src_q ?
         32'(seq_t'(rx_seq[l] - skip_head_q)) < Window : 32'(rx_off[l]) < Window));

    a_one_outcome :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rx_valid_i[l] |-> $onehot(
        {accept[l], is_dup[l], is_late[l], is_oow[l]}
    ));

    a_token_used :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_o[l] |-> alloc_valid_i[l]);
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

  a_skip_only_missing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      skip_apply |-> skip_clear && skip_dist_q != '0 && !(sel_a_valid && sel_a == skip_src_q) &&
      !(sel_b_valid && sel_b == skip_src_q));

  a_rel_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(out_count) + 32'(inflight_q) <= OutDepth);

  initial begin
    assert (Window >= 4 && Window <= 256 && (Window & (Window - 1)) == 0)
    else $fatal(1, "WindowCells must be a power of two from 4 to 256");
    assert (NumLanes == 8 && NumSrc <= 8 && NumSrc >= 2)
    else $fatal(1, "resequencer sized for eight lanes and up to eight sources");
  end
`endif

endmodule
