// ============================================================================
// mqv_reseq_out.sv : two-lane release queue toward reassembly
// ============================================================================

module mqv_reseq_out
  import mqv_pkg::*;
#(
    parameter int unsigned Depth = 8,
    parameter int unsigned NumSrc = 8,
    localparam int unsigned PtrBits = $clog2(Depth),
    localparam int unsigned CountBits = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // lane 1 is pushed only with lane 0
    input logic          [1:0] push_i,
    input mqv_rel_cell_t [1:0] push_cell_i,

    output logic          [1:0] rel_valid_o,
    output mqv_rel_cell_t [1:0] rel_o,
    input  logic                rel_ready_i,

    output logic [CountBits-1:0] count_o,
    // Sources with an entry that stays after this cycle's pops, notices not
    // counted
    output logic [   NumSrc-1:0] held_src_o
);

  mqv_rel_cell_t                 mem_q    [Depth];
  logic          [  PtrBits-1:0] rd_ptr_q;
  logic          [  PtrBits-1:0] wr_ptr_q;
  logic          [CountBits-1:0] count_q;
  logic          [          1:0] pop_num;
  logic          [          1:0] push_num;
  logic          [  PtrBits-1:0] rd_next;
  logic          [  PtrBits-1:0] wr_next;

  assign rd_next = PtrBits'((int'(rd_ptr_q) + 1) % Depth);
  assign wr_next = PtrBits'((int'(wr_ptr_q) + 1) % Depth);

  assign rel_valid_o[0] = count_q >= CountBits'(1);
  assign rel_valid_o[1] = count_q >= CountBits'(2);
  assign rel_o[0] = mem_q[rd_ptr_q];
  assign rel_o[1] = mem_q[rd_next];

  assign pop_num = rel_ready_i ? 2'(rel_valid_o[0]) + 2'(rel_valid_o[1]) : 2'd0;
  assign push_num = 2'(push_i[0]) + 2'(push_i[1]);
  assign count_o = count_q;

  always_comb begin
    held_src_o = '0;
    for (int i = 0; i < Depth; i++) begin
      automatic logic [PtrBits-1:0] slot = PtrBits'((int'(rd_ptr_q) + i) % Depth);
      for (int s = 0; s < NumSrc; s++) begin
        if (i < int'(count_q) && i >= int'(pop_num) && !mem_q[slot].notice &&
            mem_q[slot].flow.src == core_id_t'(s)) begin
          held_src_o[s] = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Pointers
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      rd_ptr_q <= PtrBits'((int'(rd_ptr_q) + int'(pop_num)) % Depth);
      wr_ptr_q <= PtrBits'((int'(wr_ptr_q) + int'(push_num)) % Depth);
      count_q  <= count_q + CountBits'(push_num) - CountBits'(pop_num);
    end
  end

  // ==========================================================================
  // Storage
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (push_i[0]) begin
      mem_q[wr_ptr_q] <= push_cell_i[0];
    end
    if (push_i[1]) begin
      mem_q[wr_next] <= push_cell_i[1];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_push_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i[1] |-> push_i[0]);

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(count_q) + int'(push_num) - int'(pop_num) <= Depth);

  a_rel_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rel_valid_o[0] && !rel_ready_i |=> rel_valid_o[0] && $stable(
      rel_o[0]
  ));
`endif

endmodule
