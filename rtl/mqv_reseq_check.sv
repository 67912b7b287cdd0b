// ============================================================================
// mqv_reseq_check.sv : resequencer arrival check, lookup then decision
// ============================================================================

module mqv_reseq_check
  import mqv_pkg::*;
#(
    parameter mqv_cfg_t Cfg = MqvDefaultCfg,
    localparam int unsigned NumLanes = Cfg.NumLinks,
    localparam int unsigned NumSrc = Cfg.NumCores,
    localparam int unsigned Window = Cfg.WindowCells,
    localparam int unsigned SrcBits = $clog2(NumSrc),
    localparam int unsigned IdxBits = $clog2(Window)
) (
    input logic clk_i,
    input logic rst_ni,

    // A payload stays on its lane for the two cycles after its valid, as the
    // RX link holds it until its next cell.
    input logic         [NumLanes-1:0] rx_valid_i,
    input mqv_rx_cell_t [NumLanes-1:0] rx_i,

    input logic      [NumSrc-1:0][Window-1:0] present_i,
    input pair_seq_t [NumSrc-1:0]             head_i,

    // sources whose cells are dropped in the decision cycle
    input logic [NumSrc-1:0] quiet_i,

    // entries released in this cycle
    input logic [1:0]              clear_i,
    input logic [1:0][SrcBits-1:0] clear_src_i,
    input logic [1:0][IdxBits-1:0] clear_idx_i,

    // skips landing in this cycle
    input logic      [NumSrc-1:0] skip_i,
    input pair_seq_t [NumSrc-1:0] skip_dist_i,
    input pair_seq_t [NumSrc-1:0] skip_head_i,

    input logic [NumLanes-1:0]       alloc_valid_i,
    input logic [NumLanes-1:0][11:0] alloc_addr_i,

    // decision, one cycle after the cell
    output mqv_hdr_t  [NumLanes-1:0]              hdr_o,
    output logic      [NumLanes-1:0][SrcBits-1:0] src_o,
    output logic      [NumLanes-1:0][IdxBits-1:0] idx_o,
    output pair_seq_t [NumLanes-1:0]              off_o,
    output logic      [NumLanes-1:0]              accept_o,
    output logic      [NumLanes-1:0]              late_o,
    output logic      [NumLanes-1:0]              dup_o,
    output logic      [NumLanes-1:0]              oow_o,
    output logic      [NumLanes-1:0]              quiet_o,

    // egress writes, one cycle after the decision
    output logic     [NumLanes-1:0]       wr_valid_o,
    output logic     [NumLanes-1:0][11:0] wr_addr_o,
    output payload_t [NumLanes-1:0]       wr_data_o
);

  localparam int unsigned SeqSpace = 1 << PairSeqBits;
  localparam int unsigned LateStart = SeqSpace - Window / 2;

  typedef logic [SrcBits-1:0] src_t;
  typedef logic [IdxBits-1:0] idx_t;

  // ==========================================================================
  // Lookup stage
  // ==========================================================================

  mqv_hdr_t [NumLanes-1:0] look_hdr;
  logic     [NumLanes-1:0] look_taken;
  logic     [NumLanes-1:0] look_twin;

  // Only the fields the window keeps are loaded, the rest stay zero
  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      automatic src_t s = rx_i[l].hdr.src[SrcBits-1:0];
      automatic idx_t i = rx_i[l].hdr.pair_seq[IdxBits-1:0];
      automatic logic [Window-1:0] idx_hot;

      look_hdr[l]          = '0;
      look_hdr[l].src      = rx_i[l].hdr.src;
      look_hdr[l].pair_seq = rx_i[l].hdr.pair_seq;
      look_hdr[l].port     = rx_i[l].hdr.port;
      look_hdr[l].cls      = rx_i[l].hdr.cls;
      look_hdr[l].flow_seq = rx_i[l].hdr.flow_seq;
      look_hdr[l].sop      = rx_i[l].hdr.sop;
      look_hdr[l].eop      = rx_i[l].hdr.eop;
      look_hdr[l].len      = rx_i[l].hdr.len;

      // one-hot index and source keep the select fanout low
      idx_hot              = Window'(1) << i;
      look_taken[l]        = 1'b0;
      for (int r = 0; r < NumSrc; r++) begin
        if (s == src_t'(r) && |(present_i[r] & idx_hot)) look_taken[l] = 1'b1;
      end

      // a copy on a lower lane in the same cycle
      look_twin[l] = 1'b0;
      for (int m = 0; m < l; m++) begin
        if (rx_valid_i[m] && rx_i[m].hdr.src == rx_i[l].hdr.src &&
            rx_i[m].hdr.pair_seq == rx_i[l].hdr.pair_seq) begin
          look_twin[l] = 1'b1;
        end
      end
    end
  end

  logic     [NumLanes-1:0] valid_q;
  mqv_hdr_t [NumLanes-1:0] hdr_q;
  logic     [NumLanes-1:0] taken_q;
  logic     [NumLanes-1:0] twin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= rx_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < NumLanes; l++) begin
      if (rx_valid_i[l]) begin
        hdr_q[l]   <= look_hdr[l];
        taken_q[l] <= look_taken[l];
        twin_q[l]  <= look_twin[l];
      end
    end
  end

  // ==========================================================================
  // Forwarding of the updates made after the lookup
  // ==========================================================================

  // The lookup read the window before the accepts and releases of its own
  // cycle were written, so those are kept for one cycle and applied here.
  logic [NumLanes-1:0] acc_q;
  src_t [NumLanes-1:0] acc_src_q;
  idx_t [NumLanes-1:0] acc_idx_q;
  logic [         1:0] clear_q;
  src_t [         1:0] clear_src_q;
  idx_t [         1:0] clear_idx_q;
  logic [NumLanes-1:0] accept;
  src_t [NumLanes-1:0] src;
  idx_t [NumLanes-1:0] idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q   <= '0;
      clear_q <= '0;
    end else begin
      acc_q   <= accept;
      clear_q <= clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    acc_src_q   <= src;
    acc_idx_q   <= idx;
    clear_src_q <= clear_src_i;
    clear_idx_q <= clear_idx_i;
  end

  // ==========================================================================
  // Decision stage
  // ==========================================================================

  pair_seq_t [NumLanes-1:0] seq;
  pair_seq_t [NumLanes-1:0] off;
  logic      [NumLanes-1:0] taken;
  logic      [NumLanes-1:0] is_late;
  logic      [NumLanes-1:0] is_oow;
  logic      [NumLanes-1:0] is_dup;
  logic      [NumLanes-1:0] is_quiet;

  // A skip and a cell of the skipped range in one cycle: the skip wins and
  // the cell is late. Offsets are taken from the head after the skip.
  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      automatic logic      in_window;
      automatic logic      behind_skip;
      automatic pair_seq_t eff_off;
      automatic logic      released;
      automatic logic      filled;

      src[l]      = hdr_q[l].src[SrcBits-1:0];
      seq[l]      = hdr_q[l].pair_seq;
      idx[l]      = seq[l][IdxBits-1:0];
      off[l]      = seq[l] - head_i[src[l]];

      behind_skip = 1'b0;
      eff_off     = off[l];
      if (skip_i[src[l]]) begin
        behind_skip = off[l] < skip_dist_i[src[l]];
        eff_off     = seq[l] - skip_head_i[src[l]];
      end

      released = 1'b0;
      for (int r = 0; r < 2; r++) begin
        if (clear_q[r] && clear_src_q[r] == src[l] && clear_idx_q[r] == idx[l]) begin
          released = 1'b1;
        end
      end
      filled = 1'b0;
      for (int m = 0; m < NumLanes; m++) begin
        if (acc_q[m] && acc_src_q[m] == src[l] && acc_idx_q[m] == idx[l]) begin
          filled = 1'b1;
        end
      end
      taken[l] = (taken_q[l] && !released) || filled;

      // a quiet source takes no other outcome
      is_quiet[l] = valid_q[l] && quiet_i[src[l]];

      in_window = !behind_skip && 32'(eff_off) < Window;
      is_late[l] = valid_q[l] && !is_quiet[l] && (behind_skip || 32'(eff_off) >= LateStart);
      is_oow[l]   = valid_q[l] && !is_quiet[l] && !behind_skip && 32'(eff_off) >= Window &&
          32'(eff_off) < LateStart;

      // the lower lane wins between two copies in one cycle
      is_dup[l] = valid_q[l] && !is_quiet[l] && in_window && (taken[l] || twin_q[l]);
      accept[l] = valid_q[l] && !is_quiet[l] && in_window && !is_dup[l];
    end
  end

  assign hdr_o    = hdr_q;
  assign src_o    = src;
  assign idx_o    = idx;
  assign off_o    = off;
  assign accept_o = accept;
  assign late_o   = is_late;
  assign dup_o    = is_dup;
  assign oow_o    = is_oow;
  assign quiet_o  = is_quiet;

  // ==========================================================================
  // Egress write
  // ==========================================================================

  // The write uses the token seen in the decision cycle. The egress buffer
  // may take that token off the lane in the write cycle and still accepts it.
  logic [NumLanes-1:0]       wr_valid_q;
  logic [NumLanes-1:0][11:0] wr_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= '0;
    end else begin
      wr_valid_q <= accept & alloc_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    wr_addr_q <= alloc_addr_i;
  end

  for (genvar l = 0; l < NumLanes; l++) begin : g_write
    assign wr_data_o[l] = rx_i[l].data;
  end

  assign wr_valid_o = wr_valid_q;
  assign wr_addr_o  = wr_addr_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  for (genvar l = 0; l < NumLanes; l++) begin : g_lane_assert
    a_rx_spacing :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rx_valid_i[l] |=> !rx_valid_i[l] ##1 !rx_valid_i[l] ##1 !rx_valid_i[l]);

    a_rx_data_only :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rx_valid_i[l] |-> rx_i[l].hdr.ctype == CellData && 32'(rx_i[l].hdr.src) < NumSrc);

    a_payload_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rx_valid_i[l] |=> $stable(
        rx_i[l].data
    ) ##1 $stable(
        rx_i[l].data
    ));

    // the forwarded lookup equals the window as it is now
    a_taken_forwarded :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[l] |-> taken[l] == present_i[src[l]][idx[l]]);

    a_accept_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        accept[l] |-> !present_i[src[l]][idx[l]] &&
        (skip_i[src[l]] ?
         32'(pair_seq_t'(seq[l] - skip_head_i[src[l]])) < Window : 32'(off[l]) < Window));

    a_one_outcome :
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[l] |-> $onehot(
        {accept[l], is_dup[l], is_late[l], is_oow[l], is_quiet[l]}
    ));

    a_token_used :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        accept[l] && alloc_valid_i[l] |=> wr_valid_o[l] && wr_addr_o[l] == $past(
        alloc_addr_i[l]
    ));
  end
`endif

endmodule
