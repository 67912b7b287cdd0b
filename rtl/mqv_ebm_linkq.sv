// ============================================================================
// mqv_ebm_linkq.sv : per-bank link write queues with read blocking
// ============================================================================

module mqv_ebm_linkq
  import mqv_pkg::*;
  import mqv_ebm_pkg::*;
#(
    parameter mqv_cfg_t Cfg = MqvDefaultCfg,
    parameter int unsigned Pushes = 4,
    parameter int unsigned Queries = 10,
    parameter int unsigned Depth = 32,
    parameter int unsigned Threshold = 16,
    localparam int unsigned Banks = Cfg.EbufBanks,
    localparam int unsigned BankCells = Cfg.EbufCells / Cfg.EbufBanks,
    localparam int unsigned IndexBits = $clog2(BankCells),
    localparam int unsigned BankBits = $clog2(Banks)
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // Link writes, any bank
    input  logic         [ Pushes-1:0]                push_valid_i,
    input  ebm_link_wr_t [ Pushes-1:0]                push_i,
    // Link RAM write ports
    output logic         [  Banks-1:0]                link_we_o,
    output logic         [  Banks-1:0][IndexBits-1:0] link_windex_o,
    output ebm_link_t    [  Banks-1:0]                link_wdata_o,
    // A read of a link still queued must wait
    input  ebm_addr_t    [Queries-1:0]                query_addr_i,
    output logic         [Queries-1:0]                block_o,
    // Some queue is past its threshold
    output logic                                      busy_o
);

  localparam int unsigned PtrBits = $clog2(Depth);
  localparam int unsigned CountBits = PtrBits + 1;

  function automatic logic [BankBits-1:0] bank_of(ebm_addr_t addr);
    return BankBits'(addr >> IndexBits);
  endfunction

  // ==========================================================================
  // Queues
  // ==========================================================================

  logic      [ Banks-1:0][    Depth-1:0]                entry_valid_q;
  logic      [ Banks-1:0][    Depth-1:0][IndexBits-1:0] entry_index_q;
  ebm_link_t [ Banks-1:0][    Depth-1:0]                entry_data_q;
  logic      [ Banks-1:0][  PtrBits-1:0]                wr_ptr_q;
  logic      [ Banks-1:0][  PtrBits-1:0]                rd_ptr_q;
  logic      [ Banks-1:0][CountBits-1:0]                count_q;

  logic      [ Banks-1:0][CountBits-1:0]                push_count;
  logic      [Pushes-1:0][  PtrBits-1:0]                push_slot;
  logic      [ Banks-1:0]                               pop;

  // Slot of each push, after the earlier pushes of this cycle to its bank
  always_comb begin
    push_count = '0;
    push_slot  = '0;
    for (int unsigned i = 0; i < Pushes; i++) begin
      if (push_valid_i[i]) begin
        push_slot[i] = wr_ptr_q[bank_of(push_i[i].addr)] +
            PtrBits'(push_count[bank_of(push_i[i].addr)]);
        push_count[bank_of(push_i[i].addr)] = push_count[bank_of(push_i[i].addr)] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      pop[b]           = (count_q[b] != '0);
      link_we_o[b]     = pop[b];
      link_windex_o[b] = entry_index_q[b][rd_ptr_q[b]];
      link_wdata_o[b]  = entry_data_q[b][rd_ptr_q[b]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
      wr_ptr_q      <= '0;
      rd_ptr_q      <= '0;
      count_q       <= '0;
    end else begin
      for (int unsigned b = 0; b < Banks; b++) begin
        if (pop[b]) begin
          entry_valid_q[b][rd_ptr_q[b]] <= 1'b0;
          rd_ptr_q[b] <= rd_ptr_q[b] + 1'b1;
        end
        wr_ptr_q[b] <= wr_ptr_q[b] + PtrBits'(push_count[b]);
        count_q[b]  <= count_q[b] + push_count[b] - CountBits'(pop[b]);
      end
      for (int unsigned i = 0; i < Pushes; i++) begin
        if (push_valid_i[i]) begin
          entry_valid_q[bank_of(push_i[i].addr)][push_slot[i]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Pushes; i++) begin
      if (push_valid_i[i]) begin
        entry_index_q[bank_of(push_i[i].addr)][push_slot[i]] <= push_i[i].addr[IndexBits-1:0];
        entry_data_q[bank_of(push_i[i].addr)][push_slot[i]]  <= push_i[i].data;
      end
    end
  end

  // ==========================================================================
  // Read blocking
  // ==========================================================================

  // The entry being written this cycle still blocks, because the link RAM
  // returns old data for a read of the address written in the same cycle
  always_comb begin
    block_o = '0;
    for (int unsigned r = 0; r < Queries; r++) begin
      for (int unsigned e = 0; e < Depth; e++) begin
        if (entry_valid_q[bank_of(
                query_addr_i[r]
            )][e] && entry_index_q[bank_of(
                query_addr_i[r]
            )][e] == query_addr_i[r][IndexBits-1:0]) begin
          block_o[r] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    busy_o = 1'b0;
    for (int unsigned b = 0; b < Banks; b++) begin
      if (count_q[b] > CountBits'(Threshold)) begin
        busy_o = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  for (genvar b = 0; b < Banks; b++) begin : g_bank_sva
    a_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        count_q[b] + push_count[b] - CountBits'(pop[b]) <= CountBits'(Depth));
  end
`endif

endmodule
