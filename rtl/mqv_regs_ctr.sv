// ============================================================================
// mqv_regs_ctr.sv : 48-bit event counters with LO/HI read
// ============================================================================

module mqv_regs_ctr
  import mqv_pkg::*;
#(
    parameter mqv_cfg_t Cfg = MqvDefaultCfg,
    localparam int unsigned AddrBits = 12,
    localparam int unsigned DataBits = 32
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         sync_err_i,
    input  mqv_ing_ev_t                  ing_ev_i,
    input  mqv_link_ev_t                 link_ev_i,
    input  mqv_reseq_ev_t                reseq_ev_i,
    input  mqv_ebm_ev_t                  ebm_ev_i,
    input  logic          [AddrBits-1:0] addr_i,
    input  logic                         read_i,
    output logic                         hit_o,
    output logic          [DataBits-1:0] rdata_o
);

  // ==========================================================================
  // Counter table
  // ==========================================================================

  // Groups of counters: SYNC_ERR, ingress channel, link, resequencer source
  // and egress port. Counter k of unit u sits at base + u * stride + 8k and
  // takes the k-th field of the unit's event struct.
  localparam int unsigned NumGroups = 5;
  localparam int unsigned HiBits = CtrBits - DataBits;
  localparam int unsigned WordBits = AddrBits - 2;
  localparam int unsigned CtrStep = 8;
  localparam int unsigned IncBits = EvLostBits;
  localparam int unsigned LoBits = 16;

  localparam int unsigned IngFields = 4;
  localparam int unsigned LinkFields = 8;
  localparam int unsigned ReseqFields = 5;
  localparam int unsigned EbmFields = 3;

  localparam int unsigned GroupBase[NumGroups] = '{'h100, 'h200, 'h400, 'h600, 'h800};
  localparam int unsigned GroupStride[NumGroups] = '{'h000, 'h020, 'h040, 'h040, 'h020};
  localparam int unsigned GroupUnits[NumGroups] = '{
      1,
      Cfg.NumPorts,
      Cfg.NumLinks,
      Cfg.NumCores,
      Cfg.NumPorts
  };
  localparam int unsigned GroupFields[NumGroups] = '{
      1,
      IngFields,
      LinkFields,
      ReseqFields,
      EbmFields
  };

  function automatic int unsigned group_first(int unsigned group);
    int unsigned first = 0;
    for (int unsigned g = 0; g < group; g++) begin
      first += GroupUnits[g] * GroupFields[g];
    end
    return first;
  endfunction

  function automatic int unsigned group_of(int unsigned index);
    int unsigned group = 0;
    for (int unsigned g = 1; g < NumGroups; g++) begin
      if (index >= group_first(g)) begin
        group = g;
      end
    end
    return group;
  endfunction

  function automatic int unsigned ctr_addr(int unsigned index);
    int unsigned group = group_of(index);
    int unsigned local_index = index - group_first(group);
    int unsigned unit = local_index / GroupFields[group];
    int unsigned field = local_index % GroupFields[group];
    return GroupBase[group] + unit * GroupStride[group] + field * CtrStep;
  endfunction

  localparam int unsigned NumCtrs = group_first(NumGroups);
  localparam int unsigned IngFirst = group_first(1);
  localparam int unsigned LinkFirst = group_first(2);
  localparam int unsigned ReseqFirst = group_first(3);
  localparam int unsigned EbmFirst = group_first(4);

  if ($bits(
          mqv_ing_ev_t
      ) != Cfg.NumPorts * IngFields || $bits(
          mqv_link_ev_t
      ) != Cfg.NumLinks * LinkFields || $bits(
          mqv_reseq_ev_t
      ) != Cfg.NumCores * (EvLostBits + 4 * EvCountBits) || $bits(
          mqv_ebm_ev_t
      ) != Cfg.NumPorts * 4) begin : g_table_error
    $error("counter table does not cover the event structs");
  end

  // ==========================================================================
  // Event register
  // ==========================================================================

  // Events are registered on entry, so the counter adds start from flops
  logic          sync_err_q;
  mqv_ing_ev_t   ing_ev_q;
  mqv_link_ev_t  link_ev_q;
  mqv_reseq_ev_t reseq_ev_q;
  mqv_ebm_ev_t   ebm_ev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_err_q <= 1'b0;
      ing_ev_q   <= '0;
      link_ev_q  <= '0;
      reseq_ev_q <= '0;
      ebm_ev_q   <= '0;
    end else begin
      sync_err_q <= sync_err_i;
      ing_ev_q   <= ing_ev_i;
      link_ev_q  <= link_ev_i;
      reseq_ev_q <= reseq_ev_i;
      ebm_ev_q   <= ebm_ev_i;
    end
  end

  // ==========================================================================
  // Increments in table order
  // ==========================================================================

  logic [NumCtrs-1:0][IncBits-1:0] inc;

  always_comb begin
    inc    = '0;
    inc[0] = IncBits'(sync_err_q);

    for (int unsigned u = 0; u < Cfg.NumPorts; u++) begin
      inc[IngFirst+u*IngFields+0] = IncBits'(ing_ev_q.pkt_in[u]);
      inc[IngFirst+u*IngFields+1] = IncBits'(ing_ev_q.drop_admit[u]);
      inc[IngFirst+u*IngFields+2] = IncBits'(ing_ev_q.drop_tkeep[u]);
      inc[IngFirst+u*IngFields+3] = IncBits'(ing_ev_q.drop_oversize[u]);
    end

    for (int unsigned u = 0; u < Cfg.NumLinks; u++) begin
      inc[LinkFirst+u*LinkFields+0] = IncBits'(link_ev_q.cells_tx[u]);
      inc[LinkFirst+u*LinkFields+1] = IncBits'(link_ev_q.idle_tx[u]);
      inc[LinkFirst+u*LinkFields+2] = IncBits'(link_ev_q.cells_rx[u]);
      inc[LinkFirst+u*LinkFields+3] = IncBits'(link_ev_q.idle_rx[u]);
      inc[LinkFirst+u*LinkFields+4] = IncBits'(link_ev_q.crc_err[u]);
      inc[LinkFirst+u*LinkFields+5] = IncBits'(link_ev_q.misroute[u]);
      inc[LinkFirst+u*LinkFields+6] = IncBits'(link_ev_q.down[u]);
      inc[LinkFirst+u*LinkFields+7] = IncBits'(link_ev_q.stage_drop[u]);
    end

    for (int unsigned u = 0; u < Cfg.NumCores; u++) begin
      inc[ReseqFirst+u*ReseqFields+0] = IncBits'(reseq_ev_q.lost[u]);
      inc[ReseqFirst+u*ReseqFields+1] = IncBits'(reseq_ev_q.late[u]);
      inc[ReseqFirst+u*ReseqFields+2] = IncBits'(reseq_ev_q.dup[u]);
      inc[ReseqFirst+u*ReseqFields+3] = IncBits'(reseq_ev_q.out_of_window[u]);
      inc[ReseqFirst+u*ReseqFields+4] = IncBits'(reseq_ev_q.no_buffer[u]);
    end

    for (int unsigned u = 0; u < Cfg.NumPorts; u++) begin
      inc[EbmFirst+u*EbmFields+0] = IncBits'(ebm_ev_q.pkt_out[u]);
      inc[EbmFirst+u*EbmFields+1] = IncBits'(ebm_ev_q.drop_gap[u]);
      inc[EbmFirst+u*EbmFields+2] = IncBits'(ebm_ev_q.drop_timeout[u]);
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  logic [ NumCtrs-1:0]               events;
  logic [WordBits-1:0]               word;
  logic [ NumCtrs-1:0]               lo_hit;
  logic [ NumCtrs-1:0]               hi_hit;
  logic [ NumCtrs-1:0][DataBits-1:0] lo_data;
  logic [ NumCtrs-1:0][  HiBits-1:0] hi_data;

  assign word = addr_i[AddrBits-1:2];

  for (genvar i = 0; i < NumCtrs; i++) begin : g_ctr
    localparam int unsigned Addr = ctr_addr(i);

    logic [CtrBits-1:0] count_q;
    logic [   LoBits:0] lo_sum;
    logic               carry;

    // The upper 32 bits take the low part's carry as a select between their
    // value and its increment, so no 48-bit carry chain forms in one cycle.
    assign events[i] = inc[i] != '0;
    assign lo_sum    = {1'b0, count_q[LoBits-1:0]} + (LoBits + 1)'(inc[i]);
    assign carry     = lo_sum[LoBits];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
      end else if (events[i]) begin
        count_q[LoBits-1:0] <= lo_sum[LoBits-1:0];
        if (carry) begin
          count_q[CtrBits-1:LoBits] <= count_q[CtrBits-1:LoBits] + (CtrBits - LoBits)'(1);
        end
      end
    end

    assign lo_hit[i]  = (addr_i[1:0] == 2'b00) && (word == WordBits'(Addr / 4));
    assign hi_hit[i]  = (addr_i[1:0] == 2'b00) && (word == WordBits'(Addr / 4 + 1));
    assign lo_data[i] = count_q[DataBits-1:0];
    assign hi_data[i] = count_q[CtrBits-1:DataBits];
  end

  // ==========================================================================
  // Read and HI capture
  // ==========================================================================

  logic                captured_valid_q;
  logic [WordBits-1:0] captured_word_q;
  logic [  HiBits-1:0] captured_q;
  logic [DataBits-1:0] lo_read;
  logic [  HiBits-1:0] lo_read_hi;
  logic [  HiBits-1:0] hi_read;
  logic                captured_match;

  always_comb begin
    lo_read    = '0;
    lo_read_hi = '0;
    hi_read    = '0;
    for (int i = 0; i < NumCtrs; i++) begin
      lo_read |= lo_hit[i] ? lo_data[i] : '0;
      lo_read_hi |= lo_hit[i] ? hi_data[i] : '0;
      hi_read |= hi_hit[i] ? hi_data[i] : '0;
    end
  end

  // The HI word of the counter last read through LO comes from the capture
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      captured_valid_q <= 1'b0;
      captured_word_q  <= '0;
      captured_q       <= '0;
    end else if (read_i && |lo_hit) begin
      captured_valid_q <= 1'b1;
      captured_word_q  <= word + WordBits'(1);
      captured_q       <= lo_read_hi;
    end
  end

  assign captured_match = captured_valid_q && (captured_word_q == word);
  assign hit_o = |{lo_hit, hi_hit};

  always_comb begin
    rdata_o = '0;
    if (|lo_hit) begin
      rdata_o = lo_read;
    end else if (|hi_hit) begin
      rdata_o = DataBits'(captured_match ? captured_q : hi_read);
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_decode_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({lo_hit, hi_hit}));
`endif

endmodule
