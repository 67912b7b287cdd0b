// ============================================================================
// mqv_tb_axis_sink.sv : AXI4-Stream packet sink for one host port
// ============================================================================

module mqv_tb_axis_sink
  import mqv_pkg::*;
  import mqv_tb_pkg::*;
  import mqv_tb_sb_pkg::*;
(
    input  int            core_i,
    input  int            port_i,
    input  logic          clk_i,
    input  logic          core_rst_ni,
    input  int            slot_i,
    input  mqv_axis_req_t req_i,
    output mqv_axis_rsp_t rsp_o
);

  /* verilator no_inline_module */

  beat_t         beats       [$];
  int            first_tid;
  int            first_tdest;
  int            first_tuser;
  mqv_axis_req_t held;
  bit            holding;
  string         where;
  int            shown;

  initial begin
    rsp_o   = '0;
    holding = 0;
    shown   = 0;
    where   = $sformatf("egress core %0d port %0d", core_i, port_i);
  end

  always @(posedge clk_i) begin
    if (!core_rst_ni) begin
      // A packet cut by the reset is lost inside the core
      beats.delete();
      holding = 0;
    end else if (req_i.tvalid) begin

      // A beat offered and refused must stay as it was
      if (holding && req_i != held)
        shown = fail_few(shown, $sformatf("%s: beat changed while tready was low", where));

      if (rsp_o.tready) begin
        holding = 0;
        if (beats.size() == 0) begin
          first_tid   = int'(req_i.tid);
          first_tdest = int'(req_i.tdest);
          first_tuser = int'(req_i.tuser);
        end else if (int'(req_i.tid) != first_tid || int'(req_i.tdest) != first_tdest ||
                     int'(req_i.tuser) != first_tuser) begin
          shown =
              fail_few(shown, $sformatf("%s: tid, tdest or tuser changed inside a packet", where));
        end
        beats.push_back(req_i.tdata);
        if (req_i.tlast) begin
          logic [63:0] keep;
          keep = req_i.tkeep;
          if (keep == '0 || (keep & (keep + 64'd1)) != '0)
            shown = fail_few(
              shown, $sformatf("%s: last beat tkeep %016h not contiguous from byte 0", where, keep)
            );
          sb_deliver(core_i, port_i, beats, keep, first_tid, first_tdest, first_tuser, slot_i);
          beats.delete();
        end else begin
          if (req_i.tkeep != '1)
            shown = fail_few(
              shown, $sformatf("%s: tkeep %016h on a beat before the last", where, req_i.tkeep)
            );
          if (beats.size() > beats_of(MaxPktBytes))
            shown = fail_few(
              shown, $sformatf("%s: packet longer than %0d bytes", where, MaxPktBytes)
            );
        end
      end else begin
        holding = 1;
        held    = req_i;
      end
    end else if (holding) begin
      shown   = fail_few(shown, $sformatf("%s: tvalid fell before the beat was taken", where));
      holding = 0;
    end

    rsp_o.tready <= ($urandom_range(99, 0) < sink_ready_pct[core_i][port_i]);
  end

endmodule
