// ============================================================================
// mqv_tb_core_wrap.sv : parameterless core shell for hierarchical builds
// ============================================================================

// The hierarchical build cannot pass type parameters to a hier_block, so this
// shell fixes the core's default types and is verilated as the block instead.
module mqv_tb_core_wrap
  import mqv_pkg::*;
(
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  core_id_t                                                 core_id_i,
    input  logic                                                     arbiter_en_i,
    input  logic                                                     slot_sync_i,
    input  mqv_axis_req_t [MqvDefaultCfg.NumPorts-1:0]               axis_in_req_i,
    output mqv_axis_rsp_t [MqvDefaultCfg.NumPorts-1:0]               axis_in_rsp_o,
    output mqv_axis_req_t [MqvDefaultCfg.NumPorts-1:0]               axis_out_req_o,
    input  mqv_axis_rsp_t [MqvDefaultCfg.NumPorts-1:0]               axis_out_rsp_i,
    output logic          [MqvDefaultCfg.NumLinks-1:0][BeatBits-1:0] lnk_tx_data_o,
    output logic          [MqvDefaultCfg.NumLinks-1:0]               lnk_tx_sof_o,
    output logic          [MqvDefaultCfg.NumLinks-1:0]               lnk_tx_valid_o,
    output logic          [MqvDefaultCfg.NumLinks-1:0]               lnk_tx_sleep_o,
    input  logic          [MqvDefaultCfg.NumLinks-1:0][BeatBits-1:0] lnk_rx_data_i,
    input  logic          [MqvDefaultCfg.NumLinks-1:0]               lnk_rx_sof_i,
    input  logic          [MqvDefaultCfg.NumLinks-1:0]               lnk_rx_valid_i,
    input  logic          [MqvDefaultCfg.NumLinks-1:0]               lnk_rx_up_i,
    input  mqv_apb_req_t                                             apb_req_i,
    output mqv_apb_rsp_t                                             apb_rsp_o,
    output logic                                                     irq_o
);

  mqv_core u_core (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .core_id_i     (core_id_i),
      .arbiter_en_i  (arbiter_en_i),
      .slot_sync_i   (slot_sync_i),
      .axis_in_req_i (axis_in_req_i),
      .axis_in_rsp_o (axis_in_rsp_o),
      .axis_out_req_o(axis_out_req_o),
      .axis_out_rsp_i(axis_out_rsp_i),
      .lnk_tx_data_o (lnk_tx_data_o),
      .lnk_tx_sof_o  (lnk_tx_sof_o),
      .lnk_tx_valid_o(lnk_tx_valid_o),
      .lnk_tx_sleep_o(lnk_tx_sleep_o),
      .lnk_rx_data_i (lnk_rx_data_i),
      .lnk_rx_sof_i  (lnk_rx_sof_i),
      .lnk_rx_valid_i(lnk_rx_valid_i),
      .lnk_rx_up_i   (lnk_rx_up_i),
      .apb_req_i     (apb_req_i),
      .apb_rsp_o     (apb_rsp_o),
      .irq_o         (irq_o)
  );

endmodule
