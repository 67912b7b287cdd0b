// ============================================================================
// mqv_segmenter.sv : one host channel cut into cells
// ============================================================================

module mqv_segmenter
  import mqv_pkg::*;
#(
    parameter mqv_cfg_t Cfg = MqvDefaultCfg,
    parameter type axis_req_t = mqv_axis_req_t,
    parameter type axis_rsp_t = mqv_axis_rsp_t,
    localparam int unsigned CountBits = $clog2(Cfg.MaxPktCells + 1)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         run_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the chassis-common low bits are stamped
    input  slot_t                        slot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  axis_req_t                    axis_req_i,
    output axis_rsp_t                    axis_rsp_o,
    output mqv_voq_t                     lookup_voq_o,
    input  logic                         admit_i,
    output logic                         cell_valid_o,
    input  logic                         cell_ready_i,
    output mqv_icell_t                   cell_o,
    output logic                         end_req_o,
    output mqv_pkt_end_t                 req_end_o,
    output logic                         end_hold_o,
    output logic                         head_valid_o,
    output target_t                      head_slot_o,
    input  logic                         end_grant_i,
    output logic                         end_valid_o,
    input  logic                         end_ready_i,
    output mqv_pkt_end_t                 end_o,
    output mqv_voq_t                     open_voq_o,
    output logic         [CountBits-1:0] open_cells_o,
    output logic                         commit_valid_o,
    output mqv_voq_t                     commit_voq_o,
    output logic         [CountBits-1:0] commit_cells_o,
    output logic                         ev_pkt_in_o,
    output logic                         ev_drop_admit_o,
    output logic                         ev_drop_tkeep_o,
    output logic                         ev_drop_oversize_o,
    output logic                         idle_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned ChunkBytes = 16;
  localparam int unsigned ChunkBits = ChunkBytes * 8;
  localparam int unsigned CellChunks = PayloadBytes / ChunkBytes;
  localparam int unsigned BeatChunks = BeatBytes / ChunkBytes;
  localparam int unsigned PosBits = $clog2(CellChunks);
  localparam int unsigned WrapPos = CellChunks - BeatChunks;
  localparam int unsigned CellEntries = 3;
  localparam int unsigned EntryBits = $clog2(CellEntries);
  localparam int unsigned FillBits = $clog2(CellEntries + 1);
  localparam int unsigned EndEntries = 4;
  localparam int unsigned EndFillBits = $clog2(EndEntries + 1);
  localparam int unsigned OversizeBeat = MaxPktBytes / BeatBytes;
  localparam int unsigned BeatIdxBits = $clog2(OversizeBeat + 1);
  localparam int unsigned ByteCntBits = $clog2(BeatBytes + 1);
  localparam int unsigned TotalBits = ByteCntBits + 2;

  typedef logic [PosBits-1:0] pos_t;
  typedef logic [EntryBits-1:0] entry_idx_t;
  typedef logic [CountBits-1:0] count_t;
  typedef logic [CellChunks-1:0][ChunkBits-1:0] cell_data_t;
  typedef logic [BeatChunks-1:0][ChunkBits-1:0] beat_chunks_t;

  typedef struct packed {
    beat_t                data;
    logic [BeatBytes-1:0] keep;
    logic                 last;
    mqv_voq_t             voq;
    target_t              slot;
  } in_beat_t;

  typedef struct packed {
    cell_len_t len;
    logic      sop;
    logic      eop;
    mqv_voq_t  voq;
  } cell_tag_t;

  typedef struct packed {
    mqv_pkt_end_t pkt_end;
    logic [FillBits-1:0] ahead;
  } end_entry_t;

  // ==========================================================================
  // Input register and skid
  // ==========================================================================

  in_beat_t beat_in;
  in_beat_t beat_q;
  in_beat_t skid_q;
  logic     beat_valid_q;
  logic     skid_valid_q;
  logic     skid_valid_d;
  logic     tready;
  logic     accept;
  logic     fire;

  always_comb begin
    beat_in.data     = axis_req_i.tdata;
    beat_in.keep     = axis_req_i.tkeep;
    beat_in.last     = axis_req_i.tlast;
    beat_in.voq.om   = axis_req_i.tdest[5:3];
    beat_in.voq.port = axis_req_i.tdest[2:0];
    beat_in.voq.cls  = axis_req_i.tuser[1:0];
    beat_in.slot     = slot_i[TargetBits-1:0];
  end

  assign tready = run_i && !skid_valid_q;
  assign accept = axis_req_i.tvalid && tready;
  assign skid_valid_d = skid_valid_q ? !fire : (accept && beat_valid_q && !fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (!beat_valid_q || fire) begin
        beat_valid_q <= skid_valid_q || accept;
      end
      skid_valid_q <= skid_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!beat_valid_q || fire) begin
      if (skid_valid_q) begin
        beat_q <= skid_q;
      end else if (accept) begin
        beat_q <= beat_in;
      end
    end
    if (accept && beat_valid_q && !fire) begin
      skid_q <= beat_in;
    end
  end

  always_comb begin
    axis_rsp_o        = '0;
    axis_rsp_o.tready = tready;
  end

  assign lookup_voq_o = beat_q.voq;

  // ==========================================================================
  // Beat checks and cell geometry
  // ==========================================================================

  logic                        in_pkt_q;
  logic                        keep_q;
  pos_t                        pos_q;
  logic      [BeatIdxBits-1:0] beat_idx_q;
  count_t                      cells_made_q;
  mqv_voq_t                    pkt_voq_q;

  logic                        sop_beat;
  logic                        live;
  logic      [ByteCntBits-1:0] nbytes;
  logic                        keep_full;
  logic                        keep_gap;
  logic                        keep_err;
  logic                        oversize;
  logic                        admit_now;
  logic                        good;
  pos_t                        pos;
  pos_t                        pos_next;
  logic                        wrap;
  pos_t                        spill;
  logic      [  TotalBits-1:0] total;
  logic                        two_cells;
  logic      [            1:0] ncells;
  logic      [            1:0] npush;
  mqv_voq_t                    cur_voq;
  logic                        first_cell;
  cell_len_t                   len_first;
  cell_len_t                   len_second;

  always_comb begin
    nbytes   = '0;
    keep_gap = 1'b0;
    for (int b = 0; b < BeatBytes; b++) begin
      nbytes = nbytes + ByteCntBits'(beat_q.keep[b]);
    end
    for (int b = 0; b + 1 < BeatBytes; b++) begin
      keep_gap = keep_gap | (beat_q.keep[b+1] & ~beat_q.keep[b]);
    end
  end

  assign keep_full = &beat_q.keep;
  assign keep_err  = beat_q.last ? (keep_gap || !beat_q.keep[0]) : !keep_full;
  assign sop_beat  = !in_pkt_q;
  assign oversize  = !sop_beat && (beat_idx_q >= BeatIdxBits'(OversizeBeat));
  assign live      = sop_beat || keep_q;
  assign admit_now = sop_beat ? admit_i : keep_q;
  assign good      = admit_now && !keep_err && !oversize;
  assign cur_voq   = sop_beat ? beat_q.voq : pkt_voq_q;

  // Chunk position of the beat inside the cell being filled
  always_comb begin
    pos       = sop_beat ? '0 : pos_q;
    wrap      = pos >= pos_t'(WrapPos);
    spill     = wrap ? pos - pos_t'(WrapPos) : '0;
    total     = TotalBits'({pos, 4'b0000}) + TotalBits'(nbytes);
    two_cells = beat_q.last && (total > TotalBits'(PayloadBytes));
    if (beat_q.last) begin
      ncells   = two_cells ? 2'd2 : 2'd1;
      pos_next = '0;
    end else begin
      ncells   = wrap ? 2'd1 : 2'd0;
      pos_next = wrap ? spill : pos + pos_t'(BeatChunks);
    end
    first_cell = sop_beat || (cells_made_q == '0);
    len_first  = (beat_q.last && !two_cells) ? cell_len_t'(total) : cell_len_t'(PayloadBytes);
    len_second = cell_len_t'(total - TotalBits'(PayloadBytes));
  end

  // ==========================================================================
  // Cell buffer
  // ==========================================================================

  entry_idx_t                     head_q;
  logic         [   FillBits-1:0] fill_q;
  logic         [   FillBits-1:0] fill_d;
  entry_idx_t                     tail;
  entry_idx_t                     tail_next;
  logic                           room_ok;
  logic                           write_tail;
  logic                           write_spill;
  logic                           pop;
  beat_chunks_t                   chunks;
  cell_data_t                     rotated;
  logic         [ CellChunks-1:0] in_window;

  logic         [EndFillBits-1:0] end_fill_q;

  // Buffer positions wrap at an entry count that need not be a power of two
  function automatic entry_idx_t entry_step(entry_idx_t base, logic [FillBits-1:0] step);
    logic [FillBits:0] sum;
    sum = (FillBits + 1)'(base) + (FillBits + 1)'(step);
    if (sum >= (FillBits + 1)'(CellEntries)) begin
      sum = sum - (FillBits + 1)'(CellEntries);
    end
    return entry_idx_t'(sum);
  endfunction

  assign tail      = entry_step(head_q, fill_q);
  assign tail_next = entry_step(tail, FillBits'(1));

  // Room for every cell this beat may complete and for a partial cell left over
  always_comb begin
    room_ok = (FillBits + 1)'(fill_q) + (FillBits + 1)'(ncells) + (FillBits + 1)'(pos_next != '0)
              <= (FillBits + 1)'(CellEntries);
    room_ok = room_ok && (end_fill_q < EndFillBits'(EndEntries));
  end

  assign fire        = beat_valid_q && (!live || room_ok);
  assign write_tail  = fire && live;
  assign write_spill = write_tail && (spill != '0) && (!beat_q.last || two_cells);
  assign npush       = (fire && good) ? ncells : 2'd0;

  // Rotate the beat's 16-byte chunks onto cell positions
  always_comb begin
    for (int k = 0; k < BeatChunks; k++) begin
      for (int b = 0; b < ChunkBytes; b++) begin
        chunks[k][8*b+:8] = beat_q.keep[k*ChunkBytes+b] ? beat_q.data[8*(k*ChunkBytes+b)+:8] : 8'h00;
      end
    end
    for (int i = 0; i < CellChunks; i++) begin
      rotated[i] = '0;
      in_window[i] = (pos_t'(i) >= pos) && ({1'b0, pos_t'(i)} <= {1'b0, pos} + (PosBits + 1)'(BeatChunks - 1));
      for (int k = 0; k < BeatChunks; k++) begin
        if (pos == pos_t'((i - k + CellChunks) % CellChunks)) begin
          rotated[i] = rotated[i] | chunks[k];
        end
      end
    end
  end

  // Each chunk position is a RAM column of its own, so the part of a beat
  // that ends one cell and the part that starts the next are written in the
  // same cycle at two entries. Chunks past a cell's length are not cleared
  // on the write, and the read masks them by the length instead.
  localparam int unsigned FlopBitsMax = 4096;
  localparam bit ColumnMacro = CellEntries * CellChunks * ChunkBits > FlopBitsMax;

  logic       [ CellChunks-1:0]                chunk_we;
  entry_idx_t [ CellChunks-1:0]                chunk_waddr;
  cell_tag_t  [CellEntries-1:0]                cell_tag_q;
  logic       [CellEntries-1:0]                tag_we;
  cell_tag_t  [CellEntries-1:0]                tag_wdata;
  logic       [ CellChunks-1:0][ChunkBits-1:0] column_rdata;
  entry_idx_t                                  head_next;

  always_comb begin
    for (int i = 0; i < CellChunks; i++) begin
      chunk_we[i]    = write_tail && in_window[i];
      chunk_waddr[i] = tail;
      if (write_spill && (pos_t'(i) < spill)) begin
        chunk_we[i]    = 1'b1;
        chunk_waddr[i] = tail_next;
      end
    end
    for (int e = 0; e < CellEntries; e++) begin
      tag_we[e] = 1'b0;
      tag_wdata[e] = '{
          len: len_first,
          sop: first_cell,
          eop: beat_q.last && !two_cells,
          voq: cur_voq
      };
      if (write_tail && (tail == entry_idx_t'(e))) begin
        tag_we[e] = ncells != 2'd0;
      end
      if (write_spill && (tail_next == entry_idx_t'(e))) begin
        tag_we[e]    = two_cells;
        tag_wdata[e] = '{len: len_second, sop: 1'b0, eop: 1'b1, voq: cur_voq};
      end
    end
  end

  // The head of the next cycle is read, so the cell at the head is on the
  // RAM outputs in the cycle it is offered
  for (genvar i = 0; i < CellChunks; i++) begin : gen_column
    mqv_ram_1r1w #(
        .Depth     (CellEntries),
        .Width     (ChunkBits),
        .ForceMacro(ColumnMacro)
    ) u_column (
        .clk_i  (clk_i),
        .we_i   (chunk_we[i]),
        .waddr_i(chunk_waddr[i]),
        .wdata_i(rotated[i]),
        .re_i   (1'b1),
        .raddr_i(head_next),
        .rdata_o(column_rdata[i])
    );
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < CellEntries; e++) begin
      if (tag_we[e]) begin
        cell_tag_q[e] <= tag_wdata[e];
      end
    end
  end

  // Write forwarding
  //
  // A column read in the cycle of its write returns the old chunk. The beat
  // is kept for one cycle with, per column, the chunk that was written into
  // the entry being read.
  localparam int unsigned BeatChunkBits = $clog2(BeatChunks);

  beat_chunks_t                                     fwd_chunks_q;
  logic         [CellChunks-1:0]                    fwd_hit_q;
  logic         [CellChunks-1:0][BeatChunkBits-1:0] fwd_sel_q;
  logic         [CellChunks-1:0][BeatChunkBits-1:0] fwd_sel;

  // Beat chunk that lands on each cell chunk
  always_comb begin
    for (int i = 0; i < CellChunks; i++) begin
      if (pos_t'(i) >= pos) begin
        fwd_sel[i] = BeatChunkBits'(pos_t'(i) - pos);
      end else begin
        fwd_sel[i] = BeatChunkBits'(pos_t'(i) + pos_t'(CellChunks) - pos);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_hit_q <= '0;
    end else begin
      for (int i = 0; i < CellChunks; i++) begin
        fwd_hit_q[i] <= chunk_we[i] && (chunk_waddr[i] == head_next);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_tail) begin
      fwd_chunks_q <= chunks;
      fwd_sel_q    <= fwd_sel;
    end
  end

  assign fill_d = fill_q + FillBits'(npush) - FillBits'(pop);

  // ==========================================================================
  // Packet state
  // ==========================================================================

  logic push_end;
  logic commit_end;

  assign commit_end = good && beat_q.last;
  assign push_end   = fire && (commit_end || (!sop_beat && keep_q && !good && cells_made_q != '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_pkt_q     <= 1'b0;
      keep_q       <= 1'b0;
      pos_q        <= '0;
      beat_idx_q   <= '0;
      cells_made_q <= '0;
      pkt_voq_q    <= '0;
      head_q       <= '0;
      fill_q       <= '0;
    end else begin
      if (fire) begin
        in_pkt_q     <= !beat_q.last;
        keep_q       <= good;
        pos_q        <= pos_next;
        pkt_voq_q    <= cur_voq;
        cells_made_q <= (sop_beat ? '0 : cells_made_q) + count_t'(npush);
        if (sop_beat) begin
          beat_idx_q <= BeatIdxBits'(1);
        end else if (!oversize) begin
          beat_idx_q <= beat_idx_q + BeatIdxBits'(1);
        end
      end
      head_q <= head_next;
      fill_q <= fill_d;
    end
  end

  // ==========================================================================
  // Packet ends
  // ==========================================================================

  // An end waits behind the cells that were buffered when it was queued. The
  // next packet's first cell is offered together with its predecessor's end,
  // and the receiver must not take that cell before the end.
  end_entry_t [ EndEntries-1:0] end_q;
  end_entry_t [ EndEntries-1:0] end_d;
  logic                         end_valid_q;
  logic       [EndFillBits-1:0] end_fill_d;
  logic                         end_xfer;
  logic                         end_due_q;
  logic                         end_due_next;

  assign end_xfer   = end_valid_q && end_ready_i;
  assign end_due_q  = (end_fill_q != '0) && (end_q[0].ahead == '0);
  assign end_hold_o = end_valid_q && !end_ready_i;

  always_comb begin
    end_d      = end_q;
    end_fill_d = end_fill_q;
    if (end_xfer) begin
      for (int e = 0; e + 1 < EndEntries; e++) begin
        end_d[e] = end_q[e+1];
      end
      end_d[EndEntries-1] = '0;
      end_fill_d = end_fill_q - EndFillBits'(1);
    end
    for (int e = 0; e < EndEntries; e++) begin
      if (pop && (end_d[e].ahead != '0)) begin
        end_d[e].ahead = end_d[e].ahead - FillBits'(1);
      end
    end
    // A newly queued end is left out of this cycle's request, so the request
    // stays clear of the admission path.
    end_due_next = (end_fill_d != '0) && (end_d[0].ahead == '0);
    if (push_end) begin
      for (int e = 0; e < EndEntries; e++) begin
        if (EndFillBits'(e) == end_fill_d) begin
          end_d[e].pkt_end.commit = commit_end;
          end_d[e].pkt_end.voq    = cur_voq;
          end_d[e].pkt_end.slot   = beat_q.slot;
          end_d[e].ahead          = fill_d;
        end
      end
      end_fill_d = end_fill_d + EndFillBits'(1);
    end
  end

  assign end_req_o = end_due_next && !end_hold_o;
  assign req_end_o = end_xfer ? end_q[1].pkt_end : end_q[0].pkt_end;

  // Oldest end not yet granted, including a last beat still waiting for room
  always_comb begin
    head_valid_o = 1'b1;
    head_slot_o  = '0;
    if (end_fill_q > EndFillBits'(end_valid_q)) begin
      head_slot_o = end_valid_q ? end_q[1].pkt_end.slot : end_q[0].pkt_end.slot;
    end else if (beat_valid_q && beat_q.last) begin
      head_slot_o = beat_q.slot;
    end else if (skid_valid_q && skid_q.last) begin
      head_slot_o = skid_q.slot;
    end else begin
      head_valid_o = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_q       <= '0;
      end_fill_q  <= '0;
      end_valid_q <= 1'b0;
    end else begin
      end_q       <= end_d;
      end_fill_q  <= end_fill_d;
      end_valid_q <= end_hold_o || (end_grant_i && end_req_o);
    end
  end

  assign end_valid_o = end_valid_q;
  assign end_o       = end_q[0].pkt_end;

  // ==========================================================================
  // Cell output and written-cell count
  // ==========================================================================

  cell_tag_t  head_tag;
  cell_data_t head_data;
  count_t     open_cells_q;
  mqv_voq_t   open_voq_q;

  assign head_tag     = cell_tag_q[head_q];
  assign cell_valid_o = (fill_q != '0) && !(end_due_q && !end_valid_q);
  assign pop          = cell_valid_o && cell_ready_i;
  assign head_next    = entry_step(head_q, FillBits'(pop));

  // Forwarded chunks, and zero past the length
  always_comb begin
    for (int i = 0; i < CellChunks; i++) begin
      head_data[i] = fwd_hit_q[i] ? fwd_chunks_q[fwd_sel_q[i]] : column_rdata[i];
      if (cell_len_t'(i * ChunkBytes) >= head_tag.len) begin
        head_data[i] = '0;
      end
    end
  end

  assign cell_o.data = head_data;
  assign cell_o.len  = head_tag.len;
  assign cell_o.sop  = head_tag.sop;
  assign cell_o.eop  = head_tag.eop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_cells_q <= '0;
      open_voq_q   <= '0;
    end else if (pop) begin
      open_cells_q <= head_tag.sop ? count_t'(1) : open_cells_q + count_t'(1);
      if (head_tag.sop) begin
        open_voq_q <= head_tag.voq;
      end
    end else if (end_xfer) begin
      open_cells_q <= '0;
    end
  end

  assign open_voq_o     = open_voq_q;
  assign open_cells_o   = open_cells_q;
  assign commit_valid_o = end_xfer && end_q[0].pkt_end.commit;
  assign commit_voq_o   = end_q[0].pkt_end.voq;
  assign commit_cells_o = open_cells_q;

  // ==========================================================================
  // Counter events
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_pkt_in_o        <= 1'b0;
      ev_drop_admit_o    <= 1'b0;
      ev_drop_tkeep_o    <= 1'b0;
      ev_drop_oversize_o <= 1'b0;
    end else begin
      ev_pkt_in_o        <= fire && good && beat_q.last;
      ev_drop_admit_o    <= fire && sop_beat && !admit_i;
      ev_drop_tkeep_o    <= fire && admit_now && keep_err;
      ev_drop_oversize_o <= fire && admit_now && !keep_err && oversize;
    end
  end

  // ==========================================================================
  // Idle flag for the channel clock gate
  // ==========================================================================

  // A raised counter event still needs the edge that clears it
  assign idle_o = !beat_valid_q && !skid_valid_q && (fill_q == '0) && (end_fill_q == '0) &&
      !end_valid_q && !ev_pkt_in_o && !ev_drop_admit_o && !ev_drop_tkeep_o && !ev_drop_oversize_o;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Checked from the third clock edge of reset on, because a reset held low
  // from time zero clears the flops only at the first edge in simulation.
  logic [1:0] reset_edges_q;
  initial reset_edges_q = 2'd0;
  always @(posedge clk_i) begin
    if (rst_ni) begin
      reset_edges_q <= 2'd0;
    end else if (reset_edges_q != 2'd3) begin
      reset_edges_q <= reset_edges_q + 2'd1;
    end
  end

  // Host side
  assert property (@(posedge clk_i) reset_edges_q == 2'd3 && !rst_ni |-> !axis_rsp_o.tready)
  else $error("tready high in reset");

  // The second edge after the release takes a beat held through reset
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      rst_ni
  ) |-> !axis_rsp_o.tready ##1 axis_rsp_o.tready)
  else $error("tready not raised in the second cycle after reset");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axis_req_i.tvalid && !axis_rsp_o.tready |=> axis_req_i.tvalid && $stable(
      axis_req_i
  ))
  else $error("host beat changed before its transfer");

  assert property (@(posedge clk_i) disable iff (!rst_ni) skid_valid_q |-> beat_valid_q)
  else $error("skid holds a beat ahead of the merge stage");

  // Cell handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cell_valid_o && !cell_ready_i |=> cell_valid_o && $stable(
      cell_o
  ))
  else $error("cell changed before its transfer");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cell_valid_o |-> cell_o.len != '0 && cell_o.len <= cell_len_t'(PayloadBytes)
                       && (cell_o.eop || cell_o.len == cell_len_t'(PayloadBytes)))
  else $error("cell length out of range");

  // End handshake and its order against the cells
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      end_valid_o && !end_ready_i |=> end_valid_o && $stable(
      end_o
  ))
  else $error("end changed before its transfer");

  assert property (@(posedge clk_i) disable iff (!rst_ni) end_valid_o |-> end_due_q)
  else $error("end offered ahead of its cells");

  assert property (@(posedge clk_i) disable iff (!rst_ni) cell_valid_o && end_valid_o |-> cell_o.sop)
  else $error("cell offered with an end of its own packet");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pop && end_due_q |-> end_xfer)
  else $error("cell taken before the end ahead of it");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_valid_o |-> open_cells_q != '0 && open_voq_q == end_o.voq)
  else $error("commit without written cells");

  assert property (@(posedge clk_i) disable iff (!rst_ni) end_grant_i |-> end_req_o)
  else $error("end grant without request");

  // Buffer bounds
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_q < entry_idx_t'(CellEntries) && end_fill_q <= EndFillBits'(EndEntries))
  else $error("buffer overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fire && live |-> (FillBits + 1)'(fill_q) + (FillBits + 1)'(npush) <= (FillBits + 1)'(CellEntries))
  else $error("cell push without room");

  assert property (@(posedge clk_i) disable iff (!rst_ni) cells_made_q <= count_t'(Cfg.MaxPktCells))
  else $error("packet longer than the cell limit");
`endif

endmodule
