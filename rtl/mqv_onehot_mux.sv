// ============================================================================
// mqv_onehot_mux.sv : AND-OR select of one-hot inputs
// ============================================================================

module mqv_onehot_mux #(
    parameter int unsigned Ways  = 8,
    parameter int unsigned Width = 1
) (
    input  logic [ Ways-1:0]            sel_i,
    input  logic [ Ways-1:0][Width-1:0] data_i,
    output logic [Width-1:0]            data_o
);

  always_comb begin
    data_o = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      data_o |= data_i[w] & {Width{sel_i[w]}};
    end
  end

endmodule
