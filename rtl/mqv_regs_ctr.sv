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
  // and egress port. Counter k of unit u sits at base + u * stride + 8k, and
  // its event is bit u of the k-th field of the unit's event struct.
  localparam int unsigned NumGroups = 5;
  localparam int unsigned HiBits = CtrBits - DataBits;
  localparam int unsigned WordBits = AddrBits - 2;
  localparam int unsigned CtrStep = 8;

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
      $bits(mqv_ing_ev_t) / Cfg.NumPorts,
      $bits(mqv_link_ev_t) / Cfg.NumLinks,
      $bits(mqv_reseq_ev_t) / Cfg.NumCores,
      $bits(mqv_ebm_ev_t) / Cfg.NumPorts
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

  // Struct fields are packed from the most significant end
  function automatic int unsigned ctr_event(int unsigned index);
    int unsigned group = group_of(index);
    int unsigned local_index = index - group_first(group);
    int unsigned unit = local_index / GroupFields[group];
    int unsigned field = local_index % GroupFields[group];
    return group_first(group) + (GroupFields[group] - 1 - field) * GroupUnits[group] + unit;
  endfunction

  localparam int unsigned NumCtrs = group_first(NumGroups);

  if (NumCtrs != 1 + $bits(
          mqv_ing_ev_t
      ) + $bits(
          mqv_link_ev_t
      ) + $bits(
          mqv_reseq_ev_t
      ) + $bits(
          mqv_ebm_ev_t
      )) begin : g_table_error
    $error("counter table does not cover the event structs");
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

  assign events = {ebm_ev_i, reseq_ev_i, link_ev_i, ing_ev_i, sync_err_i};
  assign word   = addr_i[AddrBits-1:2];

  for (genvar i = 0; i < NumCtrs; i++) begin : g_ctr
    localparam int unsigned Addr = ctr_addr(i);
    localparam int unsigned EventBit = ctr_event(i);

    logic [CtrBits-1:0] count_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
      end else if (events[EventBit]) begin
        count_q <= count_q + CtrBits'(1);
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
