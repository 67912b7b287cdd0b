// ============================================================================
// mqv_ibm_wr.sv : cell writes, pending packets and abort drain
// ============================================================================

module mqv_ibm_wr
  import mqv_pkg::*;
#(
    parameter mqv_pkg::mqv_cfg_t Cfg = mqv_pkg::MqvDefaultCfg,
    localparam int unsigned NumChans = Cfg.NumPorts,
    localparam int unsigned NumBanks = Cfg.IbufBanks,
    localparam int unsigned ChanBits = $clog2(NumChans),
    localparam int unsigned BankBits = $clog2(NumBanks),
    localparam int unsigned IdxBits = $clog2(Cfg.IbufCells / Cfg.IbufBanks),
    localparam int unsigned AddrBits = BankBits + IdxBits,
    localparam int unsigned PktBits = 6,
    localparam int unsigned NumEnq = 2
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      run_i,
    // Host ingress
    input  logic         [NumChans-1:0]               cell_valid_i,
    output logic         [NumChans-1:0]               cell_ready_o,
    input  logic         [NumChans-1:0]               end_valid_i,
    output logic         [NumChans-1:0]               end_ready_o,
    input  mqv_pkt_end_t [NumChans-1:0]               end_i,
    // Bank state
    input  logic         [NumBanks-1:0]               bank_ok_i,
    input  logic         [NumBanks-1:0][ IdxBits-1:0] pop_idx_i,
    input  logic         [NumBanks-1:0]               bank_rd_i,
    input  logic         [NumBanks-1:0][AddrBits-1:0] link_i,
    input  logic         [  NumEnq-1:0]               claim_v_i,
    input  logic         [  NumEnq-1:0][BankBits-1:0] claim_bank_i,
    // Bank commands
    output logic         [NumBanks-1:0]               wr_v_o,
    output logic         [NumBanks-1:0][ChanBits-1:0] wr_chan_o,
    output logic         [NumBanks-1:0]               link_we_o,
    output logic         [NumBanks-1:0][ IdxBits-1:0] link_waddr_o,
    output logic         [NumBanks-1:0][AddrBits-1:0] link_wdata_o,
    output logic         [NumBanks-1:0]               drain_v_o,
    output logic         [NumBanks-1:0][ IdxBits-1:0] drain_idx_o,
    // Complete packets for the append
    output logic         [NumChans-1:0]               pkt_v_o,
    input  logic         [NumChans-1:0]               pkt_pop_i,
    output mqv_voq_t     [NumChans-1:0]               pkt_voq_o,
    output target_t      [NumChans-1:0]               pkt_slot_o,
    output logic         [NumChans-1:0][AddrBits-1:0] pkt_head_o,
    output logic         [NumChans-1:0][AddrBits-1:0] pkt_tail_o,
    output logic         [NumChans-1:0][ PktBits-1:0] pkt_cells_o,
    output logic         [NumChans-1:0]               open_o
);

  // ==========================================================================
  // State
  // ==========================================================================

  // Pending packet of each channel, linked as its cells are written
  logic     [NumChans-1:0][AddrBits-1:0] chain_head_q;
  logic     [NumChans-1:0][AddrBits-1:0] chain_tail_q;
  logic     [NumChans-1:0][ PktBits-1:0] chain_cells_q;

  // Packet end waiting for the append or the drain
  logic     [NumChans-1:0]               end_v_q;
  logic     [NumChans-1:0]               end_commit_q;
  mqv_voq_t [NumChans-1:0]               end_voq_q;
  target_t  [NumChans-1:0]               end_slot_q;
  logic     [NumChans-1:0][AddrBits-1:0] end_head_q;
  logic     [NumChans-1:0][AddrBits-1:0] end_tail_q;
  logic     [NumChans-1:0][ PktBits-1:0] end_cells_q;

  // Drain of an aborted packet, one cell every second cycle
  logic     [NumChans-1:0]               drain_busy_q;
  logic     [NumChans-1:0]               drain_ready_q;
  logic     [NumChans-1:0][AddrBits-1:0] drain_addr_q;
  logic     [NumChans-1:0][ PktBits-1:0] drain_left_q;

  // Link of the previous cell waiting for a free link port
  logic     [NumChans-1:0]               lpend_v_q;
  logic     [NumChans-1:0][AddrBits-1:0] lpend_addr_q;
  logic     [NumChans-1:0][AddrBits-1:0] lpend_data_q;

  logic     [ChanBits-1:0]               link_first_q;

  // ==========================================================================
  // Word merge
  // ==========================================================================

  // OR of the words that at most one condition selects, as a balanced tree
  localparam int unsigned MergeWords = 2 * NumChans;
  localparam int unsigned MergeBits = IdxBits + AddrBits;

  function automatic logic [MergeBits-1:0] merge(input logic [MergeWords-1:0][MergeBits-1:0] words);
    logic [MergeWords-1:0][MergeBits-1:0] level;
    level = words;
    for (int unsigned span = 1; span < MergeWords; span = span * 2) begin
      for (int unsigned k = 0; k + span < MergeWords; k = k + 2 * span) begin
        level[k] = level[k] | level[k+span];
      end
    end
    return level[0];
  endfunction

  // ==========================================================================
  // Link ports
  // ==========================================================================

  // A cell after the first of its packet writes the link of the previous
  // cell, in the previous cell's bank. Appends own their link ports, parked
  // links come next, and one new link per bank after that. A link that
  // finds its port taken is parked, so the cell write itself never waits
  // for a link port.
  logic [NumBanks-1:0]               claimed;
  logic [NumChans-1:0]               lpend_go;
  logic [NumChans-1:0]               need_link;
  logic [NumChans-1:0][BankBits-1:0] tail_bank;
  logic [NumChans-1:0]               req;
  logic [NumChans-1:0]               link_now;

  // A parked link goes unless an append claims its bank or a parked link
  // earlier in rotation order wants the same bank. All channels are decided
  // side by side, since a chain over the channels would feed the allocator.
  logic [NumBanks-1:0]               app_claimed;
  logic [NumChans-1:0][BankBits-1:0] lpend_bank;

  always_comb begin
    app_claimed = '0;
    for (int unsigned k = 0; k < NumEnq; k++) begin
      if (claim_v_i[k]) begin
        app_claimed[claim_bank_i[k]] = 1'b1;
      end
    end

    for (int unsigned c = 0; c < NumChans; c++) begin
      lpend_bank[c] = lpend_addr_q[c][AddrBits-1:IdxBits];
    end

    for (int unsigned c = 0; c < NumChans; c++) begin
      logic                blocked;
      logic [ChanBits-1:0] prio_c;

      prio_c  = ChanBits'(c) - link_first_q;
      blocked = app_claimed[lpend_bank[c]];
      for (int unsigned d = 0; d < NumChans; d++) begin
        if (d != c && lpend_v_q[d] && lpend_bank[d] == lpend_bank[c] &&
            (ChanBits'(d) - link_first_q) < prio_c) begin
          blocked = 1'b1;
        end
      end
      lpend_go[c] = lpend_v_q[c] && !blocked;
    end

    claimed = app_claimed;
    for (int unsigned c = 0; c < NumChans; c++) begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (lpend_go[c] && int'(lpend_bank[c]) == b) begin
          claimed[b] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NumChans; c++) begin
      need_link[c] = (chain_cells_q[c] != '0);
      tail_bank[c] = chain_tail_q[c][AddrBits-1:IdxBits];
      // The packet end goes first, so a later cell never joins its chain
      req[c]       = run_i && cell_valid_i[c] && !end_valid_i[c] && (!lpend_v_q[c] || lpend_go[c]);
    end

    for (int unsigned c = 0; c < NumChans; c++) begin
      logic [ChanBits-1:0] prio_c;
      logic                blocked;

      prio_c  = ChanBits'(c) - link_first_q;
      blocked = claimed[tail_bank[c]];
      for (int unsigned d = 0; d < NumChans; d++) begin
        if (d != c && req[d] && need_link[d] && tail_bank[d] == tail_bank[c] &&
            (ChanBits'(d) - link_first_q) < prio_c) begin
          blocked = 1'b1;
        end
      end
      link_now[c] = need_link[c] && !blocked;
    end
  end

  // ==========================================================================
  // Bank allocation
  // ==========================================================================

  logic [NumBanks-1:0][ChanBits-1:0] plan_chan;
  logic [NumChans-1:0]               commit;
  logic [NumChans-1:0][BankBits-1:0] commit_bank;
  logic [NumChans-1:0][NumBanks-1:0] commit_onehot;
  logic [NumChans-1:0][AddrBits-1:0] new_addr;

  // Banks that a dequeue wants are already left out of bank_ok_i, so a
  // grant is a write
  mqv_ibm_alloc #(
      .Cfg(Cfg)
  ) u_alloc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_i         (req),
      .bank_ok_i     (bank_ok_i),
      .grant_o       (commit),
      .grant_bank_o  (commit_bank),
      .grant_onehot_o(commit_onehot),
      .bank_v_o      (wr_v_o),
      .bank_chan_o   (plan_chan)
  );

  // The new cell's address is an AND-OR over the banks, which keeps the
  // rank select out of the link write data
  always_comb begin
    for (int unsigned c = 0; c < NumChans; c++) begin
      logic [MergeWords-1:0][MergeBits-1:0] words;
      words = '0;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        words[b] = MergeBits'({BankBits'(b), pop_idx_i[b]} & {AddrBits{commit_onehot[c][b]}});
      end
      new_addr[c] = AddrBits'(merge(words));
    end
  end

  assign wr_chan_o    = plan_chan;
  assign cell_ready_o = commit;

  // Chain links. A bank takes at most one, a parked link or a new one, so
  // each port is an AND-OR over the channels.
  logic [NumChans-1:0] link_new;

  assign link_new = commit & link_now;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      logic [MergeWords-1:0][MergeBits-1:0] words;
      logic [MergeWords-1:0]                hit;
      logic [ MergeBits-1:0]                port;
      for (int unsigned c = 0; c < NumChans; c++) begin
        hit[2*c]     = lpend_go[c] && (int'(lpend_bank[c]) == b);
        hit[2*c+1]   = link_new[c] && (int'(tail_bank[c]) == b);
        words[2*c]   = {lpend_addr_q[c][IdxBits-1:0], lpend_data_q[c]} & {MergeBits{hit[2*c]}};
        words[2*c+1] = {chain_tail_q[c][IdxBits-1:0], new_addr[c]} & {MergeBits{hit[2*c+1]}};
      end
      port            = merge(words);
      link_we_o[b]    = |hit;
      link_waddr_o[b] = port[MergeBits-1:AddrBits];
      link_wdata_o[b] = port[AddrBits-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lpend_v_q    <= '0;
      lpend_addr_q <= '0;
      lpend_data_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumChans; c++) begin
        if (commit[c] && need_link[c] && !link_now[c]) begin
          lpend_v_q[c]    <= 1'b1;
          lpend_addr_q[c] <= chain_tail_q[c];
          lpend_data_q[c] <= new_addr[c];
        end else if (lpend_go[c]) begin
          lpend_v_q[c] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Packet ends
  // ==========================================================================

  logic [NumChans-1:0] end_take;
  logic [NumChans-1:0] drain_load;

  // A packet is handed on only once all its links are written
  assign end_ready_o = {NumChans{run_i}} & ~end_v_q & (~lpend_v_q | lpend_go);
  assign end_take    = end_valid_i & end_ready_o;
  assign drain_load  = end_v_q & ~end_commit_q & ~drain_busy_q;

  assign pkt_v_o     = end_v_q & end_commit_q;
  assign pkt_voq_o   = end_voq_q;
  assign pkt_slot_o  = end_slot_q;
  assign pkt_head_o  = end_head_q;
  assign pkt_tail_o  = end_tail_q;
  assign pkt_cells_o = end_cells_q;

  for (genvar c = 0; c < NumChans; c++) begin : g_open
    assign open_o[c] = (chain_cells_q[c] != '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_head_q  <= '0;
      chain_tail_q  <= '0;
      chain_cells_q <= '0;
      end_v_q       <= '0;
      end_commit_q  <= '0;
      end_voq_q     <= '0;
      end_slot_q    <= '0;
      end_head_q    <= '0;
      end_tail_q    <= '0;
      end_cells_q   <= '0;
      link_first_q  <= '0;
    end else begin
      link_first_q <= link_first_q + ChanBits'(1'b1);
      for (int unsigned c = 0; c < NumChans; c++) begin
        if (end_take[c]) begin
          // An end with no cell behind it carries nothing to append or free
          end_v_q[c]       <= (chain_cells_q[c] != '0);
          end_commit_q[c]  <= end_i[c].commit;
          end_voq_q[c]     <= end_i[c].voq;
          end_slot_q[c]    <= end_i[c].slot;
          end_head_q[c]    <= chain_head_q[c];
          end_tail_q[c]    <= chain_tail_q[c];
          end_cells_q[c]   <= chain_cells_q[c];
          chain_cells_q[c] <= '0;
        end else begin
          if (pkt_pop_i[c] || drain_load[c]) begin
            end_v_q[c] <= 1'b0;
          end
          if (commit[c]) begin
            if (!need_link[c]) begin
              chain_head_q[c] <= new_addr[c];
            end
            chain_tail_q[c]  <= new_addr[c];
            chain_cells_q[c] <= chain_cells_q[c] + PktBits'(1'b1);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Abort drain
  // ==========================================================================

  // A drain step reads the link of its cell and pushes the cell on its
  // bank's free list, so it needs a bank that is neither read nor written.
  logic [NumChans-1:0]               drain_step;

  // The lowest channel wins a bank that several drains want
  logic [NumChans-1:0]               drain_want;
  logic [NumChans-1:0][BankBits-1:0] drain_bank;

  always_comb begin
    logic [NumBanks-1:0] taken;

    taken = bank_rd_i | wr_v_o;
    for (int unsigned c = 0; c < NumChans; c++) begin
      drain_want[c] = drain_busy_q[c] && drain_ready_q[c];
      drain_bank[c] = drain_addr_q[c][AddrBits-1:IdxBits];
    end

    drain_step = '0;
    for (int unsigned c = 0; c < NumChans; c++) begin
      logic first;
      first = 1'b1;
      for (int unsigned d = 0; d < c; d++) begin
        if (drain_want[d] && drain_bank[d] == drain_bank[c]) begin
          first = 1'b0;
        end
      end
      drain_step[c] = drain_want[c] && first && !taken[drain_bank[c]];
    end
    for (int unsigned b = 0; b < NumBanks; b++) begin
      logic [MergeWords-1:0][MergeBits-1:0] words;
      logic [  NumChans-1:0]                hit;
      words = '0;
      for (int unsigned c = 0; c < NumChans; c++) begin
        hit[c]   = drain_step[c] && (int'(drain_bank[c]) == b);
        words[c] = MergeBits'(drain_addr_q[c][IdxBits-1:0] & {IdxBits{hit[c]}});
      end
      drain_v_o[b]   = |hit;
      drain_idx_o[b] = IdxBits'(merge(words));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_busy_q  <= '0;
      drain_ready_q <= '0;
      drain_addr_q  <= '0;
      drain_left_q  <= '0;
    end else begin
      for (int unsigned c = 0; c < NumChans; c++) begin
        if (drain_load[c]) begin
          drain_busy_q[c]  <= 1'b1;
          drain_ready_q[c] <= 1'b1;
          drain_addr_q[c]  <= end_head_q[c];
          drain_left_q[c]  <= end_cells_q[c];
        end else if (drain_step[c]) begin
          drain_ready_q[c] <= 1'b0;
          drain_left_q[c]  <= drain_left_q[c] - PktBits'(1'b1);
          if (drain_left_q[c] == PktBits'(1'b1)) begin
            drain_busy_q[c] <= 1'b0;
          end
        end else if (drain_busy_q[c] && !drain_ready_q[c]) begin
          // Link read data of the step before
          drain_addr_q[c]  <= link_i[drain_addr_q[c][AddrBits-1:IdxBits]];
          drain_ready_q[c] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  for (genvar c = 0; c < NumChans; c++) begin : g_sva_chan
    a_cell_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cell_valid_i[c] && !cell_ready_o[c] |=> cell_valid_i[c]);
    a_end_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        end_valid_i[c] && !end_ready_o[c] |=> end_valid_i[c] && $stable(
        end_i[c]
    ));
    a_link_parked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lpend_v_q[c] && !lpend_go[c] |-> !cell_ready_o[c] && !end_ready_o[c]);
    a_end_has_cells :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        end_valid_i[c] |-> chain_cells_q[c] != '0);
    a_chain_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        chain_cells_q[c] <= PktBits'(Cfg.MaxPktCells));
    a_new_addr_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        commit[c] |-> new_addr[c][AddrBits-1:IdxBits] == commit_bank[c]);
    a_ready_needs_run :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !run_i |-> !cell_ready_o[c] && !end_ready_o[c]);
    a_drain_left :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        drain_busy_q[c] |-> drain_left_q[c] != '0);
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_sva_bank
    logic [NumChans-1:0] link_writers;
    always_comb begin
      for (int unsigned c = 0; c < NumChans; c++) begin
        link_writers[c] = (lpend_go[c] && int'(lpend_bank[c]) == b) ||
            (link_new[c] && int'(tail_bank[c]) == b);
      end
    end
    a_one_link_writer :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(link_writers));
    a_bank_excl :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {bank_rd_i[b], wr_v_o[b], drain_v_o[b]}
    ));
    for (genvar k = 0; k < NumEnq; k++) begin : g_claim
      a_link_claim :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          claim_v_i[k] && int'(claim_bank_i[k]) == b |-> !link_we_o[b]);
    end
  end
`endif

endmodule
