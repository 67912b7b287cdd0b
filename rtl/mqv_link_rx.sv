// ============================================================================
// mqv_link_rx.sv : fabric RX link, framing, CRC and cell checks
// ============================================================================

module mqv_link_rx
  import mqv_pkg::*;
#(
    parameter mqv_pkg::mqv_cfg_t Cfg = mqv_pkg::MqvDefaultCfg
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               clk_hold_i,
    input  core_id_t           core_id_i,
    input  link_id_t           link_i,
    input  logic         [3:0] down_crc_i,
    input  logic         [3:0] up_good_i,
    input  beat_t              lnk_data_i,
    input  logic               lnk_sof_i,
    input  logic               lnk_valid_i,
    input  logic               lnk_up_i,
    input  logic               asleep_i,
    input  logic               silent_down_i,
    output logic               rx_valid_o,
    output mqv_rx_cell_t       rx_o,
    output logic               rx_hdr_valid_o,
    output logic               up_o,
    output logic               cells_rx_o,
    output logic               idle_rx_o,
    output logic               crc_err_o,
    output logic               misroute_o,
    output logic               down_o,
    output logic               restart_o,
    output logic               up_rise_o,
    output logic               good_o,
    output logic               sleep_rx_o
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  localparam int unsigned HdrBits = HdrBytes * 8;
  localparam int unsigned BodyBits = HdrBits + PayloadBits;
  localparam int unsigned HeadBits = (SlotBeats - 1) * BeatBits;
  localparam int unsigned TailBits = BodyBits - HeadBits;
  localparam int unsigned RunW = 4;
  localparam int unsigned TrailCycles = 3;

  localparam logic [31:0] CrcInit = 32'hFFFFFFFF;

  // Register left by a whole cell whose bytes 252 to 255 hold its CRC
  localparam logic [31:0] CrcResidue = 32'hDEBB20E3;

  typedef logic [1:0] beat_idx_t;
  typedef logic [RunW-1:0] run_t;
  typedef logic [BodyBits-1:0] body_t;

  // ==========================================================================
  // Signals
  // ==========================================================================

  beat_t                          in_data_q;
  logic                           in_sof_q;
  logic                           in_valid_q;
  logic                           in_up_q;

  logic                           in_cell_q;
  beat_idx_t                      next_idx_q;
  beat_idx_t                      beat_idx;
  logic                           accept;
  logic                           first;
  logic                           last;
  logic                           frame_err;

  logic         [           31:0] crc_q;
  logic         [           31:0] crc_in;
  logic         [           31:0] crc_next;
  beat_t        [  SlotBeats-2:0] head_q;
  body_t                          body_q;
  logic                           check_q;
  logic                           cell_up_q;
  logic                           cell_asleep_q;

  mqv_rx_cell_t                   rx_cell;
  logic                           crc_ok;
  logic                           dst_ok;
  logic                           crc_bad;
  logic                           crc_good;
  logic                           wake_low;
  logic                           forward;
  logic                           static_src;

  logic                           up_q;
  logic                           up_d;
  run_t                           err_run_q;
  run_t                           err_run_d;
  run_t                           good_run_q;
  run_t                           good_run_d;
  run_t                           down_thresh;
  run_t                           up_thresh;

  logic                           rx_valid_q;
  logic                           rx_hdr_valid_q;
  logic                           cells_q;
  logic                           idle_q;
  logic                           crc_err_q;
  logic                           misroute_q;
  logic                           down_q;
  logic                           restart_q;
  logic                           up_rise_q;
  logic                           good_q;
  logic                           sleep_rx_q;

  logic                           run_q;
  logic         [TrailCycles-1:0] valid_hist_q;
  logic                           gate_en;
  logic                           gated_clk;

  function automatic run_t run_inc(run_t run);
    return (run == '1) ? run : run + run_t'(1);
  endfunction

  // ==========================================================================
  // Clock gate
  // ==========================================================================

  // The PHY up flag, the link state and its down and rise events stay on the
  // free clock, so the sleep limit takes the link down with the gate closed.
  // The rest opens on a valid beat at the port and stays open for the three
  // cycles that the last beat needs to reach the checks and outputs.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q        <= 1'b0;
      valid_hist_q <= '0;
    end else begin
      run_q        <= 1'b1;
      valid_hist_q <= {valid_hist_q[TrailCycles-2:0], lnk_valid_i};
    end
  end

  // lnk_valid_i reaches the gate latch without a register, so the first beat
  // of a cell that ends a sleep is taken at the next edge. Its input delay
  // must leave the latch setup time before the rising edge.
  assign gate_en = !run_q || clk_hold_i || !asleep_i || lnk_valid_i || (|valid_hist_q);

  mqv_clock_gate u_gate (
      .clk_i    (clk_i),
      .en_i     (gate_en),
      .test_en_i(1'b0),
      .clk_o    (gated_clk)
  );

  // ==========================================================================
  // Input register
  // ==========================================================================

  always_ff @(posedge gated_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      in_data_q  <= '0;
      in_sof_q   <= 1'b0;
      in_valid_q <= 1'b0;
    end else begin
      in_data_q  <= lnk_data_i;
      in_sof_q   <= lnk_sof_i;
      in_valid_q <= lnk_valid_i;
    end
  end

  // The PHY up flag resets high, as the link does, so that a link whose PHY is
  // up never reports a down in the first cycle after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_up_q <= 1'b1;
    end else begin
      in_up_q <= lnk_up_i;
    end
  end

  // ==========================================================================
  // Framing
  // ==========================================================================

  // A sof inside a cell, or a gap inside a cell, loses the partial cell as
  // one CRC error. A valid beat outside a cell without sof is ignored.
  always_comb begin
    accept    = 1'b0;
    first     = 1'b0;
    frame_err = 1'b0;
    beat_idx  = next_idx_q;
    if (in_valid_q && in_sof_q) begin
      accept    = 1'b1;
      first     = 1'b1;
      frame_err = in_cell_q;
      beat_idx  = '0;
    end else if (in_valid_q && in_cell_q) begin
      accept = 1'b1;
    end else if (!in_valid_q && in_cell_q) begin
      frame_err = 1'b1;
    end
    last = accept && (beat_idx == beat_idx_t'(SlotBeats - 1));
  end

  always_ff @(posedge gated_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      in_cell_q  <= 1'b0;
      next_idx_q <= '0;
    end else begin
      if (accept) begin
        in_cell_q  <= !last;
        next_idx_q <= beat_idx + beat_idx_t'(1);
      end else if (frame_err) begin
        in_cell_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // CRC and capture
  // ==========================================================================

  assign crc_in = first ? CrcInit : crc_q;

  mqv_crc32_step #(
      .DataBits(BeatBits),
      .ZeroBits(0)
  ) u_crc_step (
      .crc_i (crc_in),
      .data_i(in_data_q),
      .crc_o (crc_next)
  );

  always_ff @(posedge gated_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q         <= '0;
      head_q        <= '0;
      body_q        <= '0;
      check_q       <= 1'b0;
      cell_up_q     <= 1'b1;
      cell_asleep_q <= 1'b0;
    end else begin
      check_q <= last;
      if (accept) begin
        crc_q <= crc_next;
        if (!last) begin
          head_q[beat_idx] <= in_data_q;
        end
      end
      if (last) begin
        body_q        <= {in_data_q[TailBits-1:0], head_q};
        cell_up_q     <= in_up_q;
        cell_asleep_q <= asleep_i;
      end
    end
  end

  // ==========================================================================
  // Cell checks
  // ==========================================================================

  assign rx_cell.hdr  = mqv_hdr_t'(body_q[HdrBits-1:0]);
  assign rx_cell.data = body_q[BodyBits-1:HdrBits];
  assign crc_ok    = (crc_q == CrcResidue);
  assign dst_ok    = (rx_cell.hdr.dst == core_id_i);
  assign crc_bad  = (check_q && !crc_ok) || frame_err;
  assign crc_good = check_q && crc_ok;

  // The PHY flag is the one of the cell's last beat, because the check comes
  // two cycles later, when the flag may already belong to the next cell
  assign forward  = crc_good && dst_ok && up_q && (cell_up_q || cell_asleep_q);

  // A cell that ends a sleep is taken, but a low PHY flag with its last beat
  // then counts as a PHY down. A SLEEP cell ends one sleep and starts the
  // next, so the flag would otherwise never be seen.
  assign wake_low = crc_good && dst_ok && cell_asleep_q && !cell_up_q;

  // A RESTART cell counts only from the core on this link's static path
  assign static_src = (rx_cell.hdr.src == core_id_t'(core_id_i - core_id_t'(link_i)));

  // ==========================================================================
  // Link state
  // ==========================================================================

  assign down_thresh = (down_crc_i == '0) ? run_t'(1) : run_t'(down_crc_i);
  assign up_thresh   = (up_good_i == '0) ? run_t'(1) : run_t'(up_good_i);

  always_comb begin
    up_d       = up_q;
    err_run_d  = err_run_q;
    good_run_d = good_run_q;
    if (crc_bad) begin
      err_run_d  = run_inc(err_run_q);
      good_run_d = '0;
    end else if (crc_good) begin
      err_run_d  = '0;
      good_run_d = run_inc(good_run_q);
    end
    // A sleeping peer lets its PHY power down, so only the silence limit or
    // a cell that ends the sleep with the flag low takes the link down
    // while asleep
    if (silent_down_i || (!in_up_q && !asleep_i) || wake_low) begin
      up_d       = 1'b0;
      good_run_d = '0;
    end else if (crc_bad && err_run_d >= down_thresh) begin
      up_d = 1'b0;
    end else if (crc_good && good_run_d >= up_thresh) begin
      up_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_q       <= 1'b1;
      err_run_q  <= '0;
      good_run_q <= '0;
    end else begin
      up_q       <= up_d;
      err_run_q  <= err_run_d;
      good_run_q <= good_run_d;
    end
  end

  // ==========================================================================
  // Outputs and counters
  // ==========================================================================

  always_ff @(posedge gated_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_valid_q     <= 1'b0;
      rx_hdr_valid_q <= 1'b0;
      cells_q        <= 1'b0;
      idle_q         <= 1'b0;
      crc_err_q      <= 1'b0;
      misroute_q     <= 1'b0;
      restart_q      <= 1'b0;
      good_q         <= 1'b0;
      sleep_rx_q     <= 1'b0;
    end else begin
      rx_valid_q     <= forward && (rx_cell.hdr.ctype == CellData);
      rx_hdr_valid_q <= forward;
      cells_q        <= crc_good && dst_ok && (rx_cell.hdr.ctype == CellData);
      idle_q         <= crc_good && dst_ok && (rx_cell.hdr.ctype == CellIdle);
      crc_err_q      <= crc_bad;
      misroute_q     <= crc_good && !dst_ok;
      restart_q      <= forward && static_src && (rx_cell.hdr.ctype == CellRestart);
      good_q         <= crc_good && dst_ok;
      sleep_rx_q     <= crc_good && dst_ok && (rx_cell.hdr.ctype == CellSleep);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      down_q    <= 1'b0;
      up_rise_q <= 1'b0;
    end else begin
      down_q    <= up_q && !up_d;
      up_rise_q <= !up_q && up_d;
    end
  end

  assign rx_valid_o     = rx_valid_q;
  assign rx_hdr_valid_o = rx_hdr_valid_q;
  assign rx_o           = rx_cell;
  assign up_o           = up_q;
  assign cells_rx_o     = cells_q;
  assign idle_rx_o      = idle_q;
  assign crc_err_o      = crc_err_q;
  assign misroute_o     = misroute_q;
  assign down_o         = down_q;
  assign restart_o      = restart_q;
  assign up_rise_o      = up_rise_q;
  assign good_o         = good_q;
  assign sleep_rx_o     = sleep_rx_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (TailBits + 32 == BeatBits && SlotBeats == 4)
    else $fatal(1, "cell layout does not match the beat width");
    assert (Cfg.NumCores == 2 ** $bits(core_id_t))
    else $fatal(1, "the dst check needs a core count that fills core_id_t");
  end

  a_one_error_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(check_q && frame_err));

  a_beat_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_cell_q |-> next_idx_q != '0);

  a_rx_valid_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rx_valid_o |-> rx_hdr_valid_o && rx_o.hdr.ctype == CellData && rx_o.hdr.dst == core_id_i);

  a_rx_rate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rx_valid_o |=> !rx_valid_o ##1 !rx_valid_o ##1 !rx_valid_o);

  a_hdr_rate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rx_hdr_valid_o |=> !rx_hdr_valid_o ##1 !rx_hdr_valid_o ##1 !rx_hdr_valid_o);

  a_restart_heard :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    restart_o |-> rx_hdr_valid_o && rx_o.hdr.ctype == CellRestart);

  a_rise_to_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni) up_rise_o |-> up_o);

  // A closed gate holds no beat, cell or event in the gated part
  a_gate_closed_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !gate_en |-> !in_valid_q && !in_cell_q && !check_q && !rx_hdr_valid_q && !cells_q &&
      !idle_q && !crc_err_q && !misroute_q && !good_q && !sleep_rx_q);

  a_down_from_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni) down_o |-> !up_o);

  a_wake_low_down :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wake_low |=> !up_o);
`endif

endmodule
