// ============================================================================
// mqv_arb_ctr.sv : discharge counters with their own HI capture
// ============================================================================

module mqv_arb_ctr
  import mqv_pkg::*;
#(
    parameter mqv_cfg_t Cfg = MqvDefaultCfg,
    localparam int unsigned AddrBits = 12,
    localparam int unsigned DataBits = 32
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  mqv_dis_ev_t                ev_i,
    input  logic        [AddrBits-1:0] addr_i,
    input  logic                       read_i,
    output logic                       hit_o,
    output logic        [DataBits-1:0] rdata_o
);

  // ==========================================================================
  // Counter map
  // ==========================================================================

  // DIS_SLOTS, DIS_LATE and ARB_ORDERS, then LNK_IDLE_FILL of each link
  localparam int unsigned NumFixed = 3;
  localparam int unsigned NumCtrs = NumFixed + Cfg.NumLinks;
  localparam int unsigned HiBits = CtrBits - DataBits;
  localparam int unsigned WordBits = AddrBits - 2;
  localparam int unsigned CtrStep = 8;
  localparam int unsigned FixedBase = 'h120;
  localparam int unsigned FillBase = 'h140;

  function automatic int unsigned ctr_addr(int unsigned index);
    if (index < NumFixed) begin
      return FixedBase + index * CtrStep;
    end
    return FillBase + (index - NumFixed) * CtrStep;
  endfunction

  // ==========================================================================
  // Counters
  // ==========================================================================

  logic [ NumCtrs-1:0]               events;
  logic [WordBits-1:0]               word;
  logic [ NumCtrs-1:0]               lo_hit;
  logic [ NumCtrs-1:0]               hi_hit;
  logic [ NumCtrs-1:0][DataBits-1:0] lo_data;
  logic [ NumCtrs-1:0][  HiBits-1:0] hi_data;

  assign events = {ev_i.idle_fill, ev_i.arb_order, ev_i.dis_late, ev_i.dis_slot};
  assign word   = addr_i[AddrBits-1:2];

  for (genvar i = 0; i < NumCtrs; i++) begin : g_ctr
    localparam int unsigned Addr = ctr_addr(i);

    logic [CtrBits-1:0] count_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
      end else if (events[i]) begin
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
  initial begin
    assert ($bits(mqv_dis_ev_t) == NumCtrs)
    else $fatal(1, "counter map does not cover the discharge events");
  end

  a_decode_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({lo_hit, hi_hit}));
`endif

endmodule
