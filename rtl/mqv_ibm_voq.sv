// ============================================================================
// mqv_ibm_voq.sv : VOQ linked lists and packet append
// ============================================================================

module mqv_ibm_voq
  import mqv_pkg::*;
#(
    parameter mqv_pkg::mqv_cfg_t Cfg = mqv_pkg::MqvDefaultCfg,
    localparam int unsigned NumChans = Cfg.NumPorts,
    localparam int unsigned NumGroups = Cfg.NumCores,
    localparam int unsigned ChanBits = $clog2(NumChans),
    localparam int unsigned BankBits = $clog2(Cfg.IbufBanks),
    localparam int unsigned IdxBits = $clog2(Cfg.IbufCells / Cfg.IbufBanks),
    localparam int unsigned AddrBits = BankBits + IdxBits,
    localparam int unsigned LocalBits = $clog2(NumVoqs / NumGroups),
    localparam int unsigned GroupBits = $clog2(NumGroups),
    localparam int unsigned PktBits = 6,
    localparam int unsigned NumEnq = 2
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // Complete packets from the channels
    input  logic        [ NumChans-1:0]                pkt_v_i,
    output logic        [ NumChans-1:0]                pkt_pop_o,
    input  mqv_voq_t    [ NumChans-1:0]                pkt_voq_i,
    input  target_t     [ NumChans-1:0]                pkt_slot_i,
    input  logic        [ NumChans-1:0][ AddrBits-1:0] pkt_head_i,
    input  logic        [ NumChans-1:0][ AddrBits-1:0] pkt_tail_i,
    input  logic        [ NumChans-1:0][  PktBits-1:0] pkt_cells_i,
    // Dequeue issue and link return
    input  logic        [NumGroups-1:0]                issue_v_i,
    input  logic        [NumGroups-1:0][LocalBits-1:0] issue_voq_i,
    input  logic        [NumGroups-1:0]                ret_v_i,
    input  logic        [NumGroups-1:0][LocalBits-1:0] ret_voq_i,
    input  logic        [NumGroups-1:0][ AddrBits-1:0] ret_next_i,
    output logic        [  NumVoqs-1:0][ AddrBits-1:0] head_o,
    // Append link writes
    output logic        [   NumEnq-1:0]                claim_v_o,
    output logic        [   NumEnq-1:0][ BankBits-1:0] claim_bank_o,
    output logic        [   NumEnq-1:0]                link_we_o,
    output logic        [   NumEnq-1:0][ AddrBits-1:0] link_waddr_o,
    output logic        [   NumEnq-1:0][ AddrBits-1:0] link_wdata_o,
    // Enqueue events
    output logic        [   NumEnq-1:0]                enq_valid_o,
    output mqv_enq_ev_t [   NumEnq-1:0]                enq_o
);

  // ==========================================================================
  // Parameters and state
  // ==========================================================================

  localparam int unsigned CntBits = $clog2(Cfg.IbufCells) + 1;
  localparam int unsigned VoqBits = $bits(mqv_voq_t);

  logic     [ NumVoqs-1:0][AddrBits-1:0] head_q;
  logic     [ NumVoqs-1:0][AddrBits-1:0] tail_q;
  logic     [ NumVoqs-1:0][ CntBits-1:0] count_q;
  logic     [ NumVoqs-1:0]               count_nz;

  // Append lanes, lane 0 joins first
  logic     [  NumEnq-1:0]               app_v_q;
  logic     [  NumEnq-1:0]               app_same_q;
  mqv_voq_t [  NumEnq-1:0]               app_voq_q;
  logic     [  NumEnq-1:0][ChanBits-1:0] app_chan_q;
  target_t  [  NumEnq-1:0]               app_slot_q;
  logic     [  NumEnq-1:0][AddrBits-1:0] app_first_q;
  logic     [  NumEnq-1:0][AddrBits-1:0] app_last_q;
  logic     [  NumEnq-1:0][AddrBits-1:0] app_link_q;
  logic     [  NumEnq-1:0]               app_need_q;
  logic     [  NumEnq-1:0][ PktBits-1:0] app_cells_q;

  logic     [ChanBits-1:0]               pick_first_q;

  assign head_o = head_q;

  for (genvar v = 0; v < NumVoqs; v++) begin : g_nz
    assign count_nz[v] = (count_q[v] != '0);
  end

  // ==========================================================================
  // Select stage
  // ==========================================================================

  // Two packet ends are taken per cycle. A packet for a VOQ that holds
  // cells, or gets some from the append stage now, needs a link port in
  // the bank of the tail. A second packet may not need the first one's
  // port, and a packet behind the first in the same VOQ links from the
  // first packet's last cell. Dequeues only empty a VOQ, so a VOQ seen
  // empty here is still empty at the append.
  logic [ChanBits-1:0] sel0;
  logic [ChanBits-1:0] sel1;
  logic                has0;
  logic                has1;
  logic                same1;
  logic [AddrBits-1:0] link0;
  logic [AddrBits-1:0] link1;
  logic                need0;
  logic                need1;
  logic                take1;

  function automatic logic held_now(input mqv_voq_t voq);
    return count_nz[voq_index(voq)] || (app_v_q[0] && app_voq_q[0] == voq) ||
        (app_v_q[1] && app_voq_q[1] == voq);
  endfunction

  function automatic logic [AddrBits-1:0] tail_now(input mqv_voq_t voq);
    logic [AddrBits-1:0] tail;
    tail = tail_q[voq_index(voq)];
    if (app_v_q[0] && app_voq_q[0] == voq) begin
      tail = app_last_q[0];
    end
    if (app_v_q[1] && app_voq_q[1] == voq) begin
      tail = app_last_q[1];
    end
    return tail;
  endfunction

  always_comb begin
    logic [NumChans-1:0] rot;

    for (int unsigned i = 0; i < NumChans; i++) begin
      rot[i] = pkt_v_i[ChanBits'(i)+pick_first_q];
    end

    has0 = 1'b0;
    has1 = 1'b0;
    sel0 = '0;
    sel1 = '0;
    for (int unsigned i = 0; i < NumChans; i++) begin
      if (rot[i] && has0 && !has1) begin
        has1 = 1'b1;
        sel1 = ChanBits'(i) + pick_first_q;
      end
      if (rot[i] && !has0) begin
        has0 = 1'b1;
        sel0 = ChanBits'(i) + pick_first_q;
      end
    end

    same1 = (pkt_voq_i[sel1] == pkt_voq_i[sel0]);
    link0 = tail_now(pkt_voq_i[sel0]);
    link1 = same1 ? pkt_tail_i[sel0] : tail_now(pkt_voq_i[sel1]);
    need0 = held_now(pkt_voq_i[sel0]);
    need1 = same1 || held_now(pkt_voq_i[sel1]);
    take1 = has1 && !(need0 && need1 && link1[AddrBits-1:IdxBits] == link0[AddrBits-1:IdxBits]);

    pkt_pop_o = '0;
    if (has0) begin
      pkt_pop_o[sel0] = 1'b1;
    end
    if (take1) begin
      pkt_pop_o[sel1] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      app_v_q      <= '0;
      app_same_q   <= '0;
      app_voq_q    <= '0;
      app_chan_q   <= '0;
      app_slot_q   <= '0;
      app_first_q  <= '0;
      app_last_q   <= '0;
      app_link_q   <= '0;
      app_need_q   <= '0;
      app_cells_q  <= '0;
      pick_first_q <= '0;
    end else begin
      app_v_q     <= {take1, has0};
      app_same_q  <= {same1, 1'b0};
      app_voq_q   <= {pkt_voq_i[sel1], pkt_voq_i[sel0]};
      app_chan_q  <= {sel1, sel0};
      app_slot_q  <= {pkt_slot_i[sel1], pkt_slot_i[sel0]};
      app_first_q <= {pkt_head_i[sel1], pkt_head_i[sel0]};
      app_last_q  <= {pkt_tail_i[sel1], pkt_tail_i[sel0]};
      app_link_q  <= {link1, link0};
      app_need_q  <= {need1, need0};
      app_cells_q <= {pkt_cells_i[sel1], pkt_cells_i[sel0]};
      if (has0) begin
        pick_first_q <= (take1 ? sel1 : sel0) + ChanBits'(1'b1);
      end
    end
  end

  // ==========================================================================
  // Append stage
  // ==========================================================================

  // An empty VOQ takes the packet as its head. Otherwise the packet is
  // linked from the tail, and a dequeue reading that tail in the same cycle
  // gets the new link through the forwarding in the bank.
  logic [NumEnq-1:0] app_empty;

  assign app_empty[0] = !count_nz[voq_index(app_voq_q[0])];
  assign app_empty[1] = !app_same_q[1] && !count_nz[voq_index(app_voq_q[1])];

  for (genvar k = 0; k < NumEnq; k++) begin : g_lane
    assign claim_v_o[k]    = app_v_q[k] && app_need_q[k];
    assign claim_bank_o[k] = app_link_q[k][AddrBits-1:IdxBits];
    assign link_we_o[k]    = app_v_q[k] && !app_empty[k];
    assign link_waddr_o[k] = app_link_q[k];
    assign link_wdata_o[k] = app_first_q[k];
    assign enq_valid_o[k]  = app_v_q[k];
    assign enq_o[k].voq    = app_voq_q[k];
    assign enq_o[k].chan   = port_id_t'(app_chan_q[k]);
    assign enq_o[k].cells  = app_cells_q[k];
    assign enq_o[k].slot   = app_slot_q[k];
  end

  // ==========================================================================
  // VOQ table
  // ==========================================================================

  logic [NumVoqs-1:0][ CntBits-1:0] count_d;
  logic [NumVoqs-1:0]               head_we;
  logic [NumVoqs-1:0][AddrBits-1:0] head_d;
  logic [NumVoqs-1:0]               tail_we;
  logic [NumVoqs-1:0][AddrBits-1:0] tail_d;

  always_comb begin
    for (int unsigned v = 0; v < NumVoqs; v++) begin
      logic        [LocalBits-1:0] local_voq;
      int unsigned                 group;
      logic        [   NumEnq-1:0] hit;
      logic        [  CntBits-1:0] add;
      logic                        dec;

      local_voq = LocalBits'(v);
      group     = v / (NumVoqs / NumGroups);
      add       = '0;
      for (int unsigned k = 0; k < NumEnq; k++) begin
        hit[k] = app_v_q[k] && (voq_index(app_voq_q[k]) == VoqBits'(v));
        if (hit[k]) begin
          add = add + CntBits'(app_cells_q[k]);
        end
      end
      dec        = issue_v_i[group] && (issue_voq_i[group] == local_voq);
      count_d[v] = count_q[v] + add - CntBits'(dec);

      head_we[v] = 1'b1;
      if (hit[0] && app_empty[0]) begin
        head_d[v] = app_first_q[0];
      end else if (hit[1] && app_empty[1]) begin
        head_d[v] = app_first_q[1];
      end else begin
        head_we[v] = ret_v_i[group] && ret_voq_i[group] == local_voq && count_nz[v];
        head_d[v]  = ret_next_i[group];
      end

      tail_we[v] = hit[0] || hit[1];
      tail_d[v]  = hit[1] ? app_last_q[1] : app_last_q[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      count_q <= count_d;
      for (int unsigned v = 0; v < NumVoqs; v++) begin
        if (head_we[v]) begin
          head_q[v] <= head_d[v];
        end
        if (tail_we[v]) begin
          tail_q[v] <= tail_d[v];
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  for (genvar g = 0; g < NumGroups; g++) begin : g_sva_group
    // The dispatcher never asks for a cell that the VOQ does not hold
    a_issue_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni) issue_v_i[g] |-> count_nz[{
      GroupBits'(g), issue_voq_i[g]
    }]);
  end

  for (genvar k = 0; k < NumEnq; k++) begin : g_sva_lane
    a_append_cells :
    assert property (@(posedge clk_i) disable iff (!rst_ni) app_v_q[k] |-> app_cells_q[k] != '0);
    a_link_tail :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        app_v_q[k] && !app_same_q[k] && !app_empty[k] |->
        app_link_q[k] == tail_q[voq_index(
        app_voq_q[k]
    )]);
    a_count_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni) app_v_q[k] |-> count_q[voq_index(
        app_voq_q[k]
    )] <= CntBits'(Cfg.IbufCells));
  end

  a_lane_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) app_v_q[1] |-> app_v_q[0]);
  a_link_banks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      claim_v_o[1] && claim_v_o[0] |-> claim_bank_o[1] != claim_bank_o[0]);

  for (genvar k = 0; k < NumEnq; k++) begin : g_sva_claim
    // A link write always has its port claimed
    a_link_claimed :
    assert property (@(posedge clk_i) disable iff (!rst_ni) link_we_o[k] |-> claim_v_o[k]);
  end
  a_pop_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pkt_pop_o & ~pkt_v_i) == '0);
`endif

endmodule
