// ============================================================================
// mqv_ebm_free.sv : free cell list of one egress bank
// ============================================================================

module mqv_ebm_free #(
    parameter mqv_pkg::mqv_cfg_t Cfg = mqv_pkg::MqvDefaultCfg,
    localparam int unsigned BankCells = Cfg.EbufCells / Cfg.EbufBanks,
    localparam int unsigned IndexBits = $clog2(BankCells),
    localparam int unsigned CountBits = IndexBits + 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Returned cells
    input  logic                 push_i,
    input  logic [IndexBits-1:0] push_index_i,
    // Next free cell
    output logic                 head_valid_o,
    output logic [IndexBits-1:0] head_index_o,
    input  logic                 pop_i,
    // Cells free in the bank
    output logic [CountBits-1:0] free_count_o
);

  localparam int unsigned Prefetch = 2;

  // ==========================================================================
  // State
  // ==========================================================================

  // Indices never handed out since reset come from a counter, so the list
  // needs no initialisation pass. Returned cells queue in a RAM FIFO.
  // A pop of the counter is added a cycle late, so that the allocator's late
  // pop does not run through the carry chain. The head is the sum (fresh).
  logic [CountBits-1:0]                fresh_q;
  logic                                fresh_pending_q;
  logic [CountBits-1:0]                fresh;
  logic [IndexBits-1:0]                wr_ptr_q;
  logic [IndexBits-1:0]                rd_ptr_q;
  logic [CountBits-1:0]                fifo_count_q;
  logic [          1:0]                pf_count_q;
  logic [ Prefetch-1:0][IndexBits-1:0] pf_index_q;
  logic                                read_pending_q;
  logic [IndexBits-1:0]                ram_rdata;

  logic                                fresh_left;
  logic                                use_fresh;
  logic                                read_issue;
  logic [          1:0]                list_count;
  logic [ Prefetch-1:0][IndexBits-1:0] list_index;
  logic                                pop_list;

  assign fresh      = fresh_q + CountBits'(fresh_pending_q);
  assign fresh_left = (fresh < CountBits'(BankCells));
  assign use_fresh  = (pf_count_q == 2'd0) && !read_pending_q;

  // ==========================================================================
  // Head selection
  // ==========================================================================

  always_comb begin
    list_index = pf_index_q;
    list_count = pf_count_q;
    if (read_pending_q) begin
      list_index[pf_count_q[0]] = ram_rdata;
      list_count                = pf_count_q + 2'd1;
    end
  end

  assign head_valid_o = use_fresh ? fresh_left : 1'b1;
  assign head_index_o = use_fresh ? fresh[IndexBits-1:0] : list_index[0];
  assign pop_list     = pop_i && !use_fresh;

  // ==========================================================================
  // FIFO reads into the prefetch pair
  // ==========================================================================

  assign read_issue   = (fifo_count_q != '0) && ({1'b0, pf_count_q} + 3'(read_pending_q) <= 3'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q         <= '0;
      fresh_pending_q <= 1'b0;
      wr_ptr_q        <= '0;
      rd_ptr_q        <= '0;
      fifo_count_q    <= '0;
      pf_count_q      <= '0;
      read_pending_q  <= 1'b0;
    end else begin
      fresh_q         <= fresh;
      fresh_pending_q <= pop_i && use_fresh;
      if (push_i) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (read_issue) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      fifo_count_q   <= fifo_count_q + CountBits'(push_i) - CountBits'(read_issue);
      pf_count_q     <= list_count - 2'(pop_list);
      read_pending_q <= read_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop_list) begin
      pf_index_q[0] <= list_index[1];
    end else begin
      pf_index_q <= list_index;
    end
  end

  mqv_ram_1r1w #(
      .Depth(BankCells),
      .Width(IndexBits)
  ) u_fifo (
      .clk_i  (clk_i),
      .we_i   (push_i),
      .waddr_i(wr_ptr_q),
      .wdata_i(push_index_i),
      .re_i   (read_issue),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_rdata)
  );

  assign free_count_o = CountBits'(BankCells) - fresh_q + fifo_count_q
                      + CountBits'(pf_count_q) + CountBits'(read_pending_q)
                      - CountBits'(fresh_pending_q);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_pop_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_valid_o);

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_i |-> free_count_o < CountBits'(BankCells));

  a_prefetch_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      {1'b0, pf_count_q} + 3'(read_pending_q) <= 3'd2);

  a_fifo_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_count_q <= CountBits'(BankCells));
`endif

endmodule
