// ============================================================================
// mqv_arb_engine.sv : row matrix, diagonal detection and discharge orders
// ============================================================================

module mqv_arb_engine
  import mqv_pkg::*;
#(
    parameter mqv_cfg_t Cfg = MqvDefaultCfg
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  core_id_t                               core_id_i,
    input  logic                                   arbiter_en_i,
    input  logic                                   synced_i,
    input  slot_t                                  slot_i,
    input  logic           [             1:0]      phase_i,
    input  logic           [             6:0]      lead_i,
    input  logic           [             5:0]      spacing_i,
    input  logic           [             7:0]      row_age_i,
    input  logic           [Cfg.NumLinks-1:0]      hdr_valid_i,
    input  core_id_t       [Cfg.NumLinks-1:0]      hdr_src_i,
    input  logic           [Cfg.NumLinks-1:0][7:0] hdr_row_i,
    input  logic           [Cfg.NumLinks-1:0]      rx_up_i,
    input  logic           [Cfg.NumCores-1:0]      row_i,
    input  logic           [Cfg.NumLinks-1:0]      tx_enable_i,
    input  logic           [Cfg.NumLinks-1:0]      tx_awake_i,
    input  logic                                   tx_restart_i,
    input  logic           [Cfg.NumLinks-1:0]      row_clear_i,
    input  logic                                   copy_dis_i,
    output logic                                   own_valid_o,
    output target_t                                own_target_o,
    output mqv_dec_entry_t                         own_entry_o,
    output target_t                                next_target_o,
    output target_t                                hdr_target_o,
    output logic                                   order_o,
    output logic                                   full_o
);

  // ==========================================================================
  // Sizes and types
  // ==========================================================================

  localparam int unsigned NumLinks = Cfg.NumLinks;
  localparam int unsigned NumCores = Cfg.NumCores;
  localparam int unsigned NumShifts = NumCores;
  localparam int unsigned AgeBits = 9;
  localparam int unsigned QuietBits = 8;
  localparam int unsigned HistDepth = 3;
  localparam int unsigned TakeSlots = 2;
  localparam int unsigned QuietMargin = 4;
  localparam int unsigned MinSpacing = 2;
  localparam logic [6:0] ResetLead = MqvRtCfgReset.arb_lead;

  typedef logic [NumCores-1:0] row_t;
  typedef logic [AgeBits-1:0] age_t;
  typedef logic [QuietBits-1:0] quiet_t;
  typedef logic [2:0] shift_t;

  // One decision of the history, newest at index 0
  typedef struct packed {
    logic    discharge;
    shift_t  shift;
    target_t target;
  } decision_t;

  function automatic logic diagonal_full(input row_t [NumCores-1:0] matrix, input shift_t shift);
    logic full = 1'b1;
    for (int x = 0; x < NumCores; x++) begin
      full &= matrix[x][core_id_t'(x)+core_id_t'(shift)];
    end
    return full;
  endfunction

  // ==========================================================================
  // Slot phases
  // ==========================================================================

  logic slot_start;
  logic slot_end;
  logic snapshot;
  logic screen;

  assign slot_start = synced_i && (phase_i == 2'd0);
  assign snapshot   = synced_i && (phase_i == 2'd1);
  assign screen     = synced_i && (phase_i == 2'd2);
  assign slot_end   = synced_i && (phase_i == 2'd3);

  // ==========================================================================
  // Rows from the static paths
  // ==========================================================================

  // Link r carries core (a - r) on its static path, so link 0 is the core's
  // own loop and is never used. A row is held until the slot end after its
  // arrival slot and read from the slot after that. A restart of the peer
  // forgets its row until a new header brings one.
  row_t [NumLinks-1:0] pend_row_q;
  logic [NumLinks-1:0] pend_valid_q;
  row_t [NumLinks-1:0] link_row_q;
  logic [NumLinks-1:0] link_have_q;
  age_t [NumLinks-1:0] link_age_q;
  row_t                own_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_row_q   <= '0;
      pend_valid_q <= '0;
    end else begin
      for (int r = 1; r < NumLinks; r++) begin
        if (row_clear_i[r]) begin
          pend_valid_q[r] <= 1'b0;
        end else if (hdr_valid_i[r] && hdr_src_i[r] == core_id_t'(core_id_i - core_id_t'(r))) begin
          pend_row_q[r]   <= hdr_row_i[r];
          pend_valid_q[r] <= 1'b1;
        end else if (slot_end) begin
          pend_valid_q[r] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_row_q  <= '0;
      link_have_q <= '0;
      link_age_q  <= '0;
      own_row_q   <= '0;
    end else begin
      for (int r = 1; r < NumLinks; r++) begin
        if (row_clear_i[r]) begin
          link_have_q[r] <= 1'b0;
        end else if (slot_end && pend_valid_q[r]) begin
          link_row_q[r]  <= pend_row_q[r];
          link_have_q[r] <= 1'b1;
          link_age_q[r]  <= age_t'(TakeSlots);
        end else if (slot_end && link_age_q[r] != '1) begin
          link_age_q[r] <= link_age_q[r] + age_t'(1);
        end
      end
      if (slot_end) begin
        own_row_q <= row_i;
      end
    end
  end

  // ==========================================================================
  // Quiet periods
  // ==========================================================================

  // The reset period counts from the first slot start (slot 1), which is why
  // it loads L + 3. A lead change is seen in phase 1, after the commit edge.
  logic         first_q;
  logic         enabled_q;
  quiet_t       quiet_q;
  logic   [6:0] lead_prev_q;
  quiet_t       quiet_left;
  quiet_t       quiet_start;
  quiet_t       quiet_lead;

  always_comb begin
    quiet_left  = (quiet_q != '0) ? quiet_q - quiet_t'(1) : '0;
    quiet_start = quiet_left;
    if (first_q) begin
      if (quiet_t'(lead_i) + quiet_t'(QuietMargin - 1) > quiet_start) begin
        quiet_start = quiet_t'(lead_i) + quiet_t'(QuietMargin - 1);
      end
    end else if (arbiter_en_i != enabled_q) begin
      if (quiet_t'(lead_i) + quiet_t'(QuietMargin) > quiet_start) begin
        quiet_start = quiet_t'(lead_i) + quiet_t'(QuietMargin);
      end
    end
    quiet_lead = (lead_i > lead_prev_q) ? quiet_t'(lead_i) : quiet_t'(lead_prev_q);
    quiet_lead = quiet_lead + quiet_t'(QuietMargin);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q     <= 1'b1;
      enabled_q   <= 1'b0;
      quiet_q     <= '0;
      lead_prev_q <= ResetLead;
    end else begin
      lead_prev_q <= lead_i;
      if (slot_start) begin
        first_q   <= 1'b0;
        enabled_q <= arbiter_en_i;
        quiet_q   <= quiet_start;
      end else if (lead_i != lead_prev_q && quiet_lead > quiet_q) begin
        quiet_q <= quiet_lead;
      end
    end
  end

  // ==========================================================================
  // Decision pipeline
  // ==========================================================================

  // Phase 1 takes the matrix and the target, phase 2 screens the shifts and
  // phase 3 picks by round robin. Nothing is ordered while a TX link of this
  // core is disabled or runs RESTART cells, which carry no decision fields,
  // because the fabric element behind it would never hear the decision.
  // Nothing is ordered either when slot t + 2 is a discharge slot, so that
  // the first copy reaches every core and fabric element and a reset of this
  // core never leaves a decision with the elements alone. The own table and
  // the history take the decision at the end of phase 3, so it is in the
  // table from slot t + 1.
  row_t      [ NumCores-1:0] matrix_q;
  slot_t                     target_q;
  logic                      decide_q;
  logic      [NumShifts-1:0] cand_q;
  decision_t [HistDepth-1:0] hist_q;
  slot_t     [NumShifts-1:0] last_q;
  logic      [NumShifts-1:0] last_valid_q;
  shift_t                    pointer_q;
  logic      [          5:0] spacing;
  logic      [NumShifts-1:0] full;
  logic      [NumShifts-1:0] spaced_out;
  logic                      three_in_row;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decide_q <= 1'b0;
    end else if (phase_i == 2'd0) begin
      decide_q <= synced_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      matrix_q <= '0;
      target_q <= '0;
    end else if (snapshot) begin
      for (int x = 0; x < NumCores; x++) begin
        link_id_t r;
        r = link_id_t'(core_id_i - core_id_t'(x));
        if (r == '0) begin
          matrix_q[x] <= own_row_q;
        end else if (link_have_q[r] && !row_clear_i[r] && rx_up_i[r] &&
                     link_age_q[r] <= age_t'(row_age_i)) begin
          matrix_q[x] <= link_row_q[r];
        end else begin
          matrix_q[x] <= '0;
        end
      end
      target_q <= slot_i + slot_t'(lead_i);
    end else begin
      for (int r = 1; r < NumLinks; r++) begin
        if (row_clear_i[r]) begin
          matrix_q[core_id_t'(core_id_i-core_id_t'(r))] <= '0;
        end
      end
    end
  end

  assign spacing = (spacing_i < 6'(MinSpacing)) ? 6'(MinSpacing) : spacing_i;

  always_comb begin
    for (int s = 0; s < NumShifts; s++) begin
      slot_t distance;
      distance      = target_q - last_q[s];
      full[s]       = diagonal_full(matrix_q, shift_t'(s));
      spaced_out[s] = last_valid_q[s] && (distance != '0) && (distance <= slot_t'(spacing));
    end
    three_in_row = 1'b1;
    for (int k = 0; k < HistDepth; k++) begin
      three_in_row &= hist_q[k].discharge &&
          (hist_q[k].target == target_t'(target_q) - target_t'(k + 1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_q <= '0;
    end else if (screen) begin
      if (decide_q && enabled_q && quiet_q == '0 && !three_in_row && (&tx_enable_i) &&
          (&tx_awake_i) && !tx_restart_i && !copy_dis_i) begin
        cand_q <= full & ~spaced_out;
      end else begin
        cand_q <= '0;
      end
    end
  end

  // Round robin from the pointer
  logic   order;
  shift_t order_shift;

  always_comb begin
    order       = 1'b0;
    order_shift = pointer_q;
    for (int k = 0; k < NumShifts; k++) begin
      if (!order && cand_q[pointer_q+shift_t'(k)]) begin
        order       = 1'b1;
        order_shift = pointer_q + shift_t'(k);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q    <= '0;
      last_q       <= '0;
      last_valid_q <= '0;
    end else if (slot_end && order) begin
      pointer_q                 <= order_shift + shift_t'(1);
      last_q[order_shift]       <= target_q;
      last_valid_q[order_shift] <= 1'b1;
    end
  end

  assign own_valid_o           = slot_end && order;
  assign own_target_o          = target_t'(target_q);
  assign own_entry_o.discharge = 1'b1;
  assign own_entry_o.shift     = order_shift;
  assign order_o               = own_valid_o;

  // A full shift keeps every TX link awake, and wakes a sleeping one first.
  // The strap is taken as it is, because a wake that leads or trails the
  // slot-aligned enable by a slot only keeps the links awake, while the
  // order screen above waits for every link to be awake.
  assign full_o                = arbiter_en_i && (|full);

  // ==========================================================================
  // Decision history and header target
  // ==========================================================================

  // The header sent in slot d names target d + L - 2 with the lead of slot
  // d - 5, so the decisions made before a lead change keep their four copies.
  // It is formed at the end of slot d - 2; the entries come from the table.
  logic      [HistDepth-1:0][6:0] lead_hist_q;
  target_t                        hdr_target_q;
  decision_t                      made;

  assign made.discharge = order;
  assign made.shift     = order_shift;
  assign made.target    = target_t'(target_q);

  assign next_target_o  = slot_i[TargetBits-1:0] + target_t'(lead_hist_q[HistDepth-1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_q       <= '0;
      lead_hist_q  <= {HistDepth{ResetLead}};
      hdr_target_q <= '0;
    end else if (slot_end) begin
      hist_q       <= {hist_q[HistDepth-2:0], made};
      lead_hist_q  <= {lead_hist_q[HistDepth-2:0], lead_i};
      hdr_target_q <= next_target_o;
    end
  end

  assign hdr_target_o = hdr_target_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (NumCores == 8 && NumLinks == 8)
    else $fatal(1, "the matrix and header are sized for eight cores");
  end

  // Single clocked expressions so that the formal run reuses them
  a_order_on_full_diagonal :
  assert property (@(posedge clk_i) !rst_ni || !own_valid_o || diagonal_full(
      matrix_q, order_shift
  ));

  a_never_four_in_row :
  assert property (@(posedge clk_i) !rst_ni || !own_valid_o || !(
      hist_q[0].discharge && hist_q[1].discharge && hist_q[2].discharge &&
      hist_q[0].target == own_target_o - target_t'(1) &&
      hist_q[1].target == own_target_o - target_t'(2) &&
      hist_q[2].target == own_target_o - target_t'(3)));

  a_quiet_orders_nothing :
  assert property (@(posedge clk_i) !rst_ni || !own_valid_o || (quiet_q == '0 && enabled_q));

  // Every copy of an order needs all eight links
  a_order_all_links :
  assert property (@(posedge clk_i) !rst_ni || !own_valid_o || (&tx_enable_i));

  a_order_links_awake :
  assert property (@(posedge clk_i) !rst_ni || !own_valid_o || $past(&tx_awake_i));

  // The first copy leaves in a static slot
  a_first_copy_static :
  assert property (@(posedge clk_i) !rst_ni || !own_valid_o || !copy_dis_i);

  a_spacing_kept :
  assert property (@(posedge clk_i) !rst_ni || !own_valid_o || !spaced_out[order_shift]);

  a_order_once_per_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_o |-> phase_i == 2'd3);

  a_header_newest_target :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_end && lead_hist_q == {HistDepth{lead_i}} |-> next_target_o == target_t'(target_q));
`endif

endmodule
