// ============================================================================
// mqv_slot_timer.sv : slot number and beat phase from slot sync
// ============================================================================

module mqv_slot_timer
  import mqv_pkg::*;
(
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  sync_i,
    output logic  synced_o,
    output slot_t slot_o,
    output logic [1:0] phase_o,
    output logic  slot_start_o,
    output logic  sync_err_o
);

  // ==========================================================================
  // Free-running count, realigned by the pulse
  // ==========================================================================

  logic       synced_q;
  slot_t      slot_q;
  logic [1:0] phase_q;
  logic       on_schedule;

  assign on_schedule = synced_q && (phase_q == 2'd0) && (slot_q[TargetBits-1:0] == '0);

  // The pulse cycle is phase 0 of its slot, so the count resumes at phase 1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      synced_q <= 1'b0;
      slot_q   <= '0;
      phase_q  <= 2'd0;
    end else if (sync_i && !synced_q) begin
      synced_q <= 1'b1;
      slot_q   <= '0;
      phase_q  <= 2'd1;
    end else if (sync_i && !on_schedule) begin
      slot_q   <= {slot_q[SlotBits-1:TargetBits], {TargetBits{1'b0}}};
      phase_q  <= 2'd1;
    end else begin
      phase_q <= phase_q + 2'd1;
      if (phase_q == 2'd3) begin
        slot_q <= slot_q + slot_t'(1);
      end
    end
  end

  assign synced_o     = synced_q;
  assign slot_o       = slot_q;
  assign phase_o      = phase_q;
  assign slot_start_o = synced_q && (phase_q == 2'd0);
  assign sync_err_o   = sync_i && synced_q && !on_schedule;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_phase_wraps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    synced_q && !sync_i && phase_q == 2'd3 |=> phase_q == 2'd0);

  a_sync_lands_on_phase1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sync_i |=> synced_q && phase_q == 2'd1 && slot_q[TargetBits-1:0] == '0);
`endif

endmodule
