// ============================================================================
// mqv_crc32_step.sv : CRC-32 update over a data word
// ============================================================================

// The register is the reflected CRC-32 of zlib (polynomial 0xEDB88320), data
// bit 0 first. ZeroBits further zero bits are folded into the same matrix, so
// a leading field can be advanced past the rest of the message in one step.
module mqv_crc32_step #(
    parameter int unsigned DataBits = 480,
    parameter int unsigned ZeroBits = 0
) (
    input  logic [        31:0] crc_i,
    input  logic [DataBits-1:0] data_i,
    output logic [        31:0] crc_o
);

  localparam logic [31:0] Poly = 32'hEDB88320;

  typedef logic [31:0][DataBits-1:0] mask_t;

  // ==========================================================================
  // Matrix, computed at elaboration
  // ==========================================================================

  function automatic logic [31:0] advance(logic [31:0] state);
    return state[0] ? ((state >> 1) ^ Poly) : (state >> 1);
  endfunction

  // Row r of the matrix selects the data bits that flip result bit r. A state
  // bit i acts exactly as data bit i, so the state reuses the first 32 columns.
  function automatic mask_t build_masks();
    mask_t        masks;
    logic  [31:0] column;
    column = Poly;
    for (int k = 0; k < int'(ZeroBits); k++) begin
      column = advance(column);
    end
    for (int j = DataBits - 1; j >= 0; j--) begin
      for (int unsigned r = 0; r < 32; r++) begin
        masks[r][j] = column[r];
      end
      column = advance(column);
    end
    return masks;
  endfunction

  localparam mask_t Masks = build_masks();

  // ==========================================================================
  // XOR trees
  // ==========================================================================

  always_comb begin
    for (int unsigned r = 0; r < 32; r++) begin
      crc_o[r] = ^(data_i & Masks[r]) ^ ^(crc_i & Masks[r][31:0]);
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (DataBits >= 32)
    else $fatal(1, "mqv_crc32_step needs DataBits of at least 32");
  end
`endif

endmodule
