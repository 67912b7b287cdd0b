// ============================================================================
// mqv_link_pm.sv : sleep and wake of one fabric link
// ============================================================================

module mqv_link_pm
  import mqv_pkg::*;
#(
    parameter int unsigned PickSlots  = 3,
    parameter int unsigned StageSlots = StageLeadSlots - 1
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  mqv_pwr_cfg_t cfg_i,
    input  logic         slot_edge_i,
    input  logic         active_i,
    input  logic         restart_i,
    input  logic         peer_quiet_i,
    input  logic         allowed_i,
    input  logic         hold_i,
    input  logic         pick_i,
    input  logic         stage_i,
    input  logic         wake_i,
    input  logic         msg_i,
    input  logic         sent_data_i,
    output logic         quiet_o,
    output logic         sleep_cell_o,
    output logic         tx_sleep_o,
    output logic         sleep_slot_o,
    output logic         sleep_tx_o,
    output logic         ctrl_tx_o,
    input  logic         rx_hdr_valid_i,
    input  logic         rx_sleep_cell_i,
    output logic         rx_asleep_o,
    output logic         rx_down_o,
    output logic         sleep_rx_o
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  localparam int unsigned WakeMax = 2;
  localparam int unsigned KeepSlots = 64;
  localparam int unsigned SilentSlots = 80;
  localparam int unsigned KeepBits = $clog2(KeepSlots + 1);
  localparam int unsigned SilentBits = $clog2(SilentSlots + 1);
  localparam int unsigned IdleBits = 8;

  typedef enum logic [1:0] {
    PmAwake = 2'd0,
    PmSleep = 2'd1,
    PmWake  = 2'd2
  } pm_state_e;

  // The bank and restart fields of the configuration are read elsewhere
  logic unused_cfg;
  assign unused_cfg = ^{
    cfg_i.bank_sleep, cfg_i.sleep_level, cfg_i.quiet, cfg_i.bank_wake, cfg_i.bank_fill,
    cfg_i.bank_min, cfg_i.bank_hold
  };

  // ==========================================================================
  // Wake time
  // ==========================================================================

  // The slot here is the slot that the TX link sends, one ahead of the core
  // slot, because the link takes its cell at phase 0 of the slot before. A
  // pick reaches this block at the edge of slot p + 2 at the earliest, so a
  // WAKE_SLOTS of 3 acts as 2.
  logic [1:0] wake_slots;

  assign wake_slots = (cfg_i.wake_slots > 2'(WakeMax)) ? 2'(WakeMax) : cfg_i.wake_slots;

  // ==========================================================================
  // Departures and discharge slots ahead
  // ==========================================================================

  // Bit k of the next value is a departure or discharge in slot s + k, for
  // the slot s that the current edge starts
  logic [PickSlots-1:0] pend_q;
  logic [PickSlots-1:0] pend_d;
  logic                 picked_q;
  logic [ StageSlots:0] dis_q;
  logic [ StageSlots:0] dis_d;

  always_comb begin
    pend_d = pend_q >> 1;
    pend_d[PickSlots-1] = picked_q;
    dis_d = dis_q >> 1;
    dis_d[StageSlots] = stage_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q   <= '0;
      picked_q <= 1'b0;
      dis_q    <= '0;
    end else if (slot_edge_i) begin
      pend_q   <= pend_d;
      picked_q <= pick_i;
      dis_q    <= dis_d;
    end else if (pick_i) begin
      picked_q <= 1'b1;
    end
  end

  // ==========================================================================
  // TX state
  // ==========================================================================

  pm_state_e                state_q;
  pm_state_e                state_d;
  logic      [         1:0] wake_left_q;
  logic      [         1:0] wake_left_d;
  logic      [IdleBits-1:0] idle_q;
  logic      [IdleBits-1:0] idle_d;
  logic      [IdleBits-1:0] idle_need;
  logic      [KeepBits-1:0] asleep_q;
  logic                     keep_q;
  logic                     keep_d;
  logic                     ctrl_q;
  logic                     ctrl_d;
  logic                     may_sleep;
  logic                     due_soon;
  logic                     data_now;
  logic                     go_sleep;
  logic                     go_wake;
  logic                     stay_awake;

  assign idle_need  = (cfg_i.sleep_idle == '0) ? IdleBits'(1) : cfg_i.sleep_idle;
  assign may_sleep  = cfg_i.link_sleep && allowed_i && !hold_i && !peer_quiet_i;

  // A RESTART run is a wake cause and not a way out of WAKE. A link that it
  // finds in SLEEP or WAKE holds its RESTART cells until the wake time has
  // passed, because the PHY needs that time before any cell.
  assign stay_awake = !may_sleep || wake_i || restart_i;
  assign data_now   = pend_d[0];

  // A departure or discharge within the wake time, this slot included
  always_comb begin
    due_soon = 1'b0;
    for (int unsigned k = 0; k < PickSlots; k++) begin
      if (k <= 32'(wake_slots) && pend_d[k]) begin
        due_soon = 1'b1;
      end
    end
    for (int unsigned k = 0; k <= StageSlots; k++) begin
      if (k <= 32'(wake_slots) && dis_d[k]) begin
        due_soon = 1'b1;
      end
    end
  end

  always_comb begin
    state_d     = state_q;
    wake_left_d = wake_left_q;
    keep_d      = keep_q;
    ctrl_d      = ctrl_q;
    go_sleep    = 1'b0;
    go_wake     = 1'b0;

    unique case (state_q)
      PmSleep: begin
        go_wake = due_soon || stay_awake || msg_i || (32'(asleep_q) >= KeepSlots);
        keep_d  = !due_soon && !stay_awake;
        ctrl_d  = !due_soon && (wake_i || msg_i);
      end
      PmWake: begin
        if (wake_left_q == '0) begin
          state_d = PmAwake;
        end else begin
          wake_left_d = wake_left_q - 2'd1;
        end
      end
      default: ;
    endcase

    if (go_wake) begin
      if (wake_slots == '0) begin
        state_d = PmAwake;
      end else begin
        state_d     = PmWake;
        wake_left_d = wake_slots - 2'd1;
      end
    end

    // SLEEP cell in place of an IDLE cell, in the slot that would be awake.
    // A link woken only by a waiting message sends it in a SLEEP cell at
    // once, as after the keep-alive, because a waiting message holds no
    // link awake.
    if (state_d == PmAwake && !go_wake && !stay_awake && !due_soon &&
        (pend_d == '0) && (idle_q >= idle_need || keep_q)) begin
      go_sleep = 1'b1;
    end

    // A shorter wake when WAKE_SLOTS grew while the link slept
    if (data_now || dis_d[0]) begin
      state_d = PmAwake;
    end

    if (!active_i) begin
      state_d  = PmAwake;
      keep_d   = 1'b0;
      ctrl_d   = 1'b0;
      go_sleep = 1'b0;
    end
  end

  // Slots without DATA or a wake cause; a keep-alive wake sleeps at once
  always_comb begin
    if (state_d != PmAwake || sent_data_i || stay_awake || data_now || !active_i) begin
      idle_d = '0;
    end else if (idle_q != '1) begin
      idle_d = idle_q + IdleBits'(1);
    end else begin
      idle_d = idle_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= PmAwake;
      wake_left_q <= '0;
      idle_q      <= '0;
      asleep_q    <= '0;
      keep_q      <= 1'b0;
      ctrl_q      <= 1'b0;
    end else begin
      if (slot_edge_i) begin
        state_q     <= go_sleep ? PmSleep : state_d;
        wake_left_q <= wake_left_d;
        idle_q      <= idle_d;
        keep_q      <= (go_sleep || data_now || wake_i) ? 1'b0 : keep_d;
        ctrl_q      <= (data_now || sent_data_i || go_sleep) ? 1'b0 : ctrl_d;
        if (state_d == PmSleep && !go_wake) begin
          asleep_q <= asleep_q + KeepBits'(1);
        end else begin
          asleep_q <= '0;
        end
      end
    end
  end

  // The state of the slot is known at its edge, so the TX reads it then
  assign quiet_o = slot_edge_i ? (state_d != PmAwake) : (state_q != PmAwake && !go_sleep);
  assign sleep_cell_o = slot_edge_i && go_sleep;
  assign tx_sleep_o = slot_edge_i ? (state_d == PmSleep && !go_wake) : (state_q == PmSleep);
  assign sleep_slot_o = slot_edge_i && state_d == PmSleep && !go_wake;
  assign sleep_tx_o = slot_edge_i && go_sleep;
  assign ctrl_tx_o    = slot_edge_i && state_d == PmAwake && !restart_i && !data_now &&
      !sent_data_i && (ctrl_q || ctrl_d);

  // ==========================================================================
  // RX sleep
  // ==========================================================================

  logic                  rx_asleep_q;
  logic [SilentBits-1:0] silent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_asleep_q <= 1'b0;
      silent_q    <= '0;
    end else if (rx_hdr_valid_i) begin
      rx_asleep_q <= rx_sleep_cell_i;
      silent_q    <= '0;
    end else if (rx_asleep_q && slot_edge_i) begin
      if (32'(silent_q) + 1 >= SilentSlots) begin
        rx_asleep_q <= 1'b0;
        silent_q    <= '0;
      end else begin
        silent_q <= silent_q + SilentBits'(1);
      end
    end
  end

  assign rx_asleep_o = rx_asleep_q;
  assign rx_down_o   = rx_asleep_q && slot_edge_i && (32'(silent_q) + 1 >= SilentSlots) &&
      !rx_hdr_valid_i;
  assign sleep_rx_o = rx_hdr_valid_i && rx_sleep_cell_i;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // A departure never meets a link that is not awake
  a_awake_for_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_edge_i && active_i && data_now |-> state_d == PmAwake && !go_sleep);

  a_awake_for_discharge :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_edge_i && active_i && dis_d[0] |-> state_d == PmAwake && !go_sleep);

  a_sleep_only_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) go_sleep |-> cfg_i.link_sleep && !hold_i);

  a_no_sleep_in_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) restart_i || peer_quiet_i |-> !go_sleep);

  // An awake link stays awake through its RESTART run
  a_restart_stays_awake :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_edge_i && active_i && restart_i && state_q == PmAwake |-> state_d == PmAwake);
`endif

endmodule
