// ============================================================================
// mqv_host_ingress.sv : host channels, segmentation and admission
// ============================================================================

module mqv_host_ingress
  import mqv_pkg::*;
#(
    parameter mqv_cfg_t Cfg = MqvDefaultCfg,
    parameter type axis_req_t = mqv_axis_req_t,
    parameter type axis_rsp_t = mqv_axis_rsp_t
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic         [Cfg.NumPorts-1:0] clk_hold_i,
    input  mqv_rt_cfg_t                     cfg_i,
    input  slot_t                           slot_i,
    input  axis_req_t    [Cfg.NumPorts-1:0] axis_req_i,
    output axis_rsp_t    [Cfg.NumPorts-1:0] axis_rsp_o,
    output logic         [Cfg.NumPorts-1:0] cell_valid_o,
    input  logic         [Cfg.NumPorts-1:0] cell_ready_i,
    output mqv_icell_t   [Cfg.NumPorts-1:0] cell_o,
    output logic         [Cfg.NumPorts-1:0] end_valid_o,
    input  logic         [Cfg.NumPorts-1:0] end_ready_i,
    output mqv_pkt_end_t [Cfg.NumPorts-1:0] end_o,
    input  logic         [             1:0] enq_valid_i,
    input  mqv_enq_ev_t  [             1:0] enq_i,
    input  logic         [Cfg.NumCores-1:0] deq_valid_i,
    input  mqv_deq_req_t [Cfg.NumCores-1:0] deq_i,
    output mqv_ing_ev_t                     ev_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned NumChannels = Cfg.NumPorts;
  localparam int unsigned ChanBits = $clog2(NumChannels);
  localparam int unsigned CountBits = $clog2(Cfg.MaxPktCells + 1);
  localparam int unsigned EndSlots = 2;

  typedef logic [ChanBits-1:0] chan_idx_t;
  typedef logic [CountBits-1:0] count_t;

  // ==========================================================================
  // Channels
  // ==========================================================================

  mqv_voq_t     [NumChannels-1:0] lookup_voq;
  logic         [NumChannels-1:0] admit;
  logic         [NumChannels-1:0] end_req;
  mqv_pkt_end_t [NumChannels-1:0] req_end;
  logic         [NumChannels-1:0] end_hold;
  logic         [NumChannels-1:0] head_valid;
  target_t      [NumChannels-1:0] head_slot;
  logic         [NumChannels-1:0] end_grant;
  mqv_voq_t     [NumChannels-1:0] open_voq;
  count_t       [NumChannels-1:0] open_cells;
  logic         [NumChannels-1:0] commit_valid;
  mqv_voq_t     [NumChannels-1:0] commit_voq;
  count_t       [NumChannels-1:0] commit_cells;
  logic         [NumChannels-1:0] ev_pkt_in;
  logic         [NumChannels-1:0] ev_drop_admit;
  logic         [NumChannels-1:0] ev_drop_tkeep;
  logic         [NumChannels-1:0] ev_drop_oversize;
  logic         [NumChannels-1:0] chan_idle;
  logic         [NumChannels-1:0] chan_gate_en;
  logic         [NumChannels-1:0] chan_clk;
  logic                           run_q;

  // Run flag, set at the first edge after the release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  for (genvar c = 0; c < NumChannels; c++) begin : gen_chan
    // Clocked while a beat is offered or anything is held inside, and
    // until the run flag is set
    assign chan_gate_en[c] = !run_q || clk_hold_i[c] || axis_req_i[c].tvalid || !chan_idle[c];

    mqv_clock_gate u_chan_gate (
        .clk_i    (clk_i),
        .en_i     (chan_gate_en[c]),
        .test_en_i(1'b0),
        .clk_o    (chan_clk[c])
    );

    mqv_segmenter #(
        .Cfg       (Cfg),
        .axis_req_t(axis_req_t),
        .axis_rsp_t(axis_rsp_t)
    ) u_segmenter (
        .clk_i             (chan_clk[c]),
        .rst_ni            (rst_ni),
        .run_i             (run_q),
        .slot_i            (slot_i),
        .axis_req_i        (axis_req_i[c]),
        .axis_rsp_o        (axis_rsp_o[c]),
        .lookup_voq_o      (lookup_voq[c]),
        .admit_i           (admit[c]),
        .cell_valid_o      (cell_valid_o[c]),
        .cell_ready_i      (cell_ready_i[c]),
        .cell_o            (cell_o[c]),
        .end_req_o         (end_req[c]),
        .req_end_o         (req_end[c]),
        .end_hold_o        (end_hold[c]),
        .head_valid_o      (head_valid[c]),
        .head_slot_o       (head_slot[c]),
        .end_grant_i       (end_grant[c]),
        .end_valid_o       (end_valid_o[c]),
        .end_ready_i       (end_ready_i[c]),
        .end_o             (end_o[c]),
        .open_voq_o        (open_voq[c]),
        .open_cells_o      (open_cells[c]),
        .commit_valid_o    (commit_valid[c]),
        .commit_voq_o      (commit_voq[c]),
        .commit_cells_o    (commit_cells[c]),
        .ev_pkt_in_o       (ev_pkt_in[c]),
        .ev_drop_admit_o   (ev_drop_admit[c]),
        .ev_drop_tkeep_o   (ev_drop_tkeep[c]),
        .ev_drop_oversize_o(ev_drop_oversize[c]),
        .idle_o            (chan_idle[c])
    );
  end

  // ==========================================================================
  // Admission
  // ==========================================================================

  mqv_ing_admit #(
      .Cfg(Cfg)
  ) u_admit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .lookup_voq_i  (lookup_voq),
      .admit_o       (admit),
      .open_voq_i    (open_voq),
      .open_cells_i  (open_cells),
      .commit_valid_i(commit_valid),
      .commit_voq_i  (commit_voq),
      .commit_cells_i(commit_cells),
      .deq_valid_i   (deq_valid_i),
      .deq_i         (deq_i)
  );

  // ==========================================================================
  // End arbiter
  // ==========================================================================

  // Arrival order per VOQ
  //
  // An end waits while another channel holds an ungranted end of an older
  // slot of any VOQ, because only the oldest ungranted end of a channel is
  // visible here. It also waits for the append of an older granted end of its
  // own VOQ, because the IBM takes the ends of different channels in any order.
  function automatic logic slot_older(input target_t slot, input target_t than);
    target_t diff;
    diff = than - slot;
    return diff != '0 && !diff[TargetBits-1];
  endfunction

  logic     [NumChannels-1:0] sent_q;
  mqv_voq_t [NumChannels-1:0] sent_voq_q;
  target_t  [NumChannels-1:0] sent_slot_q;
  logic     [NumChannels-1:0] appended;
  logic     [NumChannels-1:0] sent_live;
  logic     [NumChannels-1:0] commit_xfer;
  logic     [NumChannels-1:0] end_wait;

  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      appended[c] = 1'b0;
      for (int l = 0; l < EndSlots; l++) begin
        if (enq_valid_i[l] && enq_i[l].chan == port_id_t'(c)) begin
          appended[c] = 1'b1;
        end
      end
      sent_live[c]   = sent_q[c] && !appended[c];
      commit_xfer[c] = end_valid_o[c] && end_ready_i[c] && end_o[c].commit;
    end

    for (int c = 0; c < NumChannels; c++) begin
      end_wait[c] = 1'b0;
      for (int d = 0; d < NumChannels; d++) begin
        if (d != c) begin
          if (head_valid[d] && slot_older(head_slot[d], req_end[c].slot)) begin
            end_wait[c] = 1'b1;
          end
          if (end_valid_o[d] && end_o[d].commit && end_o[d].voq == req_end[c].voq && slot_older(
                  end_o[d].slot, req_end[c].slot
              )) begin
            end_wait[c] = 1'b1;
          end
          if (sent_live[d] && sent_voq_q[d] == req_end[c].voq && slot_older(
                  sent_slot_q[d], req_end[c].slot
              )) begin
            end_wait[c] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q      <= '0;
      sent_voq_q  <= '0;
      sent_slot_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (commit_xfer[c]) begin
          sent_q[c]      <= 1'b1;
          sent_voq_q[c]  <= end_o[c].voq;
          sent_slot_q[c] <= end_o[c].slot;
        end else if (appended[c]) begin
          sent_q[c] <= 1'b0;
        end
      end
    end
  end

  // Grants
  //
  // At most two channels offer an end at a time, which bounds the commits
  // that reach the VOQ counts in one cycle. Round robin among the rest.
  chan_idx_t                   rr_q;
  chan_idx_t                   rr_d;
  logic      [            1:0] free_slots;
  logic      [            1:0] granted;
  logic      [NumChannels-1:0] end_go;

  assign end_go = end_req & ~end_wait;

  always_comb begin
    case ($countones(
        end_hold
    ))
      0:       free_slots = 2'd2;
      1:       free_slots = 2'd1;
      default: free_slots = 2'd0;
    endcase
    end_grant = '0;
    granted   = '0;
    rr_d      = rr_q;
    for (int i = 0; i < NumChannels; i++) begin
      if (end_go[chan_idx_t'(rr_q+chan_idx_t'(i))] && (granted < free_slots)) begin
        end_grant[chan_idx_t'(rr_q+chan_idx_t'(i))] = 1'b1;
        granted = granted + 2'd1;
        rr_d = chan_idx_t'(rr_q + chan_idx_t'(i) + chan_idx_t'(1));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q <= '0;
    end else begin
      rr_q <= rr_d;
    end
  end

  // ==========================================================================
  // Counter events
  // ==========================================================================

  always_comb begin
    ev_o               = '0;
    ev_o.pkt_in        = 8'(ev_pkt_in);
    ev_o.drop_admit    = 8'(ev_drop_admit);
    ev_o.drop_tkeep    = 8'(ev_drop_tkeep);
    ev_o.drop_oversize = 8'(ev_drop_oversize);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(end_valid_o) <= EndSlots)
  else $error("more than two ends offered");

  for (genvar c = 0; c < NumChannels; c++) begin : gen_chan_check
    // The IBM holds one end per channel between transfer and append
    assert property (@(posedge clk_i) disable iff (!rst_ni) commit_xfer[c] |-> !sent_live[c])
    else $error("channel %0d transfers an end before the previous one is appended", c);

    assert property (@(posedge clk_i) disable iff (!rst_ni) appended[c] |-> sent_q[c])
    else $error("append on channel %0d without a transferred end", c);

    // The IBM must take an offered end no later than the cell behind it
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cell_valid_o[c] && cell_ready_i[c] && end_valid_o[c] |-> end_ready_i[c])
    else $error("cell of channel %0d taken before the end ahead of it", c);
  end

  // Appends reported by the IBM match the commits of their channel, in order
  localparam int unsigned CheckDepth = 16;
  localparam int unsigned CheckBits = $clog2(CheckDepth + 1);

  typedef struct packed {
    mqv_voq_t voq;
    count_t   cells;
  } commit_rec_t;

  commit_rec_t [NumChannels-1:0][CheckDepth-1:0] rec_q;
  logic        [NumChannels-1:0][ CheckBits-1:0] rec_fill_q;
  logic                                          enq_unknown_q;
  logic                                          enq_mismatch_q;
  logic                                          rec_overflow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_q          <= '0;
      rec_fill_q     <= '0;
      enq_unknown_q  <= 1'b0;
      enq_mismatch_q <= 1'b0;
      rec_overflow_q <= 1'b0;
    end else begin
      automatic commit_rec_t [NumChannels-1:0][CheckDepth-1:0] rec = rec_q;
      automatic logic [NumChannels-1:0][CheckBits-1:0] fill = rec_fill_q;
      enq_unknown_q  <= 1'b0;
      enq_mismatch_q <= 1'b0;
      rec_overflow_q <= 1'b0;
      for (int l = 0; l < 2; l++) begin
        if (enq_valid_i[l]) begin
          automatic int ch = int'(enq_i[l].chan);
          if (fill[ch] == '0) begin
            enq_unknown_q <= 1'b1;
          end else begin
            if (rec[ch][0].voq != enq_i[l].voq || 6'(rec[ch][0].cells) != enq_i[l].cells) begin
              enq_mismatch_q <= 1'b1;
            end
            for (int e = 0; e + 1 < CheckDepth; e++) begin
              rec[ch][e] = rec[ch][e+1];
            end
            fill[ch] = fill[ch] - CheckBits'(1);
          end
        end
      end
      for (int c = 0; c < NumChannels; c++) begin
        if (commit_valid[c]) begin
          if (fill[c] == CheckBits'(CheckDepth)) begin
            rec_overflow_q <= 1'b1;
          end else begin
            rec[c][fill[c]] = '{voq: commit_voq[c], cells: commit_cells[c]};
            fill[c] = fill[c] + CheckBits'(1);
          end
        end
      end
      rec_q      <= rec;
      rec_fill_q <= fill;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) !enq_unknown_q)
  else $error("append reported for a channel without a committed packet");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !enq_mismatch_q)
  else $error("append differs from the committed packet");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !rec_overflow_q)
  else $error("too many committed packets awaiting their append");
`endif

endmodule
