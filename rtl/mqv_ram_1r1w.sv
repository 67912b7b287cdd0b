// ============================================================================
// mqv_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================

module mqv_ram_1r1w #(
    parameter int unsigned Depth = 1024,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrBits = $clog2(Depth)
) (
    input  logic                clk_i,
    input  logic                we_i,
    input  logic [AddrBits-1:0] waddr_i,
    input  logic [   Width-1:0] wdata_i,
    input  logic                re_i,
    input  logic [AddrBits-1:0] raddr_i,
    output logic [   Width-1:0] rdata_o
);

  // A read of the address written in the same cycle returns the old data,
  // which is what a register file macro gives.
  logic [Width-1:0] mem[Depth];

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem[waddr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_o <= mem[raddr_i];
    end
  end

endmodule
