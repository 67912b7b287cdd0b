// ============================================================================
// mqv_ibm_deq.sv : dequeue queues and bank read issue
// ============================================================================

module mqv_ibm_deq
  import mqv_pkg::*;
#(
    parameter mqv_pkg::mqv_cfg_t Cfg = mqv_pkg::MqvDefaultCfg,
    localparam int unsigned NumGroups = Cfg.NumCores,
    localparam int unsigned NumBanks = Cfg.IbufBanks,
    localparam int unsigned NumLanes = Cfg.NumLinks,
    localparam int unsigned BankBits = $clog2(NumBanks),
    localparam int unsigned IdxBits = $clog2(Cfg.IbufCells / Cfg.IbufBanks),
    localparam int unsigned AddrBits = BankBits + IdxBits,
    localparam int unsigned LocalBits = $clog2(NumVoqs / NumGroups),
    localparam int unsigned Depth = 8,
    localparam int unsigned QueuedBits = $clog2(NumGroups * Depth + 1)
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         run_i,
    // Dispatcher
    input  logic         [ NumGroups-1:0]                deq_valid_i,
    output logic         [ NumGroups-1:0]                deq_ready_o,
    input  mqv_deq_req_t [ NumGroups-1:0]                deq_i,
    output logic         [QueuedBits-1:0]                queued_o,
    // VOQ heads and link read data
    input  logic         [   NumVoqs-1:0][ AddrBits-1:0] head_i,
    input  logic         [  NumBanks-1:0][ AddrBits-1:0] link_i,
    // Bank reads in this cycle
    output logic         [  NumBanks-1:0]                rd_v_o,
    output logic         [  NumBanks-1:0][  IdxBits-1:0] rd_idx_o,
    output logic         [  NumBanks-1:0]                rd_want_o,
    // VOQ updates
    output logic         [ NumGroups-1:0]                issue_v_o,
    output logic         [ NumGroups-1:0][LocalBits-1:0] issue_voq_o,
    output logic         [ NumGroups-1:0]                ret_v_o,
    output logic         [ NumGroups-1:0][LocalBits-1:0] ret_voq_o,
    output logic         [ NumGroups-1:0][ AddrBits-1:0] ret_next_o,
    // Read data routing per lane, one cycle after the read
    output logic         [  NumLanes-1:0]                out_v_o,
    output logic         [  NumLanes-1:0][ BankBits-1:0] out_bank_o,
    output mqv_voq_t     [  NumLanes-1:0]                out_voq_o,
    output logic         [  NumLanes-1:0]                out_dis_o,
    output target_t      [  NumLanes-1:0]                out_target_o
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  localparam int unsigned PtrBits = $clog2(Depth);
  localparam int unsigned StampBits = 6;
  localparam int unsigned GroupBits = $clog2(NumGroups);

  typedef struct packed {
    mqv_voq_t             voq;
    link_id_t             link;
    logic                 discharge;
    target_t              target;
    logic [StampBits-1:0] stamp;
  } entry_t;

  // ==========================================================================
  // Request queues, one per group
  // ==========================================================================

  entry_t [ NumGroups-1:0][  Depth-1:0] fifo_q;
  logic   [ NumGroups-1:0][PtrBits-1:0] rd_ptr_q;
  logic   [ NumGroups-1:0][PtrBits-1:0] wr_ptr_q;
  logic   [ NumGroups-1:0][  PtrBits:0] count_q;
  logic   [ StampBits-1:0]              stamp_q;
  logic   [QueuedBits-1:0]              queued_sum;

  logic   [ NumGroups-1:0]              accept;
  logic   [ NumGroups-1:0]              queued;
  logic   [ NumGroups-1:0]              req_v;
  entry_t [ NumGroups-1:0]              req;

  always_comb begin
    for (int unsigned g = 0; g < NumGroups; g++) begin
      deq_ready_o[g] = run_i && (count_q[g] < (PtrBits + 1)'(Depth));
      accept[g]      = deq_valid_i[g] && deq_ready_o[g];
      queued[g]      = (count_q[g] != '0);
      req_v[g]       = queued[g] || accept[g];
      if (queued[g]) begin
        req[g] = fifo_q[g][rd_ptr_q[g]];
      end else begin
        req[g].voq       = deq_i[g].voq;
        req[g].link      = deq_i[g].link;
        req[g].discharge = deq_i[g].discharge;
        req[g].target    = deq_i[g].target;
        req[g].stamp     = stamp_q;
      end
    end
  end

  // Requests accepted and not yet issued, as of the cycle before
  always_comb begin
    queued_sum = '0;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      queued_sum = queued_sum + QueuedBits'(count_q[g]);
    end
  end

  assign queued_o = queued_sum;

  // ==========================================================================
  // Cell address
  // ==========================================================================

  // A group issues at most one read per cycle, in order. When its read of
  // the cycle before was from the same VOQ, the head is the link that read
  // returns now, so back-to-back dequeues of one VOQ need no wait.
  logic [NumGroups-1:0]                ret_v_q;
  logic [NumGroups-1:0][LocalBits-1:0] ret_voq_q;
  logic [NumGroups-1:0][ BankBits-1:0] ret_bank_q;
  logic [NumGroups-1:0][ AddrBits-1:0] ret_next;
  logic [NumGroups-1:0][LocalBits-1:0] req_local;
  logic [NumGroups-1:0][ AddrBits-1:0] req_addr;
  logic [NumGroups-1:0][ BankBits-1:0] req_bank;

  always_comb begin
    for (int unsigned g = 0; g < NumGroups; g++) begin
      ret_next[g]  = link_i[ret_bank_q[g]];
      req_local[g] = LocalBits'(voq_index(req[g].voq));
      if (ret_v_q[g] && ret_voq_q[g] == req_local[g]) begin
        req_addr[g] = ret_next[g];
      end else begin
        req_addr[g] = head_i[{GroupBits'(g), req_local[g]}];
      end
      req_bank[g] = req_addr[g][AddrBits-1:IdxBits];
    end
  end

  // ==========================================================================
  // Issue arbitration
  // ==========================================================================

  // The oldest request wins a bank and a TX lane, group number breaking
  // ties. Eight requests on one bank thus take eight cycles in age order.
  logic [NumGroups-1:0][StampBits-1:0] age;
  logic [NumGroups-1:0]                grant;

  always_comb begin
    for (int unsigned g = 0; g < NumGroups; g++) begin
      age[g] = stamp_q - req[g].stamp;
    end
    for (int unsigned g = 0; g < NumGroups; g++) begin
      logic blocked;
      blocked = 1'b0;
      for (int unsigned h = 0; h < NumGroups; h++) begin
        if (h != g && req_v[h] && (age[h] > age[g] || (age[h] == age[g] && h < g)) &&
            (req_bank[h] == req_bank[g] || req[h].link == req[g].link)) begin
          blocked = 1'b1;
        end
      end
      grant[g] = req_v[g] && !blocked;
    end
  end

  // Index of the one selected group, as a balanced OR tree
  function automatic logic [IdxBits-1:0] merge_idx(input logic [NumGroups-1:0] sel,
                                                   input logic [NumGroups-1:0][AddrBits-1:0] addr);
    logic [NumGroups-1:0][IdxBits-1:0] level;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      level[g] = addr[g][IdxBits-1:0] & {IdxBits{sel[g]}};
    end
    for (int unsigned span = 1; span < NumGroups; span = span * 2) begin
      for (int unsigned k = 0; k + span < NumGroups; k = k + 2 * span) begin
        level[k] = level[k] | level[k+span];
      end
    end
    return level[0];
  endfunction

  // Banks that some request wants in this cycle, whether it wins or not. A
  // bank has at most one grant, so its read index is an AND-OR over the
  // groups.
  logic [NumBanks-1:0][NumGroups-1:0] bank_hit;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned g = 0; g < NumGroups; g++) begin
        bank_hit[b][g] = req_v[g] && (int'(req_bank[g]) == b);
      end
      rd_want_o[b] = |bank_hit[b];
      rd_v_o[b]    = |(bank_hit[b] & grant);
      rd_idx_o[b]  = merge_idx(bank_hit[b] & grant, req_addr);
    end
  end

  assign issue_v_o   = grant;
  assign issue_voq_o = req_local;
  assign ret_v_o     = ret_v_q;
  assign ret_voq_o   = ret_voq_q;
  assign ret_next_o  = ret_next;

  // ==========================================================================
  // Queue and return registers
  // ==========================================================================

  // A request that issues at once never enters its queue
  logic [NumGroups-1:0] push;
  logic [NumGroups-1:0] pop;

  assign pop  = grant & queued;
  assign push = accept & (queued | ~grant);

  logic     [NumLanes-1:0]               out_v_q;
  logic     [NumLanes-1:0][BankBits-1:0] out_bank_q;
  mqv_voq_t [NumLanes-1:0]               out_voq_q;
  logic     [NumLanes-1:0]               out_dis_q;
  target_t  [NumLanes-1:0]               out_target_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_q       <= '0;
      rd_ptr_q     <= '0;
      wr_ptr_q     <= '0;
      count_q      <= '0;
      stamp_q      <= '0;
      ret_v_q      <= '0;
      ret_voq_q    <= '0;
      ret_bank_q   <= '0;
      out_v_q      <= '0;
      out_bank_q   <= '0;
      out_voq_q    <= '0;
      out_dis_q    <= '0;
      out_target_q <= '0;
    end else begin
      stamp_q <= stamp_q + StampBits'(1'b1);
      for (int unsigned g = 0; g < NumGroups; g++) begin
        if (push[g]) begin
          fifo_q[g][wr_ptr_q[g]].voq       <= deq_i[g].voq;
          fifo_q[g][wr_ptr_q[g]].link      <= deq_i[g].link;
          fifo_q[g][wr_ptr_q[g]].discharge <= deq_i[g].discharge;
          fifo_q[g][wr_ptr_q[g]].target    <= deq_i[g].target;
          fifo_q[g][wr_ptr_q[g]].stamp     <= stamp_q;
          wr_ptr_q[g]                      <= wr_ptr_q[g] + PtrBits'(1'b1);
        end
        if (pop[g]) begin
          rd_ptr_q[g] <= rd_ptr_q[g] + PtrBits'(1'b1);
        end
        count_q[g]    <= count_q[g] + (PtrBits + 1)'(push[g]) - (PtrBits + 1)'(pop[g]);
        ret_v_q[g]    <= grant[g];
        ret_voq_q[g]  <= req_local[g];
        ret_bank_q[g] <= req_bank[g];
      end

      // Each lane takes at most one grant, so the lane registers hold the
      // bank that feeds the lane and a binary select replaces a per-bank
      // AND-OR on the wide read data
      out_v_q <= '0;
      for (int unsigned g = 0; g < NumGroups; g++) begin
        if (grant[g]) begin
          out_v_q[req[g].link]      <= 1'b1;
          out_bank_q[req[g].link]   <= req_bank[g];
          out_voq_q[req[g].link]    <= req[g].voq;
          out_dis_q[req[g].link]    <= req[g].discharge;
          out_target_q[req[g].link] <= req[g].target;
        end
      end
    end
  end

  assign out_v_o      = out_v_q;
  assign out_bank_o   = out_bank_q;
  assign out_voq_o    = out_voq_q;
  assign out_dis_o    = out_dis_q;
  assign out_target_o = out_target_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  for (genvar g = 0; g < NumGroups; g++) begin : g_sva_group
    a_req_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        deq_valid_i[g] && !deq_ready_o[g] |=> deq_valid_i[g] && $stable(
        deq_i[g]
    ));
    a_req_group :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        deq_valid_i[g] |-> int'(deq_i[g].voq.om) == g);
    a_fifo_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q[g] <= (PtrBits + 1)'(Depth));
    a_fifo_ptrs :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (wr_ptr_q[g] - rd_ptr_q[g]) == count_q[g][PtrBits-1:0]);
    a_ready_needs_run :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !run_i |-> !deq_ready_o[g]);
  end

  // The oldest request is never blocked, so the queues always move
  logic [NumGroups-1:0] oldest;
  always_comb begin
    oldest = '0;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      oldest[g] = req_v[g];
      for (int unsigned h = 0; h < NumGroups; h++) begin
        if (h != g && req_v[h] && (age[h] > age[g] || (age[h] == age[g] && h < g))) begin
          oldest[g] = 1'b0;
        end
      end
    end
  end

  a_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (oldest & ~grant) == '0);

  for (genvar b = 0; b < NumBanks; b++) begin : g_sva_bank
    logic [GroupBits:0] bank_grants;
    always_comb begin
      bank_grants = '0;
      for (int unsigned g = 0; g < NumGroups; g++) begin
        bank_grants = bank_grants + (GroupBits + 1)'(grant[g] && int'(req_bank[g]) == b);
      end
    end
    a_one_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni) bank_grants <= 1);
  end

  for (genvar l = 0; l < NumLanes; l++) begin : g_sva_lane
    logic [GroupBits:0] lane_grants;
    always_comb begin
      lane_grants = '0;
      for (int unsigned g = 0; g < NumGroups; g++) begin
        lane_grants = lane_grants + (GroupBits + 1)'(grant[g] && int'(req[g].link) == l);
      end
    end
    a_one_lane :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lane_grants <= 1);
  end
`endif

endmodule
