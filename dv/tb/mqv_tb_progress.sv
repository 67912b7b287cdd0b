// ============================================================================
// mqv_tb_progress.sv : per-core progress counts for hang reports
// ============================================================================

module mqv_tb_progress
  import mqv_pkg::*;
  import mqv_tb_pkg::*;
(
    input logic                                       clk_i,
    input longint                                     cycle_i,
    input longint                                     watchdog_cycles_i,
    input logic          [NumCores-1:0]               core_rst_ni,
    input mqv_axis_req_t [NumCores-1:0][NumChans-1:0] axis_in_req_i,
    input mqv_axis_rsp_t [NumCores-1:0][NumChans-1:0] axis_in_rsp_i,
    input logic          [NumCores-1:0][NumCores-1:0] deq_fire_i,
    input logic          [NumCores-1:0][NumLinks-1:0] tx_sof_i,
    input logic          [NumCores-1:0][NumLinks-1:0] tx_valid_i,
    input logic          [NumCores-1:0][NumLinks-1:0] rx_sof_i,
    input logic          [NumCores-1:0][NumLinks-1:0] rx_valid_i,
    input logic          [NumCores-1:0][         1:0] rel_fire_i,
    input mqv_axis_req_t [NumCores-1:0][NumChans-1:0] axis_out_req_i,
    input mqv_axis_rsp_t [NumCores-1:0][NumChans-1:0] axis_out_rsp_i
);

  /* verilator no_inline_module */

  // A count unchanged for this long is reported as stopped
  localparam int StallSlots = 500;

  // ==========================================================================
  // Counts and the cycle of their last change
  // ==========================================================================

  // verilog_format: off
  typedef enum int {
    UnitIngress = 0,
    UnitPick    = 1,
    UnitRelease = 2,
    UnitOutput  = 3,
    NumUnits    = 4
  } unit_e;
  // verilog_format: on

  longint count      [NumCores][NumUnits];
  longint last       [NumCores][NumUnits];
  longint tx_count   [NumCores][NumLinks];
  longint tx_last    [NumCores][NumLinks];
  longint rx_count   [NumCores][NumLinks];
  longint rx_last    [NumCores][NumLinks];
  longint offer_last [NumCores];
  longint held_since [NumCores];
  longint sink_since [NumCores];
  longint reset_last [NumCores];
  bit     reported;

  initial begin
    for (int c = 0; c < NumCores; c++) begin
      for (int u = 0; u < NumUnits; u++) begin
        count[c][u] = 0;
        last[c][u]  = 0;
      end
      for (int l = 0; l < NumLinks; l++) begin
        tx_count[c][l] = 0;
        tx_last[c][l]  = 0;
        rx_count[c][l] = 0;
        rx_last[c][l]  = 0;
      end
      offer_last[c] = -1;
      held_since[c] = -1;
      sink_since[c] = -1;
      reset_last[c] = 0;
    end
    reported = 0;
  end

  function automatic void bump(int core, unit_e unit, int n);
    if (n == 0) return;
    count[core][unit] += n;
    last[core][unit] = cycle_i;
  endfunction

  // ==========================================================================
  // Per cycle
  // ==========================================================================

  always @(posedge clk_i) begin
    for (int c = 0; c < NumCores; c++) begin
      int in_beats;
      int in_offers;
      int out_beats;
      int out_waits;

      if (!core_rst_ni[c]) reset_last[c] = cycle_i;

      // Host ingress
      in_beats  = 0;
      in_offers = 0;
      for (int ch = 0; ch < NumChans; ch++) begin
        if (axis_in_req_i[c][ch].tvalid) in_offers++;
        if (axis_in_req_i[c][ch].tvalid && axis_in_rsp_i[c][ch].tready) in_beats++;
      end
      bump(c, UnitIngress, in_beats);
      if (in_offers != 0) offer_last[c] = cycle_i;
      if (in_offers == 0 || in_beats != 0) held_since[c] = -1;
      else if (held_since[c] < 0) held_since[c] = cycle_i;

      // Dispatcher and resequencer
      bump(c, UnitPick, $countones(deq_fire_i[c]));
      bump(c, UnitRelease, $countones(rel_fire_i[c]));

      // Host output
      out_beats = 0;
      out_waits = 0;
      for (int ch = 0; ch < NumChans; ch++) begin
        if (axis_out_req_i[c][ch].tvalid && axis_out_rsp_i[c][ch].tready) out_beats++;
        if (axis_out_req_i[c][ch].tvalid && !axis_out_rsp_i[c][ch].tready) out_waits++;
      end
      bump(c, UnitOutput, out_beats);
      if (out_waits == 0 || out_beats != 0) sink_since[c] = -1;
      else if (sink_since[c] < 0) sink_since[c] = cycle_i;

      // Fabric links
      for (int l = 0; l < NumLinks; l++) begin
        if (tx_valid_i[c][l] && tx_sof_i[c][l]) begin
          tx_count[c][l]++;
          tx_last[c][l] = cycle_i;
        end
        if (rx_valid_i[c][l] && rx_sof_i[c][l]) begin
          rx_count[c][l]++;
          rx_last[c][l] = cycle_i;
        end
      end
    end

    // The test's watchdog fails on the next edge and ends the run
    if (!reported && cycle_i == watchdog_cycles_i) begin
      reported = 1;
      report();
    end
  end

  // ==========================================================================
  // Report
  // ==========================================================================

  function automatic string since(longint at);
    return $sformatf("since cycle %0d (slot %0d)", at, at / CyclesPerSlot);
  endfunction

  function automatic void report();
    longint limit;
    string  name[NumUnits];
    int     stopped;
    name[UnitIngress] = "host ingress beats";
    name[UnitPick]    = "dispatcher picks";
    name[UnitRelease] = "resequencer releases";
    name[UnitOutput]  = "host output beats";
    limit             = cycle_i - StallSlots * CyclesPerSlot;
    $display("progress at cycle %0d (slot %0d), stopped = unchanged for %0d slots", cycle_i,
             cycle_i / CyclesPerSlot, StallSlots);
    for (int c = 0; c < NumCores; c++) begin
      stopped = 0;
      if (reset_last[c] >= limit) $display("  core %0d: in reset at cycle %0d", c, reset_last[c]);
      for (int u = 0; u < NumUnits; u++) begin
        if (last[c][u] < limit) begin
          stopped++;
          $display("  core %0d: %s stopped at %0d %s", c, name[u], count[c][u], since(last[c][u]));
        end
      end
      if (last[c][UnitIngress] < limit && held_since[c] >= 0)
        $display("  core %0d: host ingress beat refused %s", c, since(held_since[c]));
      else if (last[c][UnitIngress] < limit)
        $display("  core %0d: host ingress last offered at cycle %0d", c, offer_last[c]);
      if (last[c][UnitOutput] < limit && sink_since[c] >= 0)
        $display("  core %0d: host output held by the sink %s", c, since(sink_since[c]));
      for (int l = 0; l < NumLinks; l++) begin
        if (tx_last[c][l] < limit) begin
          stopped++;
          $display("  core %0d: cells sent on TX link %0d stopped at %0d %s", c, l,
                   tx_count[c][l], since(tx_last[c][l]));
        end
        if (rx_last[c][l] < limit) begin
          stopped++;
          $display("  core %0d: cells received on RX link %0d stopped at %0d %s", c, l,
                   rx_count[c][l], since(rx_last[c][l]));
        end
      end
      if (stopped == 0) $display("  core %0d: every count moving", c);
    end
  endfunction

endmodule
