// ============================================================================
// mqv_regs_ctr.sv : bank of 48-bit counters with LO/HI read
// ============================================================================

module mqv_regs_ctr
  import mqv_pkg::*;
#(
    localparam int unsigned AddrBits = 12,
    localparam int unsigned DataBits = 32,
    parameter int unsigned NumCtrs = 1,
    parameter int unsigned IncBits = 1,
    // LO word address of each counter; HI follows at + 4
    parameter logic [NumCtrs-1:0][AddrBits-1:0] CtrAddr = '0
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic [ NumCtrs-1:0][IncBits-1:0] inc_i,
    input  logic [AddrBits-1:0]              addr_i,
    input  logic                             read_i,
    output logic                             hit_o,
    output logic [DataBits-1:0]              rdata_o
);

  localparam int unsigned HiBits = CtrBits - DataBits;
  localparam int unsigned WordBits = AddrBits - 2;
  localparam int unsigned LoBits = 16;

  // ==========================================================================
  // Event register
  // ==========================================================================

  // Events are registered on entry, so the counter adds start from flops
  logic [NumCtrs-1:0][IncBits-1:0] inc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_q <= '0;
    end else begin
      inc_q <= inc_i;
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  logic                              aligned;
  logic [WordBits-1:0]               word;
  logic [ NumCtrs-1:0]               lo_hit;
  logic [ NumCtrs-1:0]               hi_hit;
  logic [ NumCtrs-1:0][DataBits-1:0] lo_data;
  logic [ NumCtrs-1:0][  HiBits-1:0] hi_data;

  assign aligned = (addr_i[1:0] == 2'b00);
  assign word    = addr_i[AddrBits-1:2];

  for (genvar i = 0; i < NumCtrs; i++) begin : g_ctr
    logic [CtrBits-1:0] count_q;
    logic [   LoBits:0] lo_sum;
    logic               carry;

    // The upper 32 bits take the low part's carry as a select between their
    // value and its increment, so no 48-bit carry chain forms in one cycle.
    assign lo_sum = {1'b0, count_q[LoBits-1:0]} + (LoBits + 1)'(inc_q[i]);
    assign carry  = lo_sum[LoBits];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
      end else if (inc_q[i] != '0) begin
        count_q[LoBits-1:0] <= lo_sum[LoBits-1:0];
        if (carry) begin
          count_q[CtrBits-1:LoBits] <= count_q[CtrBits-1:LoBits] + (CtrBits - LoBits)'(1);
        end
      end
    end

    assign lo_hit[i]  = aligned && (word == CtrAddr[i][AddrBits-1:2]);
    assign hi_hit[i]  = aligned && (word == CtrAddr[i][AddrBits-1:2] + WordBits'(1));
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
  // Each counter takes two words on an 8-byte boundary of its own
  function automatic int unsigned map_faults();
    int unsigned faults = 0;
    for (int unsigned i = 0; i < NumCtrs; i++) begin
      if (CtrAddr[i][2:0] != '0) begin
        faults++;
      end
      for (int unsigned j = i + 1; j < NumCtrs; j++) begin
        if (CtrAddr[i][AddrBits-1:3] == CtrAddr[j][AddrBits-1:3]) begin
          faults++;
        end
      end
    end
    return faults;
  endfunction

  if (map_faults() != 0) begin : g_map_error
    $error("counter addresses overlap or are not 8-byte aligned");
  end

  a_decode_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({lo_hit, hi_hit}));
`endif

endmodule
