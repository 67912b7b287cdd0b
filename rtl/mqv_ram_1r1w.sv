// ============================================================================
// mqv_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================

module mqv_ram_1r1w #(
    parameter int unsigned Depth = 1024,
    parameter int unsigned Width = 32,
    // Set where a shallow array is one column of a table that is over the
    // flop limit as a whole
    /* verilator lint_off UNUSEDPARAM */  // read by the macro tiling only
    parameter bit ForceMacro = 1'b0,
    /* verilator lint_on UNUSEDPARAM */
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

`ifdef MQV_FAKERAM
  // ==========================================================================
  // ASAP7 fakeregfile tiling, 128 words of 64 bits per macro
  // ==========================================================================

  // Arrays of up to 4,096 bits, and shallow queues of any width, stay in
  // flops. A macro is at least 128 words deep, so a shallow queue would waste
  // nearly all of it.
  localparam int unsigned MacroDepth = 128;
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned MacroAddrBits = $clog2(MacroDepth);
  localparam int unsigned FlopBitsMax = 4096;
  localparam bit UseMacro = ForceMacro || ((Depth >= MacroDepth) && (Depth * Width > FlopBitsMax));

  if (UseMacro) begin : g_macro
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowBits = (Rows > 1) ? $clog2(Rows) : 1;

    logic [           Rows-1:0][Cols*MacroWidth-1:0] row_rdata;
    logic [        RowBits-1:0]                      row_sel_q;
    logic [Cols*MacroWidth-1:0]                      wdata_wide;
    logic [  MacroAddrBits-1:0]                      macro_waddr;
    logic [  MacroAddrBits-1:0]                      macro_raddr;

    // A shallow array takes the low words of the macro
    assign wdata_wide  = (Cols * MacroWidth)'(wdata_i);
    assign macro_waddr = MacroAddrBits'(waddr_i);
    assign macro_raddr = MacroAddrBits'(raddr_i);

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_we;
      logic row_re;
      if (Rows > 1) begin : g_sel
        assign row_we = we_i && (waddr_i[AddrBits-1:MacroAddrBits] == RowBits'(r));
        assign row_re = re_i && (raddr_i[AddrBits-1:MacroAddrBits] == RowBits'(r));
      end else begin : g_one
        assign row_we = we_i;
        assign row_re = re_i;
      end
      for (genvar c = 0; c < Cols; c++) begin : g_col
        fakeregfile_128x64 u_macro (
            .wclk     (clk_i),
            .wen_in   (row_we),
            .waddr_in (macro_waddr),
            .wdata_in (wdata_wide[c*MacroWidth+:MacroWidth]),
            .wmask_in ({MacroWidth{1'b1}}),
            .rclk     (clk_i),
            .ren_in   (row_re),
            .raddr_in (macro_raddr),
            .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        row_sel_q <= (Rows > 1) ? RowBits'(raddr_i >> MacroAddrBits) : '0;
      end
    end

    assign rdata_o = row_rdata[row_sel_q][Width-1:0];

  end else begin : g_flops
    // Packed, so that synthesis builds flops rather than inferring a memory
    logic [Depth-1:0][Width-1:0] mem_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_o <= mem_q[raddr_i];
      end
    end
  end

`else
  // ==========================================================================
  // Behavioural model
  // ==========================================================================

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
`endif

endmodule
