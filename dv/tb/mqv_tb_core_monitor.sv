// ============================================================================
// mqv_tb_core_monitor.sv : reset, TX link and cell format checks of one core
// ============================================================================

module mqv_tb_core_monitor
  import mqv_pkg::*;
  import mqv_tb_pkg::*;
  import mqv_tb_sb_pkg::*;
  import mqv_tb_dis_pkg::fe_src_hit;
  import mqv_tb_dis_pkg::fe_route_of;
  import mqv_tb_crd_pkg::crd_sent;
  import mqv_tb_rep_pkg::*;
(
    input int                                  core_i,
    input logic                                clk_i,
    input logic                                core_rst_ni,
    input int                                  slot_i,
    input int                                  phase_i,
    input logic                                slot_sync_i,
    input mqv_axis_req_t [NumChans-1:0]        axis_in_req_i,
    input mqv_axis_rsp_t [NumChans-1:0]        axis_in_rsp_i,
    input mqv_axis_req_t [NumChans-1:0]        axis_out_req_i,
    input logic          [NumLinks-1:0][511:0] tx_data_i,
    input logic          [NumLinks-1:0]        tx_sof_i,
    input logic          [NumLinks-1:0]        tx_valid_i,
    input logic          [NumLinks-1:0]        tx_sleep_i,
    input mqv_apb_req_t                        apb_req_i,
    input mqv_apb_rsp_t                        apb_rsp_i,
    input logic                                irq_i
);

  /* verilator no_inline_module */

  // Slots after the first sync pulse in which a link may still be silent
  localparam int TxGraceSlots = 4;

  // ==========================================================================
  // State
  // ==========================================================================

  int                        since_release;
  int                        reset_edges;
  bit                        quiet_ok;
  bit                        synced;
  int                        synced_slot;
  int                        resets_seen;
  bit         [NumChans-1:0] held_beat;

  bit                        collecting    [NumLinks];
  int                        beat_count    [NumLinks];
  int                        cell_slot     [NumLinks];
  cell_bits_t                cell_data     [NumLinks];
  int                        exp_pair      [NumCores];
  int                        exp_flow      [ NumVoqs];
  int                        shown         [NumLinks];
  int                        wake_gap      [NumLinks];
  logic       [NumLinks-1:0] sleep_prev;

  function automatic void clear_tx_state();
    for (int l = 0; l < NumLinks; l++) begin
      shown[l]               = 0;
      collecting[l]          = 0;
      beat_count[l]          = 0;
      tx_data_cnt[core_i][l] = 0;
      tx_idle_cnt[core_i][l] = 0;
      tx_sleep_cnt[core_i][l] = 0;
      tx_asleep_slots[core_i][l] = 0;
      wake_gap[l]            = -1;
    end
    for (int d = 0; d < NumCores; d++) exp_pair[d] = 0;
    for (int v = 0; v < NumVoqs; v++) exp_flow[v] = 0;
    rep_core_clear(core_i);
  endfunction

  initial begin
    since_release = 0;
    reset_edges   = 0;
    quiet_ok      = 1;
    synced        = 0;
    synced_slot   = 0;
    resets_seen   = 0;
    clear_tx_state();
  end

  // ==========================================================================
  // One finished cell
  // ==========================================================================

  // Places are formatted only for a failure, because these run for every
  // cell and every cycle
  function automatic string cell_where(int link, int slot);
    return $sformatf("TX core %0d link %0d slot %0d", core_i, link, slot);
  endfunction

  function automatic string beat_where(int link);
    return $sformatf("TX core %0d link %0d slot %0d phase %0d", core_i, link, slot_i, phase_i);
  endfunction

  function automatic void cell_done(int link, cell_bits_t bits, int slot);
    mqv_hdr_t        hdr;
    logic     [31:0] crc;
    bit              ok;
    int              voq;
    int              gap;
    bit              restarted;

    hdr = cell_hdr(bits);
    crc = cell_crc(bits);

    if (bits[8*CrcByteOffset+:32] == crc) n_pass++;
    else
      shown[link] = fail_few(
          shown[link],
          $sformatf(
              "%s: CRC %08h, expected %08h", cell_where(link, slot), bits[8*CrcByteOffset+:32], crc)
      );

    // dst, row and decision fields are checked by mqv_tb_shift_check. A
    // request or grant field is all zero until its first choice, then valid.
    ok = (int'(hdr.src) == core_i) && (hdr.req_valid || (hdr.req_voq == '0 && hdr.req_count == '0)) &&
        (hdr.gnt_valid || (hdr.gnt_flow == '0 && hdr.gnt_count == '0));
    if (!ok)
      shown[link] = fail_few(
          shown[link],
          $sformatf(
              "%s: header %024h has wrong src or a credit field not valid and not 0",
              cell_where(link, slot), bits[95:0])
      );

    case (hdr.ctype)
      // The report fields of IDLE and SLEEP cells are checked apart
      CellIdle: begin
        ok = hdr.len == '0 && bits[8*CrcByteOffset-1:8*HdrBytes] == '0;
        if (!ok)
          shown[link] = fail_few(
              shown[link],
              $sformatf(
                  "%s: IDLE cell with a length or payload not 0", cell_where(link, slot))
          );
        rep_cell(core_i, link, slot, hdr, fe_route_of(link, slot) < 0);
        tx_idle_cnt[core_i][link]++;
      end
      CellData: begin
        voq = int'({hdr.dst, hdr.port, hdr.cls});
        gap = (int'(hdr.pair_seq) - exp_pair[hdr.dst] + 512) % 512;
        // A pair restart sends pair_seq 0 next, with the staged cells dropped,
        // and restarts the flow_seq of every VOQ of the pair
        restarted = gap != 0 && hdr.pair_seq == '0;
        if (restarted) begin
          sb_rst_pair_zero(core_i, int'(hdr.dst));
          for (int e = 0; e < NumVoqs / NumCores; e++)
          exp_flow[int'(hdr.dst)*(NumVoqs/NumCores)+e] = 0;
        end else if (gap != 0 && tx_gaps_ok && gap < 64) begin
          tx_gap_cells[core_i][hdr.dst] += gap;
          fe_src_hit[core_i][hdr.dst] += gap;
        end else if (gap != 0)
          shown[link] = fail_few(
              shown[link],
              $sformatf(
                  "%s: pair_seq %0d, expected %0d",
                  cell_where(
                      link, slot
                  ),
                  hdr.pair_seq,
                  exp_pair[hdr.dst])
          );
        if (int'(hdr.flow_seq) != exp_flow[voq] && !tx_gaps_ok)
          shown[link] = fail_few(
              shown[link],
              $sformatf(
                  "%s: flow_seq %0d of VOQ %0d, expected %0d",
                  cell_where(
                      link, slot
                  ),
                  hdr.flow_seq,
                  voq,
                  exp_flow[voq])
          );
        exp_pair[hdr.dst] = (int'(hdr.pair_seq) + 1) % 512;
        exp_flow[voq]     = (int'(hdr.flow_seq) + 1) % 64;
        rep_data(core_i, int'(hdr.dst), int'({hdr.port, hdr.cls}), int'(hdr.pair_seq),
                 int'(hdr.flow_seq), slot, restarted);
        if (hdr.len == '0 || int'(hdr.len) > PayloadBytes)
          shown[link] = fail_few(
              shown[link], $sformatf("%s: DATA cell length %0d", cell_where(link, slot), hdr.len)
          );
        else sb_tx_cell(core_i, link, slot, bits);
        tx_data_cnt[core_i][link]++;
        crd_sent(core_i, voq, slot);
      end
      CellSleep: begin
        ok = hdr.len == '0 && bits[8*CrcByteOffset-1:8*HdrBytes] == '0;
        if (!ok)
          shown[link] = fail_few(
              shown[link],
              $sformatf(
                  "%s: SLEEP cell with a length or payload not 0", cell_where(link, slot))
          );
        rep_cell(core_i, link, slot, hdr, fe_route_of(link, slot) < 0);
        if (int'(hdr.dst) != (core_i + link) % NumCores)
          shown[link] = fail_few(
              shown[link],
              $sformatf("%s: SLEEP cell toward %0d off the static path", cell_where(link, slot),
                        hdr.dst)
          );
        tx_sleep_cnt[core_i][link]++;
      end
      CellRestart: begin
        ok = hdr.port == '0 && hdr.cls == '0 && hdr.pair_seq == '0 && hdr.flow_seq == '0 &&
            !hdr.sop && !hdr.eop && hdr.len == '0 && bits[8*CrcByteOffset-1:8*HdrBytes] == '0;
        if (!ok)
          shown[link] = fail_few(
              shown[link],
              $sformatf(
                  "%s: RESTART cell with a DATA field or payload not 0", cell_where(link, slot))
          );
        sb_rst_restart_cell(core_i, link);
      end
      default:
      shown[link] = fail_few(
          shown[link],
          $sformatf(
              "%s: cell type %0d is not sent in this release", cell_where(link, slot), hdr.ctype)
      );
    endcase
  endfunction

  // ==========================================================================
  // Per cycle
  // ==========================================================================

  always @(posedge clk_i) begin
    bit quiet;

    // Reset and the two edges after it, three for tready and pready. The
    // edge that ends the cycle in which reset fell is not checked, because
    // that cycle began before it.
    if (!core_rst_ni) begin
      if (since_release != 0 || resets_seen == 0) begin
        resets_seen++;
        quiet_ok    = 1;
        reset_edges = 0;
      end
      reset_edges++;
      since_release = 0;
      synced        = 0;
      clear_tx_state();
    end else begin
      since_release = (since_release < 1_000_000) ? since_release + 1 : since_release;
    end

    if ((!core_rst_ni && reset_edges > 1) || (core_rst_ni && since_release <= 3 && reset_edges > 0)) begin
      quiet = 1;
      for (int c = 0; c < NumChans; c++)
      if (axis_in_rsp_i[c].tready || (since_release <= 2 && axis_out_req_i[c].tvalid)) quiet = 0;
      if (apb_rsp_i.pready) quiet = 0;
      if (since_release <= 2 && (tx_valid_i != '0 || tx_sleep_i != '0 || irq_i)) quiet = 0;
      if (!quiet && quiet_ok) begin
        quiet_ok = 0;
        fail($sformatf(
             "core %0d: tready or pready high in reset or within three edges after it, or tvalid, TX valid, sleep or irq within two (edge %0d)",
             core_i,
             since_release
             ));
      end
    end

    // First edge that may accept: a transfer held through reset completes now
    if (since_release == 4) begin
      if (quiet_ok) n_pass++;
      held_beat = '0;
      for (int c = 0; c < NumChans; c++) begin
        if (axis_in_req_i[c].tvalid) begin
          check(
              axis_in_rsp_i[c].tready, $sformatf(
              "core %0d channel %0d: beat held through reset not taken on the fourth edge", core_i, c
              ));
          held_beat[c] = !axis_in_rsp_i[c].tready;
        end
      end
      if (apb_req_i.psel && apb_req_i.penable) begin
        check(apb_rsp_i.pready, $sformatf(
              "core %0d: APB access held through reset not completed on the fourth edge", core_i));
      end
    end

    // How late a refused held beat is taken
    if (core_rst_ni && since_release > 4 && held_beat != '0) begin
      for (int c = 0; c < NumChans; c++) begin
        if (held_beat[c] && axis_in_req_i[c].tvalid && axis_in_rsp_i[c].tready) begin
          $display(
              "  core %0d channel %0d: beat held through reset taken on edge %0d after release",
              core_i, c, since_release);
          held_beat[c] = 1'b0;
        end
      end
    end

    // A sleeping link drives no beat, and its sleep output holds for whole
    // slots. After it falls, or after a SLEEP cell, the link is silent for
    // exactly WAKE_SLOTS slots.
    if (core_rst_ni && since_release >= 3) begin
      for (int l = 0; l < NumLinks; l++) begin
        if (tx_sleep_i[l] && tx_valid_i[l])
          shown[l] = fail_few(shown[l], $sformatf("%s: beat while asleep", beat_where(l)));
        if (tx_sleep_i[l] != sleep_prev[l] && phase_i != 0)
          shown[l] = fail_few(shown[l], $sformatf("%s: sleep output moves off phase 0",
                                                  beat_where(l)));
        if (phase_i == 0) begin
          if (tx_sleep_i[l]) begin
            tx_asleep_slots[core_i][l]++;
            wake_gap[l] = 0;
          end else if (!tx_sending(core_i, slot_i)[l]) begin
            wake_gap[l] = -1;
          end else if (wake_gap[l] >= 0) begin
            if (tx_valid_i[l] && tx_sof_i[l]) begin
              if (wake_gap[l] != tx_wake_slots)
                shown[l] = fail_few(shown[l], $sformatf(
                                    "%s: first cell %0d slots after the sleep output fell, WAKE_SLOTS %0d",
                                    beat_where(l), wake_gap[l], tx_wake_slots));
              wake_gap[l] = -1;
            end else begin
              wake_gap[l]++;
            end
          end
          // A wake right after a SLEEP cell leaves the sleep output low
          if (tx_valid_i[l] && tx_sof_i[l] && tx_data_i[l][1:0] == CellSleep) wake_gap[l] = 0;
        end
      end
    end
    sleep_prev = tx_sleep_i;
    tx_asleep_now[core_i] = core_rst_ni ? tx_sleep_i : '0;

    // Synchronisation
    if (core_rst_ni && since_release >= 3 && slot_sync_i && !synced) begin
      synced      = 1;
      synced_slot = slot_i;
    end

    // Reports whose wait is over
    if (core_rst_ni && phase_i == 0) rep_tick(core_i, slot_i);

    // TX links
    if (core_rst_ni && since_release >= 3) begin
      for (int l = 0; l < NumLinks; l++) begin
        if (!synced && tx_valid_i[l])
          shown[l] = fail_few(
            shown[l], $sformatf("%s: valid before the first sync pulse", beat_where(l))
          );
        if (synced && slot_i >= synced_slot + TxGraceSlots && !tx_valid_i[l] &&
            tx_sending(core_i, slot_i)[l] && !tx_sleep_i[l] &&
            !(wake_gap[l] >= 0 && wake_gap[l] <= tx_wake_slots))
          shown[l] = fail_few(shown[l], $sformatf("%s: no beat on an enabled link", beat_where(l)));
        if (tx_valid_i[l]) begin
          if (tx_sof_i[l]) begin
            if (collecting[l])
              shown[l] = fail_few(shown[l], $sformatf("%s: sof inside a cell", beat_where(l)));
            if (phase_i != 0)
              shown[l] = fail_few(shown[l], $sformatf("%s: sof off phase 0", beat_where(l)));
            collecting[l] = 1;
            beat_count[l] = 0;
            cell_slot[l]  = slot_i;
          end else if (!collecting[l]) begin
            shown[l] = fail_few(shown[l], $sformatf("%s: beat outside a cell", beat_where(l)));
          end
          if (collecting[l]) begin
            cell_data[l][BeatBits*beat_count[l]+:BeatBits] = tx_data_i[l];
            beat_count[l]++;
            if (beat_count[l] == SlotBeats) begin
              collecting[l] = 0;
              cell_done(l, cell_data[l], cell_slot[l]);
            end
          end
        end else if (collecting[l]) begin
          shown[l] = fail_few(shown[l], $sformatf("%s: cell cut short after %0d beats",
                                                  beat_where(l), beat_count[l]));
          collecting[l] = 0;
        end
      end
    end
  end

endmodule
