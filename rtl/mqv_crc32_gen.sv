// ============================================================================
// mqv_crc32_gen.sv : streaming CRC-32 of one cell
// ============================================================================

// The header and the payload are summed separately, because the CRC is linear.
// The header term is advanced past the 1920 payload bits in one matrix, and
// the payload term starts from zero and takes one 480-bit chunk per cycle.
// The payload must hold from start_i until done_o rises, four cycles later.
module mqv_crc32_gen
  import mqv_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            start_i,
    input  mqv_hdr_t        hdr_i,
    input  payload_t        payload_i,
    output logic            done_o,
    output logic     [31:0] crc_o
);

  localparam int unsigned HdrBits = HdrBytes * 8;
  localparam int unsigned ChunkBits = 480;
  localparam int unsigned NumChunks = PayloadBits / ChunkBits;
  localparam int unsigned ChunkIdxW = $clog2(NumChunks);

  localparam logic [31:0] CrcInit = 32'hFFFFFFFF;

  typedef logic [ChunkBits-1:0] chunk_t;
  typedef logic [ChunkIdxW-1:0] chunk_idx_t;
  typedef chunk_t [NumChunks-1:0] chunks_t;

  chunks_t           chunks;
  chunk_idx_t        chunk_q;
  logic              busy_q;
  logic              done_q;
  logic       [31:0] hdr_crc_q;
  logic       [31:0] pay_crc_q;
  logic       [31:0] hdr_crc;
  logic       [31:0] step_crc_in;
  chunk_t            step_data;
  logic       [31:0] step_crc_out;

  assign chunks = chunks_t'(payload_i);

  // ==========================================================================
  // Header term
  // ==========================================================================

  mqv_crc32_step #(
      .DataBits(HdrBits),
      .ZeroBits(PayloadBits)
  ) u_hdr_step (
      .crc_i (CrcInit),
      .data_i(hdr_i),
      .crc_o (hdr_crc)
  );

  // ==========================================================================
  // Payload term, one chunk per cycle
  // ==========================================================================

  assign step_crc_in = start_i ? '0 : pay_crc_q;
  assign step_data   = start_i ? chunks[0] : chunks[chunk_q];

  mqv_crc32_step #(
      .DataBits(ChunkBits),
      .ZeroBits(0)
  ) u_pay_step (
      .crc_i (step_crc_in),
      .data_i(step_data),
      .crc_o (step_crc_out)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_q   <= '0;
      busy_q    <= 1'b0;
      done_q    <= 1'b0;
      hdr_crc_q <= '0;
      pay_crc_q <= '0;
    end else if (start_i) begin
      chunk_q   <= chunk_idx_t'(1);
      busy_q    <= 1'b1;
      done_q    <= 1'b0;
      hdr_crc_q <= hdr_crc;
      pay_crc_q <= step_crc_out;
    end else if (busy_q) begin
      chunk_q   <= chunk_q + chunk_idx_t'(1);
      pay_crc_q <= step_crc_out;
      if (chunk_q == chunk_idx_t'(NumChunks - 1)) begin
        busy_q <= 1'b0;
        done_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Result
  // ==========================================================================

  assign done_o = done_q;
  assign crc_o  = ~(hdr_crc_q ^ pay_crc_q);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (NumChunks * ChunkBits == PayloadBits && NumChunks == 2 ** ChunkIdxW)
    else $fatal(1, "payload must split into a power of two of 480-bit chunks");
  end

  // verilog_format: off
  a_inputs_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_q && !start_i |-> $stable(payload_i));
  // verilog_format: on

  a_done_not_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(done_q && busy_q));
`endif

endmodule
