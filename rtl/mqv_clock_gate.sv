// ============================================================================
// mqv_clock_gate.sv : latch-based clock gate
// ============================================================================

module mqv_clock_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

`ifdef MQV_ASAP7_ICG
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_en_i),
      .GCLK(clk_o)
  );
`else
  logic en_latch;

  // Transparent while the clock is low, the usual glitch-free gate
  always_latch begin
    if (!clk_i) begin
      en_latch = en_i || test_en_i;
    end
  end

  assign clk_o = clk_i && en_latch;
`endif

endmodule
