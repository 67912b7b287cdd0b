// ============================================================================
// mqv_tb_credit_mon.sv : credit messages, grants and picks of one core
// ============================================================================

module mqv_tb_credit_mon
  import mqv_pkg::*;
  import mqv_tb_pkg::*;
  import mqv_tb_crd_pkg::*;
(
    input int                                                core_i,
    input logic                                              clk_i,
    input logic                                              core_rst_ni,
    input longint                                            cycle_i,
    input int                                                phase_i,
    input logic            [NumLinks-1:0]                    rx_hdr_valid_i,
    input mqv_hdr_t        [NumLinks-1:0]                    rx_hdr_i,
    input mqv_credit_msg_t                                   int_gnt_i,
    input mqv_credit_msg_t                                   int_req_i,
    input mqv_grant_t      [NumChans-1:0][1:0]               grant_i,
    input logic            [ NumVoqs-1:0][BalanceBits-1:0]   balance_i,
    input logic            [NumCores-1:0]                    deq_fire_i,
    input mqv_deq_req_t    [NumCores-1:0]                    deq_i,
    input logic            [         1:0]                    enq_valid_i,
    input mqv_enq_ev_t     [         1:0]                    enq_i
);

  /* verilator no_inline_module */

  always @(posedge clk_i) begin
    mqv_hdr_t hdr;
    if (core_i == 0) crd_now = cycle_i;
    if (core_rst_ni) begin

      // Grant fields of the static paths, RX link 0 ignored, and none of a
      // peer toward which the core is quiet
      for (int r = 1; r < NumLinks; r++) begin
        if (!rx_hdr_valid_i[r]) continue;
        hdr = rx_hdr_i[r];
        if (hdr.gnt_valid || hdr.req_valid) crd_built = 1;
        if (int'(hdr.src) == (core_i - r + NumCores) % NumCores && int'(hdr.dst) == core_i &&
            hdr.ctype == CellRestart) begin
          crd_send_void(core_i, int'(hdr.src), cycle_i);
          crd_quiet_start(core_i, int'(hdr.src), cycle_i);
        end
        if (int'(hdr.src) == (core_i - r + NumCores) % NumCores && int'(hdr.dst) == core_i &&
            hdr.gnt_valid) begin
          crd_grant_field(core_i, int'(hdr.src), int'(hdr.gnt_flow), int'(hdr.gnt_count), cycle_i);
          crd_send_grant(core_i, int'(hdr.src), int'(hdr.gnt_flow), int'(hdr.gnt_count), cycle_i);
        end
        if (int'(hdr.src) == (core_i - r + NumCores) % NumCores && int'(hdr.dst) == core_i &&
            hdr.req_valid)
          crd_request_field(core_i, int'(hdr.src), int'(hdr.req_voq), int'(hdr.req_count), cycle_i);
      end

      // Internal pair, presented in phase 0
      if (phase_i == 0 && (int_gnt_i.valid || int_req_i.valid)) crd_built = 1;
      if (phase_i == 0 && int_gnt_i.valid) begin
        crd_grant_field(core_i, core_i, int'(int_gnt_i.entry), int'(int_gnt_i.count), cycle_i);
        crd_send_grant(core_i, core_i, int'(int_gnt_i.entry), int'(int_gnt_i.count), cycle_i);
      end
      if (phase_i == 0 && int_req_i.valid)
        crd_request_field(core_i, core_i, int'(int_req_i.entry), int'(int_req_i.count), cycle_i);

      // Grants of the egress scheduler
      for (int p = 0; p < NumChans; p++) begin
        for (int k = 0; k < 2; k++) begin
          if (grant_i[p][k].valid) begin
            crd_built = 1;
            crd_issue(core_i, p, int'(grant_i[p][k].src), int'(grant_i[p][k].cls),
                      grant_i[p][k].lent, cycle_i);
          end
        end
      end

      // Picks
      for (int g = 0; g < NumCores; g++)
      if (deq_fire_i[g]) crd_pick(core_i, int'(deq_i[g].voq), cycle_i);

      // Appends
      for (int k = 0; k < 2; k++)
      if (enq_valid_i[k]) crd_append(core_i, int'(enq_i[k].voq), int'(enq_i[k].cells), cycle_i);

      // Balance against the grants and picks, once a slot and at the end
      if (phase_i == 1) crd_balance_sample(core_i, cycle_i, balance_i);
      if (phase_i == 1) crd_trace_balance(core_i, cycle_i, balance_i);
      if (core_i == 0 && phase_i == 2) crd_restart_step(cycle_i);
      if (core_i == 0 && phase_i == 2) crd_sample();
      if (balance_req[core_i]) begin
        for (int v = 0; v < NumVoqs; v++) balance_probe[core_i][v] = longint'(balance_i[v]);
        balance_req[core_i] = 0;
      end
    end
  end

endmodule
