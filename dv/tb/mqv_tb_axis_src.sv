// ============================================================================
// mqv_tb_axis_src.sv : AXI4-Stream packet source for one host channel
// ============================================================================

module mqv_tb_axis_src
  import mqv_pkg::*;
  import mqv_tb_pkg::*;
  import mqv_tb_sb_pkg::*;
(
    input  int            core_i,
    input  int            chan_i,
    input  logic          clk_i,
    input  logic          core_rst_ni,
    input  int            slot_i,
    output mqv_axis_req_t req_o,
    input  mqv_axis_rsp_t rsp_i
);

  /* verilator no_inline_module */

  // ==========================================================================
  // Packet in progress
  // ==========================================================================

  src_item_t cur;
  bit        busy;
  bit        started;
  int        beat;
  int        num_beats;

  function automatic mqv_axis_req_t make_beat(src_item_t item, int index, int total);
    mqv_axis_req_t beat_req;
    int            last_bytes;
    beat_req.tvalid = 1'b1;
    beat_req.tdata  = pkt_beat(item.id, index, item.bytes);
    beat_req.tlast  = (index == total - 1);
    beat_req.tid    = 3'($urandom);
    if (index == 0) begin
      beat_req.tdest = {3'(item.om), 3'(item.port)};
      beat_req.tuser = 2'(item.cls);
    end else begin
      // Later beats carry noise in fields the core must ignore
      beat_req.tdest = 6'($urandom);
      beat_req.tuser = 2'($urandom);
    end
    last_bytes = item.bytes - BeatBytes * (total - 1);
    beat_req.tkeep = beat_req.tlast ? keep_of(last_bytes) : '1;
    case (item.err)
      ErrKeepMid:  if (index == item.err_beat) beat_req.tkeep[BeatBytes-1] = 1'b0;
      ErrKeepHole: if (beat_req.tlast) beat_req.tkeep = 64'h0000_0000_0000_000D;
      ErrKeepZero: if (beat_req.tlast) beat_req.tkeep = '0;
      default:     ;
    endcase
    return beat_req;
  endfunction

  // Beats of an item; a zero-keep error adds an empty last beat
  function automatic int beats_for(src_item_t item);
    return beats_of(item.bytes) + ((item.err == ErrKeepZero) ? 1 : 0);
  endfunction

  initial begin
    req_o   = '0;
    busy    = 0;
    started = 0;
    beat    = 0;
  end

  always @(posedge clk_i) begin
    mqv_axis_req_t next_req;
    bit            present;
    next_req = req_o;
    present  = 0;

    // Handshake of the cycle just ended
    if (req_o.tvalid && rsp_i.tready && core_rst_ni) begin
      if (beat == 0) sb_first_beat(cur.id);
      started = 1;
      if (beat == num_beats - 1) begin
        sb_arrival(cur.id, slot_i);
        busy    = 0;
        started = 0;
      end
      beat++;
      next_req.tvalid = 1'b0;
      src_stall_run[core_i][chan_i] = 0;
    end else if (req_o.tvalid && !rsp_i.tready && core_rst_ni) begin
      src_stall_cycles[core_i][chan_i]++;
      src_stall_run[core_i][chan_i]++;
      if (src_stall_run[core_i][chan_i] > src_stall_longest[core_i][chan_i]) begin
        src_stall_longest[core_i][chan_i]      = src_stall_run[core_i][chan_i];
        src_stall_longest_slot[core_i][chan_i] = slot_i;
      end
    end

    // A reset cuts a packet that has begun; one not begun is held for after
    if (!core_rst_ni && busy && started) begin
      sb_abort(cur.id);
      busy            = 0;
      started         = 0;
      next_req.tvalid = 1'b0;
    end

    // Next beat, once the one on the bus has gone
    if (!next_req.tvalid) begin
      if (!busy && src_q[core_i][chan_i].size() > 0) begin
        cur       = src_q[core_i][chan_i].pop_front();
        busy      = 1;
        started   = 0;
        beat      = 0;
        num_beats = beats_for(cur);
      end
      if (busy && (src_gap_pct == 0 || $urandom_range(99, 0) >= src_gap_pct)) begin
        next_req = make_beat(cur, beat, num_beats);
        if (cur.err == ErrKeepZero && beat == num_beats - 1) next_req.tdata = '0;
        present = 1;
      end
    end
    if (!present && !next_req.tvalid) next_req = '0;
    req_o <= next_req;
  end

endmodule
