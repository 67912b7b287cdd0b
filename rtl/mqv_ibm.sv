// ============================================================================
// mqv_ibm.sv : ingress buffer manager
// ============================================================================

module mqv_ibm
  import mqv_pkg::*;
#(
    parameter mqv_pkg::mqv_cfg_t Cfg = mqv_pkg::MqvDefaultCfg,
    localparam int unsigned CreditedBits = $clog2(Cfg.IbufCells + 1),
    localparam int unsigned QueuedBits = $clog2(Cfg.NumCores * 8 + 1)
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  mqv_rt_cfg_t                      cfg_i,
    input  mqv_pwr_cfg_t                     pwr_cfg_i,
    input  logic                             slot_start_i,
    input  logic         [Cfg.IbufBanks-1:0] bank_hold_i,
    // Cell writes and packet ends per host channel
    input  logic         [ Cfg.NumPorts-1:0] cell_valid_i,
    output logic         [ Cfg.NumPorts-1:0] cell_ready_o,
    input  mqv_icell_t   [ Cfg.NumPorts-1:0] cell_i,
    input  logic         [ Cfg.NumPorts-1:0] end_valid_i,
    output logic         [ Cfg.NumPorts-1:0] end_ready_o,
    input  mqv_pkt_end_t [ Cfg.NumPorts-1:0] end_i,
    // Appends
    output logic         [              1:0] enq_valid_o,
    output mqv_enq_ev_t  [              1:0] enq_o,
    // Dequeue requests per group
    input  logic         [ Cfg.NumCores-1:0] deq_valid_i,
    output logic         [ Cfg.NumCores-1:0] deq_ready_o,
    input  mqv_deq_req_t [ Cfg.NumCores-1:0] deq_i,
    output logic         [   QueuedBits-1:0] deq_queued_o,
    input  logic         [ Cfg.NumCores-1:0] group_eligible_i,
    input  logic         [ CreditedBits-1:0] credited_i,
    // Cells to the TX queues per link
    output logic         [ Cfg.NumLinks-1:0] tx_valid_o,
    input  logic         [ Cfg.NumLinks-1:0] tx_ready_i,
    output mqv_tx_cell_t [ Cfg.NumLinks-1:0] tx_o,
    output logic         [Cfg.IbufBanks-1:0] bank_en_o,
    output logic         [     LoadBits-1:0] load_o,
    output logic         [              2:0] bank_set_o,
    output logic                             bank_wait_o
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int unsigned NumChans = Cfg.NumPorts;
  localparam int unsigned NumGroups = Cfg.NumCores;
  localparam int unsigned NumLanes = Cfg.NumLinks;
  localparam int unsigned NumBanks = Cfg.IbufBanks;
  localparam int unsigned BankCells = Cfg.IbufCells / Cfg.IbufBanks;
  localparam int unsigned ChanBits = $clog2(NumChans);
  localparam int unsigned BankBits = $clog2(NumBanks);
  localparam int unsigned IdxBits = $clog2(BankCells);
  localparam int unsigned AddrBits = BankBits + IdxBits;
  localparam int unsigned LocalBits = $clog2(NumVoqs / NumGroups);
  localparam int unsigned PktBits = 6;
  localparam int unsigned NumEnq = 2;
  localparam int unsigned MetaBits = $bits(cell_len_t) + 2;
  localparam int unsigned DescBits = (IdxBits > MetaBits) ? IdxBits : MetaBits;

  // The run-time configuration carries nothing for the buffer yet
  /* verilator lint_off UNUSEDSIGNAL */
  mqv_rt_cfg_t unused_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_cfg = cfg_i;

  // ==========================================================================
  // Run flag and bank set
  // ==========================================================================

  // No port accepts a transfer until the first edge after reset
  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // Writes go only into the awake banks of the active set
  logic     [          NumBanks-1:0]                bank_active;
  logic     [          NumBanks-1:0]                bank_pd;
  logic     [          NumBanks-1:0][    IdxBits:0] bank_used;
  logic     [          NumBanks-1:0]                cell_gate_en;
  logic     [          NumBanks-1:0]                cell_clk;
  logic     [$clog2(NumBanks+1)-1:0]                bank_set;
  logic     [          NumChans-1:0]                chan_open;
  logic                                             set_waking;

  // ==========================================================================
  // Unit wiring
  // ==========================================================================

  // Bank reads
  logic     [          NumBanks-1:0]                rd_v;
  logic     [          NumBanks-1:0][  IdxBits-1:0] rd_idx;
  logic     [          NumBanks-1:0]                rd_want;
  logic     [         NumGroups-1:0]                issue_v;
  logic     [         NumGroups-1:0][LocalBits-1:0] issue_voq;
  logic     [         NumGroups-1:0]                ret_v;
  logic     [         NumGroups-1:0][LocalBits-1:0] ret_voq;
  logic     [         NumGroups-1:0][ AddrBits-1:0] ret_next;
  logic     [          NumLanes-1:0]                out_v;
  logic     [          NumLanes-1:0][ BankBits-1:0] out_bank;
  mqv_voq_t [          NumLanes-1:0]                out_voq;
  logic     [          NumLanes-1:0]                out_dis;
  target_t  [          NumLanes-1:0]                out_target;

  // Bank writes and drain
  logic     [          NumBanks-1:0]                bank_ok;
  logic     [          NumBanks-1:0]                wr_v;
  logic     [          NumBanks-1:0][ ChanBits-1:0] wr_chan;
  logic     [          NumBanks-1:0]                chain_we;
  logic     [          NumBanks-1:0][  IdxBits-1:0] chain_waddr;
  logic     [          NumBanks-1:0][ AddrBits-1:0] chain_wdata;
  logic     [          NumBanks-1:0]                drain_v;
  logic     [          NumBanks-1:0][  IdxBits-1:0] drain_idx;

  // Free lists
  logic     [          NumBanks-1:0]                free_avail;
  logic     [          NumBanks-1:0][  IdxBits-1:0] pop_idx;
  logic     [          NumBanks-1:0]                pop_list;
  logic     [          NumBanks-1:0][  IdxBits-1:0] free_head;
  logic     [          NumBanks-1:0]                push;
  logic     [          NumBanks-1:0][  IdxBits-1:0] push_idx;
  logic     [          NumBanks-1:0][  IdxBits-1:0] free_next;

  // Packets and appends
  logic     [          NumChans-1:0]                pkt_v;
  logic     [          NumChans-1:0]                pkt_pop;
  mqv_voq_t [          NumChans-1:0]                pkt_voq;
  target_t  [          NumChans-1:0]                pkt_slot;
  logic     [          NumChans-1:0][ AddrBits-1:0] pkt_head;
  logic     [          NumChans-1:0][ AddrBits-1:0] pkt_tail;
  logic     [          NumChans-1:0][  PktBits-1:0] pkt_cells;
  logic     [           NumVoqs-1:0][ AddrBits-1:0] voq_head;
  logic     [            NumEnq-1:0]                claim_v;
  logic     [            NumEnq-1:0][ BankBits-1:0] claim_bank;
  logic     [            NumEnq-1:0]                app_we;
  logic     [            NumEnq-1:0][ AddrBits-1:0] app_waddr;
  logic     [            NumEnq-1:0][ AddrBits-1:0] app_wdata;

  // RAM ports
  logic     [          NumBanks-1:0]                cell_en;
  logic     [          NumBanks-1:0][  IdxBits-1:0] cell_addr;
  payload_t [          NumBanks-1:0]                cell_wdata;
  payload_t [          NumBanks-1:0]                cell_rdata;
  logic     [          NumBanks-1:0]                desc_re;
  logic     [          NumBanks-1:0][  IdxBits-1:0] desc_raddr;
  logic     [          NumBanks-1:0]                desc_we;
  logic     [          NumBanks-1:0][  IdxBits-1:0] desc_waddr;
  logic     [          NumBanks-1:0][ DescBits-1:0] desc_wdata;
  logic     [          NumBanks-1:0][ DescBits-1:0] desc_rdata;
  logic     [          NumBanks-1:0]                link_re;
  logic     [          NumBanks-1:0][  IdxBits-1:0] link_raddr;
  logic     [          NumBanks-1:0]                link_we;
  logic     [          NumBanks-1:0][  IdxBits-1:0] link_waddr;
  logic     [          NumBanks-1:0][ AddrBits-1:0] link_wdata;
  logic     [          NumBanks-1:0][ AddrBits-1:0] link_rdata;
  logic     [          NumBanks-1:0][ AddrBits-1:0] link_fwd;

  // ==========================================================================
  // Units
  // ==========================================================================

  mqv_ibm_deq #(
      .Cfg(Cfg)
  ) u_deq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .run_i       (run_q),
      .deq_valid_i (deq_valid_i),
      .deq_ready_o (deq_ready_o),
      .deq_i       (deq_i),
      .queued_o    (deq_queued_o),
      .head_i      (voq_head),
      .link_i      (link_fwd),
      .rd_v_o      (rd_v),
      .rd_idx_o    (rd_idx),
      .rd_want_o   (rd_want),
      .issue_v_o   (issue_v),
      .issue_voq_o (issue_voq),
      .ret_v_o     (ret_v),
      .ret_voq_o   (ret_voq),
      .ret_next_o  (ret_next),
      .out_v_o     (out_v),
      .out_bank_o  (out_bank),
      .out_voq_o   (out_voq),
      .out_dis_o   (out_dis),
      .out_target_o(out_target)
  );

  // Writes are steered away from every bank that a dequeue wants in this
  // cycle. A request that loses its bank to an older one still holds it
  // off, which costs nothing because the bank is read anyway.
  assign bank_ok = bank_active & free_avail & ~rd_want;

  mqv_ibm_wr #(
      .Cfg(Cfg)
  ) u_wr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .run_i       (run_q),
      .cell_valid_i(cell_valid_i),
      .cell_ready_o(cell_ready_o),
      .end_valid_i (end_valid_i),
      .end_ready_o (end_ready_o),
      .end_i       (end_i),
      .bank_ok_i   (bank_ok),
      .pop_idx_i   (pop_idx),
      .bank_rd_i   (rd_v),
      .link_i      (link_fwd),
      .claim_v_i   (claim_v),
      .claim_bank_i(claim_bank),
      .wr_v_o      (wr_v),
      .wr_chan_o   (wr_chan),
      .link_we_o   (chain_we),
      .link_waddr_o(chain_waddr),
      .link_wdata_o(chain_wdata),
      .drain_v_o   (drain_v),
      .drain_idx_o (drain_idx),
      .pkt_v_o     (pkt_v),
      .pkt_pop_i   (pkt_pop),
      .pkt_voq_o   (pkt_voq),
      .pkt_slot_o  (pkt_slot),
      .pkt_head_o  (pkt_head),
      .pkt_tail_o  (pkt_tail),
      .pkt_cells_o (pkt_cells),
      .open_o      (chan_open)
  );

  mqv_ibm_voq #(
      .Cfg(Cfg)
  ) u_voq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pkt_v_i     (pkt_v),
      .pkt_pop_o   (pkt_pop),
      .pkt_voq_i   (pkt_voq),
      .pkt_slot_i  (pkt_slot),
      .pkt_head_i  (pkt_head),
      .pkt_tail_i  (pkt_tail),
      .pkt_cells_i (pkt_cells),
      .issue_v_i   (issue_v),
      .issue_voq_i (issue_voq),
      .ret_v_i     (ret_v),
      .ret_voq_i   (ret_voq),
      .ret_next_i  (ret_next),
      .head_o      (voq_head),
      .claim_v_o   (claim_v),
      .claim_bank_o(claim_bank),
      .link_we_o   (app_we),
      .link_waddr_o(app_waddr),
      .link_wdata_o(app_wdata),
      .enq_valid_o (enq_valid_o),
      .enq_o       (enq_o)
  );

  // A read frees its cell at once. The payload is already in the RAM output
  // register when the cell can be written again.
  assign push     = rd_v | drain_v;
  assign push_idx = rd_idx | drain_idx;

  mqv_ibm_free #(
      .Cfg(Cfg)
  ) u_free (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .pop_i     (wr_v),
      .push_i    (push),
      .push_idx_i(push_idx),
      .next_i    (free_next),
      .avail_o   (free_avail),
      .pop_idx_o (pop_idx),
      .pop_list_o(pop_list),
      .head_o    (free_head),
      .used_o    (bank_used)
  );

  mqv_ibm_pwr #(
      .Cfg(Cfg)
  ) u_pwr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (pwr_cfg_i),
      .slot_start_i(slot_start_i),
      .hold_i      (bank_hold_i),
      .used_i      (bank_used),
      .access_i    (cell_en),
      .write_i     (wr_v),
      .free_i      (push),
      .chan_busy_i (chan_open | cell_valid_i),
      .group_busy_i(group_eligible_i),
      .credited_i  (credited_i),
      .write_ok_o  (bank_active),
      .ram_pd_o    (bank_pd),
      .bank_en_o   (bank_en_o),
      .set_size_o  (bank_set),
      .waking_o    (set_waking),
      .load_o      (load_o)
  );

  // A cell offered and not written while a bank of the set wakes
  assign bank_wait_o = pwr_cfg_i.bank_sleep && set_waking && ((cell_valid_i & ~cell_ready_o) != '0);

  // The set size reads as size less one, 0 to 7
  assign bank_set_o = 3'(bank_set - 1'b1);

  // ==========================================================================
  // Bank ports
  // ==========================================================================

  // Each bank does one of: dequeue read, cell write, drain step, nothing.
  // A dequeue read also reads the descriptor and link and pushes the cell
  // on the free list through the descriptor write port. A cell write pops
  // the free list through the descriptor read port.
  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      cell_en[b]    = rd_v[b] || wr_v[b];
      cell_addr[b]  = rd_v[b] ? rd_idx[b] : pop_idx[b];
      cell_wdata[b] = cell_i[wr_chan[b]].data;

      desc_re[b]    = rd_v[b] || (wr_v[b] && pop_list[b]);
      desc_raddr[b] = rd_v[b] ? rd_idx[b] : pop_idx[b];
      desc_we[b]    = rd_v[b] || wr_v[b] || drain_v[b];
      desc_waddr[b] = wr_v[b] ? pop_idx[b] : push_idx[b];
      desc_wdata[b] = '0;
      if (wr_v[b]) begin
        desc_wdata[b][MetaBits-1:0] = {
          cell_i[wr_chan[b]].len, cell_i[wr_chan[b]].sop, cell_i[wr_chan[b]].eop
        };
      end else begin
        desc_wdata[b][IdxBits-1:0] = free_head[b];
      end
      free_next[b]  = desc_rdata[b][IdxBits-1:0];

      link_re[b]    = rd_v[b] || drain_v[b];
      link_raddr[b] = push_idx[b];
      link_we[b]    = chain_we[b];
      link_waddr[b] = chain_waddr[b];
      link_wdata[b] = chain_wdata[b];
      for (int unsigned k = 0; k < NumEnq; k++) begin
        if (app_we[k] && app_waddr[k][AddrBits-1:IdxBits] == BankBits'(b)) begin
          link_we[b]    = 1'b1;
          link_waddr[b] = app_waddr[k][IdxBits-1:0];
          link_wdata[b] = app_wdata[k];
        end
      end
    end
  end

  // A link read of the address written in the same cycle returns the new
  // link. This covers a dequeue of a VOQ's last cell in the cycle that a
  // packet is linked behind it. The compare runs in the cycle after, beside
  // the RAM access, because the write address comes out of the allocator.
  logic [NumBanks-1:0]               fwd_we_q;
  logic [NumBanks-1:0]               fwd_re_q;
  logic [NumBanks-1:0][ IdxBits-1:0] fwd_waddr_q;
  logic [NumBanks-1:0][ IdxBits-1:0] fwd_raddr_q;
  logic [NumBanks-1:0][AddrBits-1:0] fwd_data_q;
  logic [NumBanks-1:0]               fwd_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_we_q    <= '0;
      fwd_re_q    <= '0;
      fwd_waddr_q <= '0;
      fwd_raddr_q <= '0;
      fwd_data_q  <= '0;
    end else begin
      fwd_we_q    <= link_we;
      fwd_re_q    <= link_re;
      fwd_waddr_q <= link_waddr;
      fwd_raddr_q <= link_raddr;
      fwd_data_q  <= link_wdata;
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_fwd
    assign fwd_hit[b] = fwd_we_q[b] && fwd_re_q[b] && (fwd_waddr_q[b] == fwd_raddr_q[b]);
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    assign link_fwd[b] = fwd_hit[b] ? fwd_data_q[b] : link_rdata[b];

    // The cell RAM is clocked only in the cycles that access it
    assign cell_gate_en[b] = cell_en[b] || bank_hold_i[b];

    mqv_clock_gate u_cell_gate (
        .clk_i    (clk_i),
        .en_i     (cell_gate_en[b]),
        .test_en_i(1'b0),
        .clk_o    (cell_clk[b])
    );

    mqv_ram_sp #(
        .Depth(BankCells),
        .Width(PayloadBits)
    ) u_cells (
        .clk_i  (cell_clk[b]),
        .en_i   (cell_en[b]),
        .pd_i   (bank_pd[b]),
        .we_i   (wr_v[b]),
        .addr_i (cell_addr[b]),
        .wdata_i(cell_wdata[b]),
        .rdata_o(cell_rdata[b])
    );

    mqv_ram_1r1w #(
        .Depth(BankCells),
        .Width(DescBits)
    ) u_desc (
        .clk_i  (clk_i),
        .we_i   (desc_we[b]),
        .waddr_i(desc_waddr[b]),
        .wdata_i(desc_wdata[b]),
        .re_i   (desc_re[b]),
        .raddr_i(desc_raddr[b]),
        .rdata_o(desc_rdata[b])
    );

    mqv_ram_1r1w #(
        .Depth(BankCells),
        .Width(AddrBits)
    ) u_link (
        .clk_i  (clk_i),
        .we_i   (link_we[b]),
        .waddr_i(link_waddr[b]),
        .wdata_i(link_wdata[b]),
        .re_i   (link_re[b]),
        .raddr_i(link_raddr[b]),
        .rdata_o(link_rdata[b])
    );
  end

  // ==========================================================================
  // TX lanes
  // ==========================================================================

  // A lane takes the read data of the bank named in its lane register
  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      tx_valid_o[l]     = out_v[l];
      tx_o[l].data      = cell_rdata[out_bank[l]];
      tx_o[l].voq       = out_voq[l];
      tx_o[l].len       = desc_rdata[out_bank[l]][MetaBits-1:2];
      tx_o[l].sop       = desc_rdata[out_bank[l]][1];
      tx_o[l].eop       = desc_rdata[out_bank[l]][0];
      tx_o[l].discharge = out_dis[l];
      tx_o[l].target    = out_target[l];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  for (genvar c = 0; c < NumChans; c++) begin : g_sva_chan
    a_cell_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cell_valid_i[c] && !cell_ready_o[c] |=> $stable(
        cell_i[c]
    ));
  end

  for (genvar l = 0; l < NumLanes; l++) begin : g_sva_lane
    // The dispatcher keeps within the TX queue depth, so no cell waits
    a_tx_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni) tx_valid_o[l] |-> tx_ready_i[l]);
  end

  for (genvar g = 0; g < NumGroups; g++) begin : g_sva_group
    logic [NumLanes-1:0] group_out;
    always_comb begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        group_out[l] = tx_valid_o[l] && (int'(tx_o[l].voq.om) == g);
      end
    end
    a_group_one_cell :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(group_out));
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_sva_bank
    a_one_link_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {
          chain_we[b],
          app_we[0] && int'(app_waddr[0][AddrBits-1:IdxBits]) == b,
          app_we[1] && int'(app_waddr[1][AddrBits-1:IdxBits]) == b
        }
    ));
    a_write_has_cell :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wr_v[b] |-> free_avail[b]);
    a_write_not_wanted :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wr_v[b] |-> !rd_want[b]);
  end

  // Every cell is free, in a channel's pending packet, waiting for its
  // append or drain, or in a VOQ
  int held_cells;
  always_comb begin
    held_cells = 0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      held_cells += int'(BankCells) - int'(u_free.fill_q[b]) + int'(u_free.list_cnt_q[b]);
    end
    for (int unsigned c = 0; c < NumChans; c++) begin
      held_cells += int'(u_wr.chain_cells_q[c]);
      held_cells += u_wr.end_v_q[c] ? int'(u_wr.end_cells_q[c]) : 0;
      held_cells += u_wr.drain_busy_q[c] ? int'(u_wr.drain_left_q[c]) : 0;
    end
    for (int unsigned k = 0; k < NumEnq; k++) begin
      held_cells += u_voq.app_v_q[k] ? int'(u_voq.app_cells_q[k]) : 0;
    end
    for (int unsigned v = 0; v < NumVoqs; v++) begin
      held_cells += int'(u_voq.count_q[v]);
    end
  end

  a_cells_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_cells == int'(Cfg.IbufCells));
`endif

endmodule
