// ============================================================================
// mqv_ebm_banks.sv : egress cell and link banks with arbitration
// ============================================================================

module mqv_ebm_banks
  import mqv_pkg::*;
  import mqv_ebm_pkg::*;
#(
    parameter mqv_cfg_t Cfg = MqvDefaultCfg,
    parameter int unsigned Readers = 8,
    parameter int unsigned Requesters = 10,
    localparam int unsigned Banks = Cfg.EbufBanks,
    localparam int unsigned BankCells = Cfg.EbufCells / Cfg.EbufBanks,
    localparam int unsigned IndexBits = $clog2(BankCells),
    localparam int unsigned BankBits = $clog2(Banks)
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // Cell writes, first claim on a bank
    input  logic      [     Banks-1:0]                we_i,
    input  logic      [     Banks-1:0][IndexBits-1:0] windex_i,
    input  payload_t  [     Banks-1:0]                wdata_i,
    // Link writes from the link write queues
    input  logic      [     Banks-1:0]                link_we_i,
    input  logic      [     Banks-1:0][IndexBits-1:0] link_windex_i,
    input  ebm_link_t [     Banks-1:0]                link_wdata_i,
    // Reads. Requesters below Readers also read the cell, the rest only its
    // link entry. Every grant returns the cell to its free list.
    input  logic      [Requesters-1:0]                req_valid_i,
    input  ebm_addr_t [Requesters-1:0]                req_addr_i,
    input  logic      [Requesters-1:0]                req_block_i,
    output logic      [Requesters-1:0]                gnt_o,
    output ebm_link_t [Requesters-1:0]                link_rdata_o,
    output payload_t  [   Readers-1:0]                cell_rdata_o,
    // Freed cells
    output logic      [     Banks-1:0]                free_valid_o,
    output logic      [     Banks-1:0][IndexBits-1:0] free_index_o
);

  localparam int unsigned ReqBits = $clog2(Requesters);

  function automatic logic [BankBits-1:0] bank_of(ebm_addr_t addr);
    return BankBits'(addr >> IndexBits);
  endfunction

  // ==========================================================================
  // Arbitration
  // ==========================================================================

  // A cell write always wins its bank. Link-only readers do not touch the
  // cell RAM and may still be granted beside the write.
  logic      [     Banks-1:0][Requesters-1:0] eligible;
  logic      [     Banks-1:0][Requesters-1:0] bank_gnt;
  logic      [     Banks-1:0]                 bank_any;
  logic      [     Banks-1:0][   ReqBits-1:0] bank_winner;
  logic      [     Banks-1:0]                 bank_cell_read;
  logic      [     Banks-1:0][ IndexBits-1:0] bank_rindex;
  logic      [     Banks-1:0][   ReqBits-1:0] rr_q;

  logic      [Requesters-1:0][     Banks-1:0] gnt_bank_q;

  payload_t  [     Banks-1:0]                 cell_rdata;
  ebm_link_t [     Banks-1:0]                 link_rdata;

  always_comb begin
    eligible = '0;
    for (int unsigned r = 0; r < Requesters; r++) begin
      for (int unsigned b = 0; b < Banks; b++) begin
        if (req_valid_i[r] && !req_block_i[r] && (bank_of(
                req_addr_i[r]
            ) == BankBits'(b)) && !(r < Readers && we_i[b])) begin
          eligible[b][r] = 1'b1;
        end
      end
    end
  end

  // Round robin from the requester after the last winner
  always_comb begin
    bank_gnt    = '0;
    bank_any    = '0;
    bank_winner = '0;
    for (int unsigned b = 0; b < Banks; b++) begin
      for (int unsigned k = 0; k < Requesters; k++) begin
        int unsigned r;
        r = 32'(rr_q[b]) + k;
        if (r >= Requesters) begin
          r = r - Requesters;
        end
        if (!bank_any[b] && eligible[b][r]) begin
          bank_winner[b] = ReqBits'(r);
          bank_any[b]    = 1'b1;
        end
      end
      if (bank_any[b]) begin
        bank_gnt[b][bank_winner[b]] = 1'b1;
      end
    end
  end

  always_comb begin
    gnt_o          = '0;
    bank_cell_read = '0;
    bank_rindex    = '0;
    for (int unsigned b = 0; b < Banks; b++) begin
      gnt_o             = gnt_o | bank_gnt[b];
      bank_rindex[b]    = req_addr_i[bank_winner[b]][IndexBits-1:0];
      bank_cell_read[b] = bank_any[b] && (32'(bank_winner[b]) < Readers);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q <= '0;
    end else begin
      for (int unsigned b = 0; b < Banks; b++) begin
        if (bank_any[b]) begin
          rr_q[b] <= (32'(bank_winner[b]) == Requesters - 1) ? '0 : bank_winner[b] + 1'b1;
        end
      end
    end
  end

  // The bank of each grant is kept one-hot for the read data select
  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < Requesters; r++) begin
      if (gnt_o[r]) begin
        for (int unsigned b = 0; b < Banks; b++) begin
          gnt_bank_q[r][b] <= bank_gnt[b][r];
        end
      end
    end
  end

  assign free_valid_o = bank_any;
  assign free_index_o = bank_rindex;

  // ==========================================================================
  // Banks
  // ==========================================================================

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    mqv_ram_sp #(
        .Depth(BankCells),
        .Width(PayloadBits)
    ) u_cells (
        .clk_i  (clk_i),
        .en_i   (we_i[b] || bank_cell_read[b]),
        .pd_i   (1'b0),
        .we_i   (we_i[b]),
        .addr_i (we_i[b] ? windex_i[b] : bank_rindex[b]),
        .wdata_i(wdata_i[b]),
        .rdata_o(cell_rdata[b])
    );

    mqv_ram_1r1w #(
        .Depth(BankCells),
        .Width($bits(ebm_link_t))
    ) u_links (
        .clk_i  (clk_i),
        .we_i   (link_we_i[b]),
        .waddr_i(link_windex_i[b]),
        .wdata_i(link_wdata_i[b]),
        .re_i   (bank_any[b]),
        .raddr_i(bank_rindex[b]),
        .rdata_o(link_rdata[b])
    );
  end

  // ==========================================================================
  // Read data return
  // ==========================================================================

  // One select module per requester, so that synthesis maps each alone
  for (genvar r = 0; r < Requesters; r++) begin : g_link_rdata
    mqv_onehot_mux #(
        .Ways (Banks),
        .Width($bits(ebm_link_t))
    ) u_link_sel (
        .sel_i (gnt_bank_q[r]),
        .data_i(link_rdata),
        .data_o(link_rdata_o[r])
    );
  end

  for (genvar r = 0; r < Readers; r++) begin : g_cell_rdata
    mqv_onehot_mux #(
        .Ways (Banks),
        .Width(PayloadBits)
    ) u_cell_sel (
        .sel_i (gnt_bank_q[r]),
        .data_i(cell_rdata),
        .data_o(cell_rdata_o[r])
    );
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  for (genvar b = 0; b < Banks; b++) begin : g_bank_sva
    a_one_grant :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(bank_gnt[b]));

    a_write_first :
    assert property (@(posedge clk_i) disable iff (!rst_ni) we_i[b] |-> !bank_cell_read[b]);
  end

  for (genvar r = 0; r < Requesters; r++) begin : g_req_sva
    a_grant_requested :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        gnt_o[r] |-> req_valid_i[r] && !req_block_i[r]);
  end
`endif

endmodule
