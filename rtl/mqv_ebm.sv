// ============================================================================
// mqv_ebm.sv : egress buffer, reassembly and host masters
// ============================================================================

module mqv_ebm
  import mqv_pkg::*;
  import mqv_ebm_pkg::*;
#(
    parameter  mqv_cfg_t    Cfg           = MqvDefaultCfg,
    parameter  type         axis_req_t    = mqv_axis_req_t,
    parameter  type         axis_rsp_t    = mqv_axis_rsp_t,
    localparam int unsigned CellCountBits = $clog2(Cfg.EbufCells + 1)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic          [ Cfg.NumPorts-1:0]       clk_hold_i,
    input  mqv_rt_cfg_t                             cfg_i,
    input  core_id_t                                core_id_i,
    input  logic                                    slot_start_i,
    input  logic          [ Cfg.NumCores-1:0]       peer_restart_i,
    input  logic          [ Cfg.NumCores-1:0]       peer_quiet_i,
    // Egress cell tokens and payload writes
    output logic          [ Cfg.NumLinks-1:0]       alloc_valid_o,
    output logic          [ Cfg.NumLinks-1:0][11:0] alloc_addr_o,
    input  logic          [ Cfg.NumLinks-1:0]       wr_valid_i,
    input  logic          [ Cfg.NumLinks-1:0][11:0] wr_addr_i,
    input  payload_t      [ Cfg.NumLinks-1:0]       wr_data_i,
    // Released cells
    input  logic          [              1:0]       rel_valid_i,
    input  mqv_rel_cell_t [              1:0]       rel_i,
    output logic                                    rel_ready_o,
    // Host masters
    output axis_req_t     [ Cfg.NumPorts-1:0]       axis_req_o,
    input  axis_rsp_t     [ Cfg.NumPorts-1:0]       axis_rsp_i,
    output mqv_ebm_ev_t                             ev_o,
    // Freed cells and free count for the egress credit scheduler
    output logic          [ Cfg.NumPorts-1:0]       out_free_o,
    output logic          [              1:0]       drop_free_o,
    output port_id_t      [              1:0]       drop_port_o,
    output logic                                    timeout_valid_o,
    output mqv_flow_t                               timeout_flow_o,
    output logic          [CellCountBits-1:0]       free_cells_o
);

  localparam int unsigned Lanes = Cfg.NumLinks;
  localparam int unsigned Ports = Cfg.NumPorts;
  localparam int unsigned Classes = Cfg.NumClasses;
  localparam int unsigned Banks = Cfg.EbufBanks;
  localparam int unsigned BankCells = Cfg.EbufCells / Cfg.EbufBanks;
  localparam int unsigned IndexBits = $clog2(BankCells);
  localparam int unsigned BankBits = $clog2(Banks);
  localparam int unsigned FreeBits = IndexBits + 1;
  localparam int unsigned Walkers = 2;
  localparam int unsigned Requesters = Ports + Walkers;

  // ==========================================================================
  // Free lists and write stage
  // ==========================================================================

  logic      [Banks-1:0]                head_valid;
  logic      [Banks-1:0][IndexBits-1:0] head_index;
  logic      [Banks-1:0]                pop;
  logic      [Banks-1:0][ FreeBits-1:0] free_count;
  logic      [Banks-1:0]                free_valid;
  logic      [Banks-1:0][IndexBits-1:0] free_index;
  logic      [Banks-1:0]                bank_we;
  logic      [Banks-1:0][IndexBits-1:0] bank_windex;
  payload_t  [Banks-1:0]                bank_wdata;
  logic      [Lanes-1:0]                stage_valid;
  ebm_addr_t [Lanes-1:0]                stage_addr;
  logic      [Lanes-1:0]                consume;
  logic                                 token_moving;

  for (genvar b = 0; b < Banks; b++) begin : g_free
    mqv_ebm_free #(
        .Cfg(Cfg)
    ) u_free (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_i      (free_valid[b]),
        .push_index_i(free_index[b]),
        .head_valid_o(head_valid[b]),
        .head_index_o(head_index[b]),
        .pop_i       (pop[b]),
        .free_count_o(free_count[b])
    );
  end

  mqv_ebm_alloc #(
      .Cfg(Cfg)
  ) u_alloc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .head_valid_i (head_valid),
      .head_index_i (head_index),
      .free_count_i (free_count),
      .pop_o        (pop),
      .alloc_valid_o(alloc_valid_o),
      .alloc_addr_o (alloc_addr_o),
      .wr_valid_i   (wr_valid_i),
      .wr_addr_i    (wr_addr_i),
      .wr_data_i    (wr_data_i),
      .bank_we_o    (bank_we),
      .bank_windex_o(bank_windex),
      .bank_wdata_o (bank_wdata),
      .stage_valid_o(stage_valid),
      .stage_addr_o (stage_addr),
      .consume_o    (consume),
      .move_valid_o (token_moving)
  );

  // ==========================================================================
  // Reassembly
  // ==========================================================================

  logic         [1:0] cell_link_valid;
  ebm_link_wr_t [1:0] cell_link;
  logic         [1:0] done_valid;
  ebm_done_t    [1:0] done;
  logic         [2:0] drop_valid;
  ebm_drop_t    [2:0] drop;
  logic         [2:0] gap_valid;
  port_id_t     [2:0] gap_port;
  logic               timeout_valid;
  port_id_t           timeout_port;
  logic               link_busy;
  logic               drop_busy;
  logic               reasm_idle;
  logic               drop_idle;

  mqv_ebm_reasm #(
      .Cfg(Cfg)
  ) u_reasm (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .slot_start_i   (slot_start_i),
      .peer_restart_i (peer_restart_i),
      .peer_quiet_i   (peer_quiet_i),
      .rel_valid_i    (rel_valid_i),
      .rel_i          (rel_i),
      .rel_ready_o    (rel_ready_o),
      .link_busy_i    (link_busy),
      .drop_busy_i    (drop_busy),
      .link_valid_o   (cell_link_valid),
      .link_o         (cell_link),
      .done_valid_o   (done_valid),
      .done_o         (done),
      .drop_valid_o   (drop_valid),
      .drop_o         (drop),
      .gap_valid_o    (gap_valid),
      .gap_port_o     (gap_port),
      .timeout_valid_o(timeout_valid),
      .timeout_port_o (timeout_port),
      .timeout_flow_o (timeout_flow_o),
      .idle_o         (reasm_idle)
  );

  // ==========================================================================
  // Packet queues
  // ==========================================================================

  logic         [Ports-1:0]              pop_valid;
  cls_t         [Ports-1:0]              pop_cls;
  logic         [Ports-1:0]              load_valid;
  cls_t         [Ports-1:0]              load_cls;
  ebm_link_t    [Ports-1:0]              load;
  logic         [Ports-1:0][Classes-1:0] queue_busy;
  logic         [Ports-1:0][Classes-1:0] queue_head_valid;
  ebm_pkt_t     [Ports-1:0][Classes-1:0] queue_head;
  logic         [      1:0]              pkt_link_valid;
  ebm_link_wr_t [      1:0]              pkt_link;

  mqv_ebm_pktq #(
      .Cfg(Cfg)
  ) u_pktq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .done_valid_i(done_valid),
      .done_i      (done),
      .link_valid_o(pkt_link_valid),
      .link_o      (pkt_link),
      .pop_valid_i (pop_valid),
      .pop_cls_i   (pop_cls),
      .load_valid_i(load_valid),
      .load_cls_i  (load_cls),
      .load_i      (load),
      .busy_o      (queue_busy),
      .head_valid_o(queue_head_valid),
      .head_o      (queue_head)
  );

  // ==========================================================================
  // Link write queues
  // ==========================================================================

  logic         [     Banks-1:0]                link_we;
  logic         [     Banks-1:0][IndexBits-1:0] link_windex;
  ebm_link_t    [     Banks-1:0]                link_wdata;
  logic         [Requesters-1:0]                req_valid;
  ebm_addr_t    [Requesters-1:0]                req_addr;
  logic         [Requesters-1:0]                req_block;
  logic         [Requesters-1:0]                gnt;
  ebm_link_t    [Requesters-1:0]                link_rdata;
  payload_t     [     Ports-1:0]                cell_rdata;

  logic         [           3:0]                link_push_valid;
  ebm_link_wr_t [           3:0]                link_push;

  // Cell appends first, then packet links, in lane order
  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      link_push_valid[k]   = cell_link_valid[k];
      link_push[k]         = cell_link[k];
      link_push_valid[k+2] = pkt_link_valid[k];
      link_push[k+2]       = pkt_link[k];
    end
  end

  mqv_ebm_linkq #(
      .Cfg      (Cfg),
      .Pushes   (4),
      .Queries  (Requesters),
      .Threshold(12)
  ) u_linkq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid_i (link_push_valid),
      .push_i       (link_push),
      .link_we_o    (link_we),
      .link_windex_o(link_windex),
      .link_wdata_o (link_wdata),
      .query_addr_i (req_addr),
      .block_o      (req_block),
      .busy_o       (link_busy)
  );

  // ==========================================================================
  // Banks
  // ==========================================================================

  mqv_ebm_banks #(
      .Cfg       (Cfg),
      .Readers   (Ports),
      .Requesters(Requesters)
  ) u_banks (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .we_i         (bank_we),
      .windex_i     (bank_windex),
      .wdata_i      (bank_wdata),
      .link_we_i    (link_we),
      .link_windex_i(link_windex),
      .link_wdata_i (link_wdata),
      .req_valid_i  (req_valid),
      .req_addr_i   (req_addr),
      .req_block_i  (req_block),
      .gnt_o        (gnt),
      .link_rdata_o (link_rdata),
      .cell_rdata_o (cell_rdata),
      .free_valid_o (free_valid),
      .free_index_o (free_index)
  );

  // ==========================================================================
  // Drop walkers
  // ==========================================================================

  mqv_ebm_drop #(
      .Cfg      (Cfg),
      .Pushes   (3),
      .Walkers  (Walkers),
      .Threshold(14)
  ) u_drop (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(drop_valid),
      .push_i      (drop),
      .busy_o      (drop_busy),
      .req_valid_o (req_valid[Ports+:Walkers]),
      .req_addr_o  (req_addr[Ports+:Walkers]),
      .gnt_i       (gnt[Ports+:Walkers]),
      .link_rdata_i(link_rdata[Ports+:Walkers]),
      .port_o      (drop_port_o),
      .idle_o      (drop_idle)
  );

  // ==========================================================================
  // Host masters
  // ==========================================================================

  logic [Ports-1:0] pkt_out;

  for (genvar p = 0; p < Ports; p++) begin : g_port
    mqv_ebm_master #(
        .Cfg       (Cfg),
        .axis_req_t(axis_req_t),
        .axis_rsp_t(axis_rsp_t)
    ) u_master (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clk_hold_i  (clk_hold_i[p]),
        .core_id_i   (core_id_i),
        .port_i      (port_id_t'(p)),
        .busy_i      (queue_busy[p]),
        .head_valid_i(queue_head_valid[p]),
        .head_i      (queue_head[p]),
        .pop_valid_o (pop_valid[p]),
        .pop_cls_o   (pop_cls[p]),
        .load_valid_o(load_valid[p]),
        .load_cls_o  (load_cls[p]),
        .load_o      (load[p]),
        .req_valid_o (req_valid[p]),
        .req_addr_o  (req_addr[p]),
        .gnt_i       (gnt[p]),
        .cell_rdata_i(cell_rdata[p]),
        .link_rdata_i(link_rdata[p]),
        .axis_req_o  (axis_req_o[p]),
        .axis_rsp_i  (axis_rsp_i[p]),
        .pkt_out_o   (pkt_out[p])
    );
  end

  // ==========================================================================
  // Freed cells and free count
  // ==========================================================================

  // Every bank grant returns its cell to the free list in the same cycle.
  // The count covers the free lists and the offered tokens, and shows the
  // cells consumed and freed up to the previous cycle.
  logic [CellCountBits-1:0] free_cells_q;

  assign out_free_o = gnt[Ports-1:0];
  assign drop_free_o = gnt[Ports+:Walkers];
  assign timeout_valid_o = timeout_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_cells_q <= CellCountBits'(Cfg.EbufCells);
    end else begin
      free_cells_q <= free_cells_q - CellCountBits'(unsigned'($countones(consume))) +
          CellCountBits'(unsigned'($countones(free_valid)));
    end
  end

  assign free_cells_o = free_cells_q;

  // ==========================================================================
  // Counter events
  // ==========================================================================

  // Three gap drops of one port can come in one cycle
  logic        [Ports-1:0][1:0] gap_add;
  mqv_ebm_ev_t                  ev_q;

  always_comb begin
    gap_add = '0;
    for (int unsigned p = 0; p < Ports; p++) begin
      for (int unsigned k = 0; k < 3; k++) begin
        if (gap_valid[k] && (gap_port[k] == port_id_t'(p))) begin
          gap_add[p] = gap_add[p] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_q <= '0;
    end else begin
      for (int unsigned p = 0; p < Ports; p++) begin
        ev_q.drop_gap[p]     <= gap_add[p];
        ev_q.drop_timeout[p] <= timeout_valid && (timeout_port == port_id_t'(p));
        ev_q.pkt_out[p]      <= pkt_out[p];
      end
    end
  end

  assign ev_o = ev_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Buffer conservation: every cell is free, offered as a token or in use
  localparam int unsigned UsedBits = $clog2(Cfg.EbufCells) + 1;

  logic [UsedBits-1:0] used_q;
  logic [UsedBits-1:0] free_total;
  logic                taken_q    [Cfg.EbufCells];
  logic                written_q  [Cfg.EbufCells];
  // Read by the unit testbench to wait for the pipeline to drain
  /* verilator lint_off UNUSEDSIGNAL */
  logic                quiet;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    free_total = '0;
    for (int unsigned b = 0; b < Banks; b++) begin
      free_total = free_total + UsedBits'(free_count[b]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      for (int unsigned a = 0; a < Cfg.EbufCells; a++) begin
        taken_q[a]   <= 1'b0;
        written_q[a] <= 1'b0;
      end
    end else begin
      used_q <= used_q + UsedBits'(unsigned'($countones(
          consume
      ))) - UsedBits'(unsigned'($countones(
          free_valid
      )));
      for (int unsigned l = 0; l < Lanes; l++) begin
        if (consume[l]) begin
          taken_q[alloc_addr_o[l]] <= 1'b1;
        end
        if (stage_valid[l]) begin
          written_q[stage_addr[l]] <= 1'b1;
        end
      end
      for (int unsigned b = 0; b < Banks; b++) begin
        if (free_valid[b]) begin
          taken_q[{BankBits'(b), free_index[b]}]   <= 1'b0;
          written_q[{BankBits'(b), free_index[b]}] <= 1'b0;
        end
      end
    end
  end

  a_conservation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_total + UsedBits'(unsigned'($countones(
      alloc_valid_o
  ))) + UsedBits'(token_moving) + used_q == UsedBits'(Cfg.EbufCells));

  a_free_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      UsedBits'(free_cells_q) + used_q == UsedBits'(Cfg.EbufCells));

  for (genvar l = 0; l < Lanes; l++) begin : g_lane_sva
    a_token_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        alloc_valid_o[l] |-> !taken_q[alloc_addr_o[l]]);
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank_sva
    a_free_in_use :
    assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid[b] |-> written_q[{
      BankBits'(b), free_index[b]
    }]);
  end

  for (genvar p = 0; p < Ports; p++) begin : g_port_sva
    a_read_after_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni) gnt[p] |-> written_q[req_addr[p]]);
  end

  for (genvar k = 0; k < 2; k++) begin : g_rel_sva
    a_release_written :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rel_valid_i[k] && rel_ready_o && !rel_i[k].lost && !rel_i[k].notice
        |-> taken_q[rel_i[k].addr]);
  end

  // Nothing in flight between the release input and the masters
  assign quiet = reasm_idle && drop_idle && (done_valid == '0);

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

  a_reset_quiet :
  assert property (@(posedge clk_i)
    reset_edges_q == 2'd3 && !rst_ni |-> !rel_ready_o && alloc_valid_o == '0);
`endif

endmodule
