// ============================================================================
// mqv_reseq_age.sv : resequencer entry ages for the loss skip
// ============================================================================

module mqv_reseq_age
  import mqv_pkg::*;
#(
    parameter mqv_cfg_t Cfg = MqvDefaultCfg,
    parameter int unsigned TimerBits = 10,
    localparam int unsigned NumLanes = Cfg.NumLinks,
    localparam int unsigned NumSrc = Cfg.NumCores,
    localparam int unsigned SrcBits = $clog2(NumSrc)
) (
    input logic clk_i,
    input logic rst_ni,

    // slot start as the links see it, and one cycle later as the window does
    input logic                 slot_start_i,
    input logic                 slot_tick_i,
    input logic [TimerBits-1:0] loss_timeout_i,

    input pair_seq_t [NumSrc-1:0] head_i,
    input logic      [NumSrc-1:0] clear_i,

    // decisions of the arrival check, offsets from the head of that cycle
    input logic      [NumLanes-1:0]              accept_i,
    input logic      [NumLanes-1:0][SrcBits-1:0] src_i,
    input pair_seq_t [NumLanes-1:0]              off_i,

    output logic [NumSrc-1:0] aged_o
);

  // ==========================================================================
  // Sizes and types
  // ==========================================================================

  // A source sends at most eight cells per slot, so in 255 slots its head
  // moves less than 2,048 + 512 entries and 12 bits tell ahead from behind.
  localparam int unsigned Rows = 256;
  localparam int unsigned RowBits = $clog2(Rows);
  localparam int unsigned ExtBits = 12;
  localparam int unsigned LapBits = ExtBits - PairSeqBits;
  localparam int unsigned Window = Cfg.WindowCells;
  localparam int unsigned MaxAge = Rows - 1;

  typedef logic [ExtBits-1:0] ext_t;
  typedef logic [RowBits-1:0] row_t;
  typedef logic [LapBits-1:0] lap_t;
  typedef logic [SrcBits-1:0] src_t;

  typedef struct packed {
    logic valid;
    ext_t seq;
  } mark_t;

  // ==========================================================================
  // Extended heads
  // ==========================================================================

  // The head counts laps of the 9-bit sequence, so that an entry marked many
  // slots ago is never taken for one of the window as it is now.
  lap_t      [NumSrc-1:0] lap_q;
  pair_seq_t [NumSrc-1:0] head_prev_q;
  lap_t      [NumSrc-1:0] lap_now;
  ext_t      [NumSrc-1:0] head_ext;

  always_comb begin
    for (int s = 0; s < NumSrc; s++) begin
      lap_now[s]  = lap_q[s] + lap_t'(head_i[s] < head_prev_q[s]);
      head_ext[s] = {lap_now[s], head_i[s]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lap_q       <= '0;
      head_prev_q <= '0;
    end else begin
      lap_q       <= lap_now;
      head_prev_q <= head_i;
    end
  end

  function automatic logic ahead(input ext_t seq, input ext_t head);
    return 32'(ext_t'(seq - head)) < Window;
  endfunction

  // ==========================================================================
  // Newest accept of each source in a cycle
  // ==========================================================================

  logic      [NumLanes-1:0] acc_q;
  src_t      [NumLanes-1:0] acc_src_q;
  pair_seq_t [NumLanes-1:0] acc_off_q;
  ext_t      [NumLanes-1:0] acc_seq_q;
  mark_t     [  NumSrc-1:0] newest;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
    end else begin
      acc_q <= accept_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < NumLanes; l++) begin
      acc_src_q[l] <= src_i[l];
      acc_off_q[l] <= off_i[l];
      acc_seq_q[l] <= head_ext[src_i[l]] + ext_t'(off_i[l]);
    end
  end

  // Lanes of one source in one cycle share the head of their offsets, so the
  // largest offset is the newest entry. The pick is a tree of pairs to keep
  // it off the eight-lane chain.
  typedef struct packed {
    logic      valid;
    pair_seq_t off;
    ext_t      seq;
  } cand_t;

  function automatic cand_t newer(input cand_t a, input cand_t b);
    if (!a.valid || (b.valid && b.off > a.off)) return b;
    return a;
  endfunction

  cand_t [NumSrc-1:0][2*NumLanes-2:0] pick_tree;

  always_comb begin
    for (int s = 0; s < NumSrc; s++) begin
      for (int l = 0; l < NumLanes; l++) begin
        pick_tree[s][NumLanes-1+l].valid = acc_q[l] && acc_src_q[l] == src_t'(s);
        pick_tree[s][NumLanes-1+l].off   = acc_off_q[l];
        pick_tree[s][NumLanes-1+l].seq   = acc_seq_q[l];
      end
      for (int n = NumLanes - 2; n >= 0; n--) begin
        pick_tree[s][n] = newer(pick_tree[s][2*n+1], pick_tree[s][2*n+2]);
      end
      newest[s].valid = pick_tree[s][0].valid;
      newest[s].seq   = pick_tree[s][0].seq;
    end
  end

  // ==========================================================================
  // Newest accept of each source in the slot
  // ==========================================================================

  mark_t [NumSrc-1:0] slot_q;
  mark_t [NumSrc-1:0] slot_merged;

  always_comb begin
    for (int s = 0; s < NumSrc; s++) begin
      slot_merged[s] = slot_q[s];
      if (!ahead(slot_q[s].seq, head_ext[s])) slot_merged[s].valid = 1'b0;
      if (newest[s].valid && (!slot_merged[s].valid ||
          ext_t'(newest[s].seq - head_ext[s]) > ext_t'(slot_q[s].seq - head_ext[s]))) begin
        slot_merged[s] = newest[s];
      end
      if (clear_i[s]) slot_merged[s].valid = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else begin
      for (int s = 0; s < NumSrc; s++) begin
        slot_q[s] <= slot_merged[s];
        if (slot_tick_i) slot_q[s].valid <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // One row per slot, read LOSS_TIMEOUT slots later
  // ==========================================================================

  row_t                               slot_row_q;
  row_t                               read_row;
  logic                               closed_q;
  row_t                               closed_row_q;
  mark_t [   NumSrc-1:0]              closed_mark_q;
  mark_t [   NumSrc-1:0]              row_rdata;
  logic                               age_on;
  logic  [   NumSrc-1:0]              due_ok;
  logic  [   NumSrc-1:0][RowBits-1:0] since_q;
  logic  [TimerBits-1:0]              timeout_q;

  // The timeout of the read is kept for the slot start that uses the row,
  // because a commit may land between the two. At a timeout of one slot the
  // row would be read in the cycle that closes it, so entries age only from
  // two slots on.
  assign age_on   = timeout_q >= TimerBits'(2) && 32'(timeout_q) <= MaxAge;
  assign read_row = slot_row_q + row_t'(1) - row_t'(loss_timeout_i);

  // The closing row is written one cycle after the tick, from a register,
  // which keeps the newest-accept pick off the RAM pins. The next read comes
  // at the following slot start, three cycles later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_q <= 1'b0;
    end else begin
      closed_q <= slot_tick_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_tick_i) begin
      closed_row_q  <= slot_row_q;
      closed_mark_q <= slot_merged;
    end
  end

  mqv_ram_1r1w #(
      .Depth(Rows),
      .Width($bits(closed_mark_q))
  ) u_rows (
      .clk_i  (clk_i),
      .we_i   (closed_q),
      .waddr_i(closed_row_q),
      .wdata_i(closed_mark_q),
      .re_i   (slot_start_i),
      .raddr_i(read_row),
      .rdata_o(row_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_row_q <= '0;
      timeout_q  <= '0;
    end else begin
      if (slot_tick_i) slot_row_q <= slot_row_q + row_t'(1);
      if (slot_start_i) timeout_q <= loss_timeout_i;
    end
  end

  // A row is used only if it was written after reset and after the source's
  // last restart, because its sequence numbers belong to that pair state.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q <= '0;
    end else begin
      for (int s = 0; s < NumSrc; s++) begin
        if (clear_i[s]) begin
          since_q[s] <= '0;
        end else if (slot_tick_i && since_q[s] != row_t'(MaxAge)) begin
          since_q[s] <= since_q[s] + row_t'(1);
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NumSrc; s++) begin
      due_ok[s] = slot_tick_i && age_on && !clear_i[s] && row_rdata[s].valid &&
          32'(since_q[s]) + 1 >= 32'(timeout_q) && ahead(row_rdata[s].seq, head_ext[s]);
    end
  end

  // ==========================================================================
  // Newest aged entry of each source
  // ==========================================================================

  // An aged entry ahead of the head has not been released, so it is present
  mark_t [NumSrc-1:0] aged_q;
  logic  [NumSrc-1:0] aged_ok;

  always_comb begin
    for (int s = 0; s < NumSrc; s++) begin
      aged_ok[s] = aged_q[s].valid && ahead(aged_q[s].seq, head_ext[s]) && !clear_i[s];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aged_q <= '0;
    end else begin
      for (int s = 0; s < NumSrc; s++) begin
        if (due_ok[s] && (!aged_ok[s] ||
            ext_t'(row_rdata[s].seq - head_ext[s]) > ext_t'(aged_q[s].seq - head_ext[s]))) begin
          aged_q[s] <= row_rdata[s];
        end else begin
          aged_q[s].valid <= aged_ok[s];
        end
      end
    end
  end

  assign aged_o = aged_ok | due_ok;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (Window <= 256 && NumLanes <= 8)
    else $fatal(1, "entry ages sized for a 256-cell window and eight lanes");
  end

  a_read_before_tick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_start_i |=> slot_tick_i);

  a_write_before_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) closed_q |-> !slot_start_i);
`endif

endmodule
