// ============================================================================
// mqv_tb_fabric.sv : fabric-element model for one link index
// ============================================================================

module mqv_tb_fabric
  import mqv_pkg::*;
  import mqv_tb_pkg::*;
  import mqv_tb_sb_pkg::*;
  import mqv_tb_dis_pkg::*;
  import mqv_tb_crd_pkg::crd_arrive;
  import mqv_tb_crd_pkg::crd_quiet_start;
  import mqv_tb_crd_pkg::crd_quiet_link_up;
  import mqv_tb_crd_pkg::crd_pair_down;
(
    input  int                           link_i,
    input  logic                         clk_i,
    input  logic                         fe_rst_ni,
    input  logic                         slot_sync_i,
    input  logic   [NumCores-1:0]        core_rst_ni,
    input  longint                       cycle_i,
    input  int                           slot_i,
    input  logic   [NumCores-1:0][511:0] tx_data_i,
    input  logic   [NumCores-1:0]        tx_sof_i,
    input  logic   [NumCores-1:0]        tx_valid_i,
    output logic   [NumCores-1:0][511:0] rx_data_o,
    output logic   [NumCores-1:0]        rx_sof_o,
    output logic   [NumCores-1:0]        rx_valid_o,
    output logic   [NumCores-1:0]        rx_up_o
);

  /* verilator no_inline_module */

  localparam int RxSleepLimit = 80;

  typedef enum int {
    FateDeliver,
    FateDrop,
    FateCorrupt,
    FateTruncate
  } fate_e;

  // ==========================================================================
  // First hop, one delay line per input
  // ==========================================================================

  beat_t ring_data [NumCores] [FabricDepth];
  bit    ring_sof  [NumCores] [FabricDepth];
  bit    ring_valid[NumCores] [FabricDepth];

  // ==========================================================================
  // Per output state
  // ==========================================================================

  bit    active    [NumCores];
  int    beat_index[NumCores];
  fate_e fate      [NumCores];
  int    flip_bit  [NumCores];
  bit    up_now    [NumCores];

  // Predicted RX link state of the receiving core
  bit    link_down [NumCores];
  int    crc_run   [NumCores];
  int    good_run  [NumCores];

  // RX sleep after a good SLEEP cell, and the slot of its last beat
  bit    rx_asleep [NumCores];
  int    rx_sleep_slot[NumCores];

  // ==========================================================================
  // Discharge routing (interface section 5.4)
  // ==========================================================================

  // The element keeps its own seven-bit slot number from the sync pulse and
  // takes the decision fields of the arbiter core's cells entering it, by
  // the table rules of section 12.4.
  bit    fe_synced;
  int    slot7;

  function automatic void fe_slot_start(int slot);
    int index;

    if (slot_sync_i) begin
      if (fe_synced) fe_table[link_i][slot7] = StaticRoute;
      fe_synced = 1;
      slot7     = 0;
    end else if (fe_synced) begin
      fe_table[link_i][slot7] = StaticRoute;
      slot7 = (slot7 + 1) % FeTableSlots;
    end

    index                         = slot % ShiftRing;
    fe_route[link_i][index]       = fe_synced ? fe_table[link_i][slot7] : StaticRoute;
    fe_route_tag[link_i][index]   = slot;
  endfunction

  // Decision fields are taken, as the cores take them, only from a whole
  // cell of the arbiter core with a good CRC, after its last beat
  cell_bits_t arb_cell;
  int         arb_beats;
  bit         arb_open;

  function automatic void fe_take_decisions(cell_bits_t bits);
    mqv_hdr_t hdr;
    int       target;
    int       ahead;
    if (!fe_synced || bits[8*CrcByteOffset+:32] != cell_crc(bits)) return;
    hdr = cell_hdr(bits);
    if (!hdr.dec_arbiter) return;
    for (int e = 0; e < 4; e++) begin
      target = (int'(hdr.dec_target) - 3 + e + FeTableSlots) % FeTableSlots;
      ahead  = (target - slot7 + FeTableSlots) % FeTableSlots;
      if (ahead >= 1 && ahead <= FeWindowSlots && hdr.dec_entry[e].discharge &&
          fe_table[link_i][target] == StaticRoute)
        fe_table[link_i][target] = int'(hdr.dec_entry[e].shift);
    end
  endfunction

  function automatic void fe_arb_beat();
    if (!tx_valid_i[arb_core]) begin
      arb_open = 0;
      return;
    end
    if (tx_sof_i[arb_core]) begin
      arb_open  = 1;
      arb_beats = 0;
    end
    if (!arb_open) return;
    arb_cell[BeatBits*arb_beats+:BeatBits] = tx_data_i[arb_core];
    arb_beats++;
    if (arb_beats == SlotBeats) begin
      arb_open = 0;
      fe_take_decisions(arb_cell);
    end
  endfunction

  function automatic bit in_window(int slot, int from, int to);
    return from >= 0 && slot >= from && slot < to;
  endfunction

  function automatic bit selected(mqv_hdr_t hdr, hit_sel_e sel);
    case (sel)
      HitSingle: return hdr.sop && hdr.eop;
      HitMiddle: return !hdr.sop && !hdr.eop;
      HitFirst:  return hdr.sop && !hdr.eop;
      default:   return 1'b1;
    endcase
  endfunction

  function automatic void clear_output(int j);
    active[j]     = 0;
    beat_index[j] = 0;
    fate[j]       = FateDeliver;
    up_now[j]     = 1;
    link_down[j]  = 0;
    crc_run[j]    = 0;
    good_run[j]   = 0;
    rx_asleep[j]  = 0;
  endfunction

  // A link still asleep at the 80th slot start after its SLEEP cell goes
  // down as if rx_up had fallen (interface section 15.3)
  function automatic void rx_sleep_limit(int j);
    if (!rx_asleep[j] || slot_i < rx_sleep_slot[j] + RxSleepLimit) return;
    rx_asleep[j] = 0;
    good_run[j]  = 0;
    if (link_down[j]) return;
    fe_down_events[link_i][j]++;
    link_down[j] = 1;
    if (core_rst_ni[j]) crd_pair_down(j, (j - link_i + NumCores) % NumCores);
  endfunction

  // Cell start: choose its fate, then follow the receiver's link rules
  function automatic void start_cell(int j, beat_t beat0, int src, int tx_slot);
    mqv_hdr_t hdr;
    bit       is_data;
    bit       crc_ok;
    bit       forward;
    bit       maybe;
    bit       misrouted;
    bit       wake_low;
    int       dest;

    hdr       = mqv_hdr_t'(beat0[8*HdrBytes-1:0]);
    is_data   = (hdr.ctype == CellData);

    // A cell routed to the wrong core is lost to its own destination
    misrouted = int'(hdr.dst) != j;
    dest      = int'(hdr.dst);

    // Link state changes only between cells
    up_now[j] = !in_window(slot_i, fe_down_from[link_i][j], fe_down_to[link_i][j]);

    if (in_window(tx_slot, fe_txdrop_from[link_i][src], fe_txdrop_to[link_i][src])) begin
      fate[j] = FateDrop;
    end else if (in_window(slot_i, fe_drop_from[link_i][j], fe_drop_to[link_i][j])) begin
      fate[j] = FateDrop;
    end else if (is_data && fe_flow_drop[src][dest] > 0 &&
                 int'(hdr.port) == fe_flow_drop_port[src][dest] &&
                 int'(hdr.cls) == fe_flow_drop_cls[src][dest]) begin
      fe_flow_drop[src][dest]--;
      fate[j] = FateDrop;
    end else if (fe_corrupt_cells[link_i][j] > 0) begin
      fe_corrupt_cells[link_i][j]--;
      fate[j] = FateCorrupt;
    end else if (fe_truncate[link_i][j] > 0) begin
      fe_truncate[link_i][j]--;
      fate[j] = FateTruncate;
    end else if (is_data && fe_corrupt_data[link_i][j] > 0 && selected(
            hdr, fe_corrupt_sel[link_i][j]
        )) begin
      fe_corrupt_data[link_i][j]--;
      fate[j] = FateCorrupt;
    end else if (!is_data && fe_corrupt_idle[link_i][j] > 0) begin
      fe_corrupt_idle[link_i][j]--;
      fate[j] = FateCorrupt;
    end else if (fe_corrupt_ppm > 0 && $urandom_range(999_999, 0) < fe_corrupt_ppm) begin
      fate[j] = FateCorrupt;
    end else begin
      fate[j] = FateDeliver;
    end
    flip_bit[j] = $urandom_range(CellBits - 1, 0);

    // Receiver's view. A cell that ends a sleep is taken whatever rx_up
    // shows, and the link goes down after it (interface section 15.3).
    forward = 0;
    maybe = 0;
    wake_low = !up_now[j] && rx_asleep[j] && !link_down[j] && fate[j] == FateDeliver && !misrouted;
    if (!up_now[j]) begin
      if (!link_down[j]) begin
        fe_down_events[link_i][j]++;
        if (core_rst_ni[j]) crd_pair_down(j, (j - link_i + NumCores) % NumCores);
      end
      link_down[j] = 1;
      good_run[j]  = 0;
    end
    if (fate[j] != FateDrop) begin
      crc_ok = (fate[j] == FateDeliver);
      if (!crc_ok) fe_crc_bad[link_i][j]++;
      if (!up_now[j]) begin
        // PHY down: checked and counted, not toward UP_GOOD, and forwarded
        // only when it ends a sleep
        forward = wake_low;
      end else if (!crc_ok) begin
        crc_run[j]++;
        good_run[j] = 0;
        if (crc_run[j] >= rx_down_crc[j] && !link_down[j]) begin
          fe_down_events[link_i][j]++;
          link_down[j] = 1;
          if (core_rst_ni[j]) crd_pair_down(j, (j - link_i + NumCores) % NumCores);
        end
      end else begin
        crc_run[j] = 0;
        if (link_down[j]) begin
          good_run[j]++;
          if (good_run[j] >= rx_up_good[j]) begin
            link_down[j] = 0;
            maybe        = 1;
            if (core_rst_ni[j])
              crd_quiet_link_up(j, (j - link_i + NumCores) % NumCores, cycle_i + SlotBeats,
                                j == arb_core);
          end
        end else begin
          forward = !misrouted;
        end
      end
      // The core takes the last beat four cycles after this one
      if (crc_ok && !misrouted) begin
        rx_asleep[j]     = hdr.ctype == CellSleep;
        rx_sleep_slot[j] = int'((cycle_i + SlotBeats) / CyclesPerSlot);
      end
      if (crc_ok && !misrouted && is_data) fe_data_out[link_i][j]++;
      if (crc_ok && !misrouted && !is_data && hdr.ctype == CellIdle) fe_idle_out[link_i][j]++;
    end

    // IDLE and SLEEP cells carry a sequence report in eop, taken only on the
    // sender's static path, RX link 0 included
    if (forward && (hdr.ctype == CellIdle || hdr.ctype == CellSleep) && hdr.eop &&
        int'(hdr.src) == (j - link_i + NumCores) % NumCores)
      fe_report_fwd[int'(hdr.src)][j][int'({hdr.port, hdr.cls})]++;

    // RESTART is heard only on the sender's static path while the link is up
    if (hdr.ctype == CellRestart && !misrouted &&
        int'(hdr.src) == (j - link_i + NumCores) % NumCores) begin
      if (forward) begin
        fe_restart_heard[int'(hdr.src)][j]++;
        if (core_rst_ni[j]) crd_quiet_start(j, int'(hdr.src), cycle_i + SlotBeats);
      end else if (maybe) begin
        fe_restart_maybe[int'(hdr.src)][j]++;
      end
    end

    if (is_data) begin
      crd_arrive(src, dest, int'(hdr.port), int'(hdr.cls), forward, maybe && !misrouted);
      if (forward) fe_data_fwd[link_i][j]++;
      else if (maybe && !misrouted) begin
        fe_cells_maybe[link_i][j]++;
        fe_src_maybe[src][dest]++;
        sb_cell_hit(src, dest, int'(hdr.pair_seq), 1);
      end else begin
        fe_cells_hit[link_i][j]++;
        fe_src_hit[src][dest]++;
        sb_cell_hit(src, dest, int'(hdr.pair_seq), 0);
      end
    end
  endfunction

  initial begin
    rx_data_o  = '0;
    rx_sof_o   = '0;
    rx_valid_o = '0;
    rx_up_o    = '1;
    for (int j = 0; j < NumCores; j++) clear_output(j);
    fe_synced = 0;
    slot7     = 0;
    arb_open  = 0;
    arb_beats = 0;
  end

  always @(posedge clk_i) begin
    int    wr;
    int    rd;
    int    src;
    beat_t data;
    bit    sof;
    bit    valid;
    int    tx_slot;
    int    route;

    if (!fe_rst_ni) begin
      fe_synced = 0;
      arb_open  = 0;
      for (int k = 0; k < FeTableSlots; k++) fe_table[link_i][k] = StaticRoute;
    end else begin
      if (cycle_i % CyclesPerSlot == 0) fe_slot_start(int'(cycle_i / CyclesPerSlot));
      fe_arb_beat();
    end

    wr = int'(cycle_i % FabricDepth);
    for (int i = 0; i < NumCores; i++) begin
      ring_data[i][wr]  = tx_data_i[i];
      ring_sof[i][wr]   = tx_sof_i[i] && fe_rst_ni;
      ring_valid[i][wr] = tx_valid_i[i] && fe_rst_ni;
    end

    for (int j = 0; j < NumCores; j++) begin
      if (!fe_rst_ni) begin
        // Fabric reset empties every delay line
        for (int i = 0; i < NumCores; i++) ring_valid[i][wr] = 0;
        for (int k = 0; k < FabricDepth; k++) ring_valid[j][k] = 0;
        clear_output(j);
        rx_valid_o[j] <= 1'b0;
        rx_sof_o[j]   <= 1'b0;
        rx_up_o[j]    <= 1'b1;
        continue;
      end
      if (!core_rst_ni[j]) begin
        link_down[j]              = 0;
        rx_asleep[j]              = 0;
        crc_run[j]                = 0;
        good_run[j]               = 0;
        fe_data_out[link_i][j]    = 0;
        fe_data_fwd[link_i][j]    = 0;
        fe_idle_out[link_i][j]    = 0;
        fe_crc_bad[link_i][j]     = 0;
        fe_down_events[link_i][j] = 0;
        fe_cells_hit[link_i][j]   = 0;
        fe_cells_maybe[link_i][j] = 0;
        for (int i = 0; i < NumCores; i++) begin
          fe_src_hit[i][j]       = 0;
          fe_src_maybe[i][j]     = 0;
          fe_restart_heard[i][j] = 0;
          fe_restart_maybe[i][j] = 0;
          for (int e = 0; e < 32; e++) fe_report_fwd[i][j][e] = 0;
        end
      end

      if (core_rst_ni[j] && cycle_i % CyclesPerSlot == 0) rx_sleep_limit(j);

      // Input by the route of the slot in which the beat was sent
      tx_slot = int'((cycle_i - (fe_first_hop_slots * CyclesPerSlot + fe_second_hop[link_i][j]) + 1) /
                     CyclesPerSlot);
      route = fe_route_of(link_i, tx_slot);
      src = (route < 0) ? (j - link_i + NumCores) % NumCores : (j - route + NumCores) % NumCores;
      rd    = int'((cycle_i + FabricDepth - (fe_first_hop_slots * CyclesPerSlot + fe_second_hop[link_i][j]) + 1)
                   % FabricDepth);
      data = ring_data[src][rd];
      sof = ring_sof[src][rd];
      valid = ring_valid[src][rd];

      if (valid && sof) begin
        if (active[j] && beat_index[j] < SlotBeats)
          fail($sformatf("fabric %0d output %0d: cell cut short at the TX side", link_i, j));
        active[j]     = 1;
        beat_index[j] = 0;
        start_cell(j, data, src, tx_slot);
      end else if (!active[j]) begin
        // No cell on the wire: the link state may follow the window at once
        up_now[j] = !in_window(slot_i, fe_down_from[link_i][j], fe_down_to[link_i][j]);
      end

      if (active[j] && valid) begin
        case (fate[j])
          FateDrop: valid = 0;
          FateTruncate: if (beat_index[j] == SlotBeats - 1) valid = 0;
          FateCorrupt:
          if (flip_bit[j] / BeatBits == beat_index[j])
            data[flip_bit[j]%BeatBits] = ~data[flip_bit[j]%BeatBits];
          default: ;
        endcase
        beat_index[j]++;
        if (beat_index[j] == SlotBeats) active[j] = 0;
      end else if (active[j]) begin
        active[j] = 0;
      end

      rx_data_o[j]  <= data;
      rx_sof_o[j]   <= sof && valid;
      rx_valid_o[j] <= valid;
      rx_up_o[j]    <= up_now[j];
    end
  end

endmodule
