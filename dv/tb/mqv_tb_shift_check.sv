// ============================================================================
// mqv_tb_shift_check.sv : same-shift check of cores and fabric elements
// ============================================================================

module mqv_tb_shift_check
  import mqv_pkg::*;
  import mqv_tb_pkg::*;
  import mqv_tb_dis_pkg::*;
(
    input logic                                      clk_i,
    input int                                        slot_i,
    input int                                        phase_i,
    input logic                                      slot_sync_i,
    input logic [NumCores-1:0]                       core_rst_ni,
    input logic [NumCores-1:0][NumLinks-1:0][511:0] tx_data_i,
    input logic [NumCores-1:0][NumLinks-1:0]         tx_sof_i,
    input logic [NumCores-1:0][NumLinks-1:0]         tx_valid_i
);

  /* verilator no_inline_module */

  mqv_hdr_t            hdr     [NumCores][NumLinks];
  bit                  have    [NumCores][NumLinks];
  logic [NumCores-1:0] rst_prev;
  logic [NumCores-1:0] wait_sync;
  int                  shown;

  initial begin
    rst_prev  = '0;
    wait_sync = '0;
    shown     = 0;
  end

  // Every fabric element must route the slot alike, and every cell must
  // carry the destination that its element connects it to.
  function automatic void check_slot(int slot);
    int          route    [NumLinks];
    bit          agree;
    bit          good;
    int          expected;
    int          count;
    bit          all_static;
    bit          all_same;
    int          first_shift;
    logic [ 7:0] row;
    logic [23:0] dec;
    logic [ 7:0] sent;
    logic [ 7:0] awake;
    bit          sleep_cell;

    good  = 1;
    agree = 1;
    for (int r = 0; r < NumLinks; r++) begin
      route[r] = fe_route_of(r, slot);
      if (route[r] != route[0]) agree = 0;
    end
    if (!agree) begin
      shift_fe_disagree++;
      good  = 0;
      shown = fail_few(shown, $sformatf(
                       "slot %0d: fabric elements apply different routes (%0d %0d %0d %0d %0d %0d %0d %0d, -1 static)",
                       slot, route[0], route[1], route[2], route[3], route[4], route[5], route[6], route[7]));
    end else if (route[0] >= 0) begin
      shift_fe_dis_slots++;
      shift_fe_dis_by[route[0]]++;
      fe_dis_list.push_back(slot);
    end

    for (int c = 0; c < NumCores; c++) begin
      sleep_cell = 0;
      for (int l = 0; l < NumLinks; l++) begin
        sent[l]  = have[c][l];
        awake[l] = have[c][l] && (hdr[c][l].ctype == CellData || hdr[c][l].ctype == CellIdle);
        if (have[c][l] && hdr[c][l].ctype == CellSleep) sleep_cell = 1;
      end
      dis_note_links(c, slot, sent, awake, sleep_cell);

      count       = 0;
      all_static  = 1;
      all_same    = 1;
      first_shift = 0;
      row         = '0;
      dec         = '0;
      for (int l = 0; l < NumLinks; l++) begin
        if (!have[c][l]) continue;
        expected = (c + ((route[l] < 0) ? l : route[l])) % NumCores;
        if (int'(hdr[c][l].dst) != expected) begin
          shift_bad_dst++;
          good  = 0;
          shown = fail_few(shown, $sformatf(
                           "slot %0d: core %0d link %0d sends dst %0d, FE(%0d) connects it to %0d",
                           slot, c, l, hdr[c][l].dst, l, expected));
        end
        if (int'(hdr[c][l].dst) != (c + l) % NumCores) all_static = 0;

        // A RESTART cell carries no row or decision fields
        if (hdr[c][l].ctype == CellRestart) continue;
        if (count == 0) begin
          first_shift = (int'(hdr[c][l].dst) - c + NumCores) % NumCores;
          row         = hdr[c][l].row;
          dec         = {hdr[c][l].dec_entry, hdr[c][l].dec_target, hdr[c][l].dec_arbiter};
        end else begin
          if ((int'(hdr[c][l].dst) - c + NumCores) % NumCores != first_shift) all_same = 0;
          if (hdr[c][l].row != row ||
              {hdr[c][l].dec_entry, hdr[c][l].dec_target, hdr[c][l].dec_arbiter} != dec) begin
            good  = 0;
            shown = fail_few(shown, $sformatf(
                             "slot %0d: core %0d sends different row or decision fields on its links",
                             slot, c));
          end
        end
        count++;
      end
      if (count == 0) continue;

      if (c != arb_core && dec != '0) begin
        good  = 0;
        shown = fail_few(shown, $sformatf(
                         "slot %0d: core %0d is not the arbiter but sends decision bits %06h",
                         slot, c, dec));
      end
      if (row != '0 || dec != '0) rtl_built = 1;
      obs_row[c][slot] = row;
      if (count < 2) obs_route[c][slot] = UnknownRoute;
      else if (all_static) obs_route[c][slot] = StaticRoute;
      else if (all_same) obs_route[c][slot] = first_shift;
      else obs_route[c][slot] = MixedRoute;
      if (c == arb_core) obs_dec[slot] = dec;
    end

    shift_slots++;
    if (good) n_pass++;
  endfunction

  always @(posedge clk_i) begin
    // Release and first sync pulse of each core
    for (int c = 0; c < NumCores; c++) begin
      if (core_rst_ni[c] && !rst_prev[c]) begin
        release_slot[c] = slot_i;
        wait_sync[c]    = 1'b1;
      end
      if (!core_rst_ni[c]) wait_sync[c] = 1'b0;
      if (core_rst_ni[c] && wait_sync[c] && slot_sync_i) begin
        sync_slot[c] = slot_i;
        wait_sync[c] = 1'b0;
      end
    end
    rst_prev = core_rst_ni;

    // Headers at phase 0, checked one edge later, after the elements
    // have fixed their route for the slot
    if (phase_i == 0) begin
      for (int c = 0; c < NumCores; c++) begin
        for (int l = 0; l < NumLinks; l++) begin
          have[c][l] = core_rst_ni[c] && tx_valid_i[c][l] && tx_sof_i[c][l];
          hdr[c][l]  = mqv_hdr_t'(tx_data_i[c][l][8*HdrBytes-1:0]);
        end
      end
    end else if (phase_i == 1) begin
      check_slot(slot_i);
    end
  end

endmodule
