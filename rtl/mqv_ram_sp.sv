// ============================================================================
// mqv_ram_sp.sv : single-port RAM wrapper
// ============================================================================

module mqv_ram_sp #(
    parameter int unsigned Depth = 1024,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrBits = $clog2(Depth)
) (
    input  logic                clk_i,
    input  logic                en_i,
    input  logic                pd_i,
    input  logic                we_i,
    input  logic [AddrBits-1:0] addr_i,
    input  logic [   Width-1:0] wdata_i,
    output logic [   Width-1:0] rdata_o
);

`ifdef MQV_FAKERAM
  // ==========================================================================
  // ASAP7 fakeram tiling, 256 words of 256 bits per macro
  // ==========================================================================

  localparam int unsigned MacroDepth = 256;
  localparam int unsigned MacroWidth = 256;
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned RowBits = (Rows > 1) ? $clog2(Rows) : 1;

  logic [           Rows-1:0][Cols*MacroWidth-1:0] row_rdata;
  logic [        RowBits-1:0]                      row_sel_q;
  logic [Cols*MacroWidth-1:0]                      wdata_wide;

  assign wdata_wide = (Cols * MacroWidth)'(wdata_i);

  // The fakeram macros have no power-down pin. Power-down only holds them
  // disabled here, and the power switch belongs to the floorplan.
  //
  // Each row gates its own write enable. The write valid then drives one
  // gate per row instead of every macro pin, which the unit's synthesis
  // does not buffer across the wrapper's ports.
  for (genvar r = 0; r < Rows; r++) begin : g_row
    logic row_en;
    logic row_we;
    if (Rows > 1) begin : g_sel
      assign row_en = en_i && !pd_i && (addr_i[AddrBits-1:8] == RowBits'(r));
    end else begin : g_one
      assign row_en = en_i && !pd_i;
    end
    assign row_we = row_en && we_i;
    for (genvar c = 0; c < Cols; c++) begin : g_col
      fakeram7_256x256 u_macro (
          .clk    (clk_i),
          .ce_in  (row_en),
          .we_in  (row_we),
          .addr_in(addr_i[7:0]),
          .wd_in  (wdata_wide[c*MacroWidth+:MacroWidth]),
          .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
      );
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i && !we_i) begin
      row_sel_q <= (Rows > 1) ? RowBits'(addr_i >> 8) : '0;
    end
  end

  assign rdata_o = row_rdata[row_sel_q][Width-1:0];

`else
  // ==========================================================================
  // Behavioural model
  // ==========================================================================

  logic [Width-1:0] mem     [Depth];
  logic [Depth-1:0] written;

  // Power-down loses the contents, and a word not written since reads as X.
  // The clear is asynchronous because a gated clock is stopped in power-down.
  always_ff @(posedge clk_i or posedge pd_i) begin
    if (pd_i) begin
      written <= '0;
    end else if (en_i && we_i) begin
      written[addr_i] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i && !pd_i) begin
      if (we_i) begin
        mem[addr_i] <= wdata_i;
      end else begin
        rdata_o <= written[addr_i] ? mem[addr_i] : 'x;
      end
    end
  end

`endif

endmodule
