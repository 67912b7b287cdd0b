// ============================================================================
// mqv_tb_core_wrap.sv : parameterless core shell for hierarchical builds
// ============================================================================

// The hierarchical build cannot pass type parameters to a hier_block, so this
// shell fixes the core's default types and is verilated as the block instead.
// It also brings out the credit signals that the testbench follows.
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
    output logic                                                     irq_o,
    // Probes of the credit path (doc/interface.rst section 14.8)
    output logic          [MqvDefaultCfg.NumLinks-1:0]               rx_hdr_valid_o,
    output mqv_hdr_t      [MqvDefaultCfg.NumLinks-1:0]               rx_hdr_o,
    output mqv_credit_msg_t                                          crd_int_gnt_o,
    output mqv_credit_msg_t                                          crd_int_req_o,
    output mqv_grant_t    [MqvDefaultCfg.NumPorts-1:0][1:0]          ecs_grant_o,
    output logic          [NumVoqs-1:0][$clog2(MqvDefaultCfg.IbufCells+1)-1:0] crd_balance_o,
    output logic          [MqvDefaultCfg.NumCores-1:0]               deq_fire_o,
    output mqv_deq_req_t  [MqvDefaultCfg.NumCores-1:0]               deq_o,
    output logic          [1:0]                                      enq_valid_o,
    output mqv_enq_ev_t   [1:0]                                      enq_o,
    output logic          [1:0]                                      rel_fire_o,
    // Probes of the link clock gates
    output logic          [MqvDefaultCfg.NumLinks-1:0]               tx_gate_en_o,
    output logic          [MqvDefaultCfg.NumLinks-1:0]               rx_gate_en_o,
    output logic          [MqvDefaultCfg.NumLinks-1:0]               rx_asleep_o,
    // Probes of the read budget
    output logic                                                     select_o,
    output logic          [MqvDefaultCfg.NumCores-1:0]               deferred_o,
    output logic          [MqvDefaultCfg.NumCores-1:0]               stage_refused_o,
    output target_t       [MqvDefaultCfg.NumCores-1:0]               stage_target_o,
    output logic          [MqvDefaultCfg.NumCores-1:0][3:0]          stage_cycles_o
);

  // The small chassis build gives every core a 512-cell egress buffer
  function automatic mqv_cfg_t core_cfg();
    mqv_cfg_t cfg;
    cfg = MqvDefaultCfg;
`ifdef MQV_TB_SMALL_EBUF
    cfg.EbufCells = 512;
`endif
    return cfg;
  endfunction

  localparam mqv_cfg_t CoreCfg = core_cfg();

  mqv_core #(
      .Cfg(CoreCfg)
  ) u_core (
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

  // Probes
  assign rx_hdr_valid_o = u_core.rx_hdr_valid;
  assign rx_hdr_o       = u_core.rx_hdr;
  assign crd_int_gnt_o  = u_core.crd_int_gnt;
  assign crd_int_req_o  = u_core.crd_int_req;
  assign ecs_grant_o    = u_core.ecs_grant;
  assign crd_balance_o  = u_core.crd_balance;
  assign deq_fire_o     = u_core.deq_fire;
  assign deq_o          = u_core.deq;
  assign enq_valid_o    = u_core.enq_valid;
  assign enq_o          = u_core.enq;
  assign rel_fire_o     = u_core.rel_fire;
  assign select_o       = u_core.u_dispatch.select_q;
  assign deferred_o     = u_core.u_dispatch.deferred;

  for (genvar l = 0; l < MqvDefaultCfg.NumLinks; l++) begin : g_link_probe
    assign tx_gate_en_o[l] = u_core.u_link.g_link[l].u_tx.gate_en;
    assign rx_gate_en_o[l] = u_core.u_link.g_link[l].u_rx.gate_en;
    assign rx_asleep_o[l]  = u_core.u_link.g_link[l].u_rx.asleep_i;
  end

  for (genvar g = 0; g < MqvDefaultCfg.NumCores; g++) begin : g_group_probe
    assign stage_refused_o[g] = u_core.u_dispatch.g_group[g].u_group.stage_refused;
    assign stage_target_o[g]  = u_core.u_dispatch.g_group[g].u_group.stage_target_q;
    assign stage_cycles_o[g]  = 4'(u_core.u_dispatch.g_group[g].u_group.cycles_q);
  end

endmodule
