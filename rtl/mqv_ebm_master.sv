// ============================================================================
// mqv_ebm_master.sv : host egress master of one port
// ============================================================================

module mqv_ebm_master
  import mqv_pkg::*;
  import mqv_ebm_pkg::*;
#(
    parameter  mqv_cfg_t    Cfg        = MqvDefaultCfg,
    parameter  type         axis_req_t = mqv_axis_req_t,
    parameter  type         axis_rsp_t = mqv_axis_rsp_t,
    localparam int unsigned Classes    = Cfg.NumClasses
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    clk_hold_i,
    input  core_id_t                core_id_i,
    input  port_id_t                port_i,
    // Queues of this port
    input  logic      [Classes-1:0] busy_i,
    input  logic      [Classes-1:0] head_valid_i,
    input  ebm_pkt_t  [Classes-1:0] head_i,
    output logic                    pop_valid_o,
    output cls_t                    pop_cls_o,
    output logic                    load_valid_o,
    output cls_t                    load_cls_o,
    output ebm_link_t               load_o,
    // Bank read
    output logic                    req_valid_o,
    output ebm_addr_t               req_addr_o,
    input  logic                    gnt_i,
    input  payload_t                cell_rdata_i,
    input  ebm_link_t               link_rdata_i,
    // Host stream
    output axis_req_t               axis_req_o,
    input  axis_rsp_t               axis_rsp_i,
    output logic                    pkt_out_o
);

  localparam int unsigned Slots = 3;
  localparam int unsigned SlotIdxBits = 2;
  localparam int unsigned ChunkBits = ChunkBytes * 8;
  localparam int unsigned OffsetBits = 4;
  localparam int unsigned ByteBits = 9;

  typedef struct packed {
    logic      last;
    cell_len_t len;
    core_id_t  src;
    cls_t      cls;
  } slot_tag_t;

  // ==========================================================================
  // Clock gate
  // ==========================================================================

  logic gate_en;
  logic gated_clk;
  logic run_q;

  // Run flag, set at the first edge after the release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  mqv_clock_gate u_gate (
      .clk_i    (clk_i),
      .en_i     (gate_en),
      .test_en_i(1'b0),
      .clk_o    (gated_clk)
  );

  // ==========================================================================
  // Packet selection and cell reads
  // ==========================================================================

  logic                         rd_active_q;
  logic                         rd_wait_q;
  ebm_addr_t                    rd_addr_q;
  pkt_cells_t                   rd_left_q;
  cell_len_t                    rd_last_len_q;
  core_id_t                     rd_src_q;
  cls_t                         rd_cls_q;
  logic                         fill_q;
  slot_tag_t                    fill_tag_q;
  logic                         eop_read_q;
  cls_t                         eop_cls_q;
  logic                         eop_grant;

  logic       [      Slots-1:0] slot_valid_q;
  payload_t   [      Slots-1:0] slot_data_q;
  slot_tag_t  [      Slots-1:0] slot_tag_q;
  logic       [SlotIdxBits-1:0] wr_slot_q;
  logic       [SlotIdxBits-1:0] rd_slot_q;
  logic       [ OffsetBits-1:0] offset_q;

  logic       [SlotIdxBits-1:0] slots_used;
  logic                         class_found;
  cls_t                         class_sel;
  logic                         from_link;
  ebm_pkt_t                     start_pkt;
  logic                         start;

  function automatic logic [SlotIdxBits-1:0] slot_inc(logic [SlotIdxBits-1:0] slot);
    return (slot == SlotIdxBits'(Slots - 1)) ? '0 : slot + 1'b1;
  endfunction

  // Strict priority, whole packets: the lowest class holding a complete
  // packet is started next, waiting for its head if that is still moving up.
  // The queue of the packet being read has no head while its successor is
  // linked, and the successor is then started from the link entry that comes
  // back with the last cell.
  always_comb begin
    class_found = 1'b0;
    class_sel   = '0;
    for (int unsigned c = 0; c < Classes; c++) begin
      if (!class_found && busy_i[c]) begin
        class_found = 1'b1;
        class_sel   = cls_t'(c);
      end
    end
    from_link = eop_read_q && (class_sel == eop_cls_q) && !head_valid_i[class_sel];
    start_pkt = head_i[class_sel];
    if (from_link) begin
      start_pkt.head = link_rdata_i.next;
      start_pkt.meta = link_rdata_i.meta;
    end
    start = !rd_active_q && class_found && (head_valid_i[class_sel] || from_link);
  end

  always_comb begin
    slots_used = '0;
    for (int unsigned s = 0; s < Slots; s++) begin
      slots_used = slots_used + SlotIdxBits'(slot_valid_q[s]);
    end
    slots_used = slots_used + SlotIdxBits'(fill_q);
  end

  assign req_valid_o = rd_active_q && !rd_wait_q && (slots_used < SlotIdxBits'(Slots));
  assign req_addr_o  = rd_addr_q;
  assign eop_grant   = gnt_i && (rd_left_q == pkt_cells_t'(1));
  assign pop_valid_o = start;
  assign pop_cls_o   = class_sel;

  always_ff @(posedge gated_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_active_q <= 1'b0;
      rd_wait_q   <= 1'b0;
      fill_q      <= 1'b0;
      eop_read_q  <= 1'b0;
    end else begin
      fill_q     <= gnt_i;
      eop_read_q <= eop_grant;
      if (start) begin
        rd_active_q <= 1'b1;
        rd_wait_q   <= 1'b0;
      end else if (gnt_i) begin
        rd_active_q <= (rd_left_q != pkt_cells_t'(1));
        rd_wait_q   <= (rd_left_q != pkt_cells_t'(1));
      end else if (rd_wait_q) begin
        rd_wait_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge gated_clk) begin
    if (start) begin
      rd_addr_q <= start_pkt.head;
      rd_left_q <= start_pkt.meta.cells;
      rd_last_len_q <= start_pkt.meta.last_len;
      rd_src_q <= start_pkt.meta.src;
      rd_cls_q <= class_sel;
    end else if (gnt_i) begin
      rd_left_q <= rd_left_q - 1'b1;
    end else if (rd_wait_q) begin
      rd_addr_q <= link_rdata_i.next;
    end
    if (gnt_i) begin
      fill_tag_q.last <= (rd_left_q == pkt_cells_t'(1));
      fill_tag_q.len  <= (rd_left_q == pkt_cells_t'(1)) ? rd_last_len_q : cell_len_t'(PayloadBytes);
      fill_tag_q.src  <= rd_src_q;
      fill_tag_q.cls  <= rd_cls_q;
    end
    if (eop_grant) begin
      eop_cls_q <= rd_cls_q;
    end
  end

  // The link entry of a packet's last cell names the next packet of the
  // class, which the queue takes if it waits for a linked successor
  assign load_valid_o = eop_read_q;
  assign load_cls_o   = eop_cls_q;
  assign load_o       = link_rdata_i;

  // ==========================================================================
  // Beat assembly
  // ==========================================================================

  // A beat is 64 bytes from the current cell at a 16-byte offset, running
  // into the next cell of the packet when fewer than 64 bytes are left
  logic      [  SlotIdxBits-1:0] cur_slot;
  logic      [  SlotIdxBits-1:0] nxt_slot;
  slot_tag_t                     cur_tag;
  logic                          nxt_last;
  cell_len_t                     nxt_len;
  logic      [     ByteBits-1:0] cur_left;
  logic      [     ByteBits-1:0] span_left;
  logic                          need_next;
  logic                          final_beat;
  logic      [     ByteBits-1:0] beat_bytes;
  logic                          beat_ok;
  logic                          out_load;
  logic      [2*PayloadBits-1:0] window;
  logic      [     BeatBits-1:0] beat_data;
  logic      [    BeatBytes-1:0] beat_keep;
  logic      [     OffsetBits:0] offset_next;

  logic                          out_valid_q;
  logic      [     BeatBits-1:0] out_data_q;
  logic      [    BeatBytes-1:0] out_keep_q;
  logic                          out_last_q;
  core_id_t                      out_src_q;
  cls_t                          out_cls_q;

  assign cur_slot = rd_slot_q;
  assign nxt_slot = slot_inc(rd_slot_q);
  assign cur_tag  = slot_tag_q[cur_slot];
  assign nxt_last = slot_tag_q[nxt_slot].last;
  assign nxt_len  = slot_tag_q[nxt_slot].len;

  always_comb begin
    offset_next = {1'b0, offset_q} + (OffsetBits + 1)'(3'd4);
    cur_left = ByteBits'(cur_tag.len) - (ByteBits'(offset_q) << 4);
    span_left = cur_left + ByteBits'(nxt_len);
    need_next = !cur_tag.last && (offset_next > (OffsetBits + 1)'(CellChunks));
    if (cur_tag.last) begin
      final_beat = (cur_left <= ByteBits'(BeatBytes));
      beat_bytes = final_beat ? cur_left : ByteBits'(BeatBytes);
    end else begin
      final_beat = need_next && nxt_last && (span_left <= ByteBits'(BeatBytes));
      beat_bytes = final_beat ? span_left : ByteBits'(BeatBytes);
    end
    beat_ok  = slot_valid_q[cur_slot] && (!need_next || slot_valid_q[nxt_slot]);
    out_load = beat_ok && (!out_valid_q || axis_rsp_i.tready);
  end

  always_comb begin
    window    = {slot_data_q[nxt_slot], slot_data_q[cur_slot]};
    beat_data = window[32'(offset_q)*ChunkBits+:BeatBits];
    for (int unsigned b = 0; b < BeatBytes; b++) begin
      beat_keep[b] = (ByteBits'(b) < beat_bytes);
      if (!beat_keep[b]) begin
        beat_data[b*8+:8] = 8'h00;
      end
    end
  end

  always_ff @(posedge gated_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      wr_slot_q    <= '0;
      rd_slot_q    <= '0;
      offset_q     <= '0;
      out_valid_q  <= 1'b0;
    end else begin
      if (fill_q) begin
        slot_valid_q[wr_slot_q] <= 1'b1;
        wr_slot_q               <= slot_inc(wr_slot_q);
      end
      if (out_load) begin
        if (final_beat) begin
          slot_valid_q[cur_slot] <= 1'b0;
          offset_q               <= '0;
          if (need_next) begin
            slot_valid_q[nxt_slot] <= 1'b0;
            rd_slot_q              <= slot_inc(nxt_slot);
          end else begin
            rd_slot_q <= nxt_slot;
          end
        end else if (offset_next >= (OffsetBits + 1)'(CellChunks)) begin
          slot_valid_q[cur_slot] <= 1'b0;
          offset_q               <= OffsetBits'(offset_next - (OffsetBits + 1)'(CellChunks));
          rd_slot_q              <= nxt_slot;
        end else begin
          offset_q <= OffsetBits'(offset_next);
        end
      end
      if (out_load) begin
        out_valid_q <= 1'b1;
      end else if (axis_rsp_i.tready) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge gated_clk) begin
    if (fill_q) begin
      slot_data_q[wr_slot_q] <= cell_rdata_i;
      slot_tag_q[wr_slot_q]  <= fill_tag_q;
    end
    if (out_load) begin
      out_data_q <= beat_data;
      out_keep_q <= beat_keep;
      out_last_q <= final_beat;
      out_src_q  <= cur_tag.src;
      out_cls_q  <= cur_tag.cls;
    end
  end

  always_comb begin
    axis_req_o        = '0;
    axis_req_o.tvalid = out_valid_q;
    axis_req_o.tdata  = out_data_q;
    axis_req_o.tkeep  = out_keep_q;
    axis_req_o.tlast  = out_last_q;
    axis_req_o.tid    = out_src_q;
    axis_req_o.tdest  = {core_id_i, port_i};
    axis_req_o.tuser  = out_cls_q;
  end

  assign pkt_out_o = out_valid_q && axis_rsp_i.tready && out_last_q;

  // ==========================================================================
  // Gate enable
  // ==========================================================================

  // Clocked while a queue of the port holds a packet or any state is not
  // idle, and until the run flag is set. A busy queue opens the gate in the
  // cycle before the start edge.
  assign gate_en = !run_q || clk_hold_i || (|busy_i) || rd_active_q || rd_wait_q || fill_q ||
      eop_read_q || (|slot_valid_q) || out_valid_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_grant_when_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_i |-> req_valid_o);

  a_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_o && !gnt_i |=> req_valid_o && $stable(
      req_addr_o
  ));

  a_axis_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axis_req_o.tvalid && !axis_rsp_i.tready
      |=> axis_req_o.tvalid && $stable(
      axis_req_o.tdata
  ) && $stable(
      axis_req_o.tkeep
  ) && $stable(
      axis_req_o.tlast
  ) && $stable(
      axis_req_o.tid
  ) && $stable(
      axis_req_o.tuser
  ) && $stable(
      axis_req_o.tdest
  ));

  a_keep_full_before_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axis_req_o.tvalid && !axis_req_o.tlast |-> &axis_req_o.tkeep);

  a_keep_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axis_req_o.tvalid |-> axis_req_o.tkeep[0] && ((axis_req_o.tkeep & (axis_req_o.tkeep + 1'b1)) == '0));

  a_fill_has_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_q |-> !slot_valid_q[wr_slot_q]);

  a_offset_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) offset_q < OffsetBits'(CellChunks));
`endif

endmodule
