// ============================================================================
// mqv_credit.sv : per-VOQ credit counts, requests and grant intake
// ============================================================================

module mqv_credit
  import mqv_pkg::*;
#(
    parameter mqv_cfg_t Cfg = MqvDefaultCfg,
    localparam int unsigned EnqLanes = 2,
    localparam int unsigned NumCores = Cfg.NumCores,
    localparam int unsigned NumLinks = Cfg.NumLinks,
    localparam int unsigned CountBits = $clog2(Cfg.IbufCells) + 1
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the window and CTRL_WAIT are read here
    input  mqv_credit_cfg_t                               ccfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  core_id_t                                      core_id_i,
    input  logic                                          slot_start_i,
    // Appends and picks
    input  logic            [EnqLanes-1:0]                enq_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Channel and arrival slot of an append are not needed
    input  mqv_enq_ev_t     [EnqLanes-1:0]                enq_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            [NumCores-1:0]                pick_valid_i,
    input  mqv_voq_t        [NumCores-1:0]                pick_i,
    // Grant intake
    input  logic            [NumLinks-1:0]                rx_hdr_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only src and the grant field of a header are read
    input  mqv_hdr_t        [NumLinks-1:0]                rx_hdr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  mqv_credit_msg_t                               int_gnt_i,
    // Per-peer restart
    input  logic            [NumCores-1:0]                peer_restart_i,
    input  logic            [NumCores-1:0]                peer_quiet_i,
    // Request fields, one per destination
    output mqv_credit_msg_t [NumCores-1:0]                req_o,
    input  logic            [NumCores-1:0]                tx_sent_i,
    output logic            [NumCores-1:0]                wake_o,
    // Balances
    output logic            [ NumVoqs-1:0][CountBits-1:0] balance_o,
    output mqv_credit_ev_t                                ev_o
);

  localparam int unsigned VoqBits = $clog2(NumVoqs);
  localparam int unsigned CellsBits = $bits(enq_i[0].cells);

  typedef logic [CountBits-1:0] count_t;
  typedef logic [CreditCountBits-1:0] msg_count_t;
  typedef logic [CreditEntryBits-1:0] entry_t;

  // ==========================================================================
  // Tables
  // ==========================================================================

  count_t     [ NumVoqs-1:0]                waiting_q;
  count_t     [ NumVoqs-1:0]                balance_q;
  msg_count_t [ NumVoqs-1:0]                granted_q;
  msg_count_t [ NumVoqs-1:0]                sent_q;
  logic       [ NumVoqs-1:0]                mark_q;

  // ==========================================================================
  // Event register
  // ==========================================================================

  logic       [EnqLanes-1:0]                enq_valid_q;
  logic       [EnqLanes-1:0][  VoqBits-1:0] enq_voq_q;
  logic       [EnqLanes-1:0][CellsBits-1:0] enq_cells_q;
  logic       [NumCores-1:0]                pick_valid_q;
  entry_t     [NumCores-1:0]                pick_entry_q;
  logic       [NumCores-1:0]                gnt_take_q;
  logic       [NumCores-1:0]                gnt_stale_q;
  entry_t     [NumCores-1:0]                gnt_entry_q;
  msg_count_t [NumCores-1:0]                gnt_count_q;
  msg_count_t [NumCores-1:0]                gnt_delta_q;

  logic       [NumCores-1:0]                gnt_valid_d;
  entry_t     [NumCores-1:0]                gnt_entry_d;
  msg_count_t [NumCores-1:0]                gnt_count_d;
  msg_count_t [NumCores-1:0]                gnt_delta_d;

  // Group g hears its OM on the static path, RX link (i - g) mod 8, or
  // internally when g is this core. Nothing is heard from a peer in its
  // restart or quiet period.
  logic       [NumCores-1:0]                peer_held;
  logic       [NumCores-1:0]                held_q;

  assign peer_held = peer_restart_i | peer_quiet_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= peer_held;
    end
  end

  always_comb begin
    for (int unsigned g = 0; g < NumCores; g++) begin
      link_id_t link;
      link = link_id_t'(core_id_i - core_id_t'(g));
      if (core_id_t'(g) == core_id_i) begin
        gnt_valid_d[g] = slot_start_i && int_gnt_i.valid;
        gnt_entry_d[g] = int_gnt_i.entry;
        gnt_count_d[g] = int_gnt_i.count;
      end else begin
        gnt_valid_d[g] = rx_hdr_valid_i[link] && rx_hdr_i[link].gnt_valid
            && (rx_hdr_i[link].src == core_id_t'(g));
        gnt_entry_d[g] = rx_hdr_i[link].gnt_flow;
        gnt_count_d[g] = rx_hdr_i[link].gnt_count;
      end
      gnt_valid_d[g] = gnt_valid_d[g] && !peer_held[g];
      // A group takes at most one grant in four cycles, so the table already
      // holds the previous one when this difference is formed.
      gnt_delta_d[g] = gnt_count_d[g] - granted_q[{core_id_t'(g), gnt_entry_d[g]}];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enq_valid_q  <= '0;
      enq_voq_q    <= '0;
      enq_cells_q  <= '0;
      pick_valid_q <= '0;
      pick_entry_q <= '0;
      gnt_take_q   <= '0;
      gnt_stale_q  <= '0;
      gnt_entry_q  <= '0;
      gnt_count_q  <= '0;
      gnt_delta_q  <= '0;
    end else begin
      for (int unsigned l = 0; l < EnqLanes; l++) begin
        enq_valid_q[l] <= enq_valid_i[l];
        enq_voq_q[l]   <= voq_index(enq_i[l].voq);
        enq_cells_q[l] <= enq_i[l].cells;
      end
      for (int unsigned g = 0; g < NumCores; g++) begin
        pick_valid_q[g] <= pick_valid_i[g];
        pick_entry_q[g] <= {pick_i[g].port, pick_i[g].cls};
        gnt_take_q[g]   <= gnt_valid_d[g] && (gnt_delta_d[g] != '0) && !gnt_delta_d[g][6];
        gnt_stale_q[g]  <= gnt_valid_d[g] && gnt_delta_d[g][6];
        gnt_entry_q[g]  <= gnt_entry_d[g];
        gnt_count_q[g]  <= gnt_count_d[g];
        gnt_delta_q[g]  <= gnt_delta_d[g];
      end
    end
  end

  // ==========================================================================
  // Table update
  // ==========================================================================

  count_t     [NumVoqs-1:0] waiting_d;
  count_t     [NumVoqs-1:0] balance_d;
  msg_count_t [NumVoqs-1:0] granted_d;
  logic       [NumVoqs-1:0] wrap;

  always_comb begin
    for (int unsigned v = 0; v < NumVoqs; v++) begin
      int unsigned g;
      entry_t      e;
      count_t      added;
      logic        picked;
      logic        taken;
      g     = v / PairEntries;
      e     = entry_t'(v % PairEntries);
      added = '0;
      for (int unsigned l = 0; l < EnqLanes; l++) begin
        if (enq_valid_q[l] && enq_voq_q[l] == VoqBits'(v)) begin
          added = added + count_t'(enq_cells_q[l]);
        end
      end
      picked = pick_valid_q[g] && (pick_entry_q[g] == e);
      taken = gnt_take_q[g] && (gnt_entry_q[g] == e);
      waiting_d[v] = waiting_q[v] + added - count_t'(picked);
      balance_d[v] = balance_q[v] + (taken ? count_t'(gnt_delta_q[g]) : '0) - count_t'(picked);
      granted_d[v] = taken ? gnt_count_q[g] : granted_q[v];

      // A restart voids the credits toward the peer one cycle later, with the
      // events counted by then, and the balance stays 0 through the quiet
      // period even when a pick made before it completes
      if (held_q[g]) begin
        balance_d[v] = '0;
        granted_d[v] = '0;
      end
      wrap[v]      = ({1'b0, waiting_q[v]} + {1'b0, added} > {1'b0, {CountBits{1'b1}}})
          || (!held_q[g] && ({1'b0, balance_q[v]} + (taken ? (CountBits + 1)'(gnt_delta_q[g])
          : '0) > {1'b0, {CountBits{1'b1}}}));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
      balance_q <= '0;
      granted_q <= '0;
    end else begin
      waiting_q <= waiting_d;
      balance_q <= balance_d;
      granted_q <= granted_d;
    end
  end

  assign balance_o = balance_q;

  // ==========================================================================
  // Slot phases
  // ==========================================================================

  logic take_q;
  logic choose_q;
  logic load_q;
  logic loaded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q   <= 1'b0;
      choose_q <= 1'b0;
      load_q   <= 1'b0;
      loaded_q <= 1'b0;
    end else begin
      take_q   <= slot_start_i;
      choose_q <= take_q;
      load_q   <= choose_q;
      if (load_q) begin
        loaded_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Request counts and control wake, phase 1
  // ==========================================================================

  // Q = min(E, G + W) mod 128 = G + min(E - G, W), where E - G is waiting
  // less balance and may be negative
  function automatic msg_count_t request_count(count_t waiting, count_t balance,
                                               msg_count_t granted, logic [5:0] window);
    logic signed [CountBits:0] ahead;
    ahead = $signed({1'b0, waiting}) - $signed({1'b0, balance});
    if (ahead > $signed((CountBits + 1)'(window))) begin
      return granted + msg_count_t'(window);
    end
    return granted + msg_count_t'(ahead);
  endfunction

  logic       [ NumVoqs-1:0]      blocked;
  msg_count_t [ NumVoqs-1:0]      count_now;
  logic       [ NumVoqs-1:0]      mark_now;
  logic       [NumCores-1:0]      fire;
  logic       [NumCores-1:0]      seen_q;
  logic       [NumCores-1:0]      wake_q;
  logic       [NumCores-1:0][7:0] wait_q;
  msg_count_t [ NumVoqs-1:0]      snap_count_q;
  logic       [ NumVoqs-1:0]      pending_q;
  logic       [ NumVoqs-1:0]      snap_mark_q;

  always_comb begin
    for (int unsigned v = 0; v < NumVoqs; v++) begin
      blocked[v]   = (waiting_q[v] != '0) && (balance_q[v] == '0);
      count_now[v] = request_count(waiting_q[v], balance_q[v], granted_q[v], ccfg_i.window);
    end
    for (int unsigned g = 0; g < NumCores; g++) begin
      fire[g] = take_q && (core_id_t'(g) != core_id_i) && (ccfg_i.ctrl_wait != '0)
          && (|blocked[g*PairEntries+:PairEntries]) && !seen_q[g]
          && (wait_q[g] + 8'd1 == ccfg_i.ctrl_wait);
    end
    for (int unsigned v = 0; v < NumVoqs; v++) begin
      mark_now[v] = mark_q[v] || (fire[v/PairEntries] && blocked[v]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q       <= '0;
      wait_q       <= '0;
      snap_count_q <= '0;
      pending_q    <= '0;
      snap_mark_q  <= '0;
    end else begin
      for (int unsigned g = 0; g < NumCores; g++) begin
        seen_q[g] <= gnt_take_q[g] || (seen_q[g] && !take_q);
        if (take_q) begin
          if (core_id_t'(g) == core_id_i || ccfg_i.ctrl_wait == '0 || fire[g]
              || !(|blocked[g*PairEntries+:PairEntries]) || seen_q[g]) begin
            wait_q[g] <= '0;
          end else begin
            wait_q[g] <= wait_q[g] + 8'd1;
          end
        end
      end
      if (take_q) begin
        snap_count_q <= count_now;
        snap_mark_q  <= mark_now;
        for (int unsigned v = 0; v < NumVoqs; v++) begin
          pending_q[v] <= mark_now[v] || (count_now[v] != sent_q[v]);
        end
      end
    end
  end

  // ==========================================================================
  // Message choice, phases 2 and 3
  // ==========================================================================

  entry_t          [NumCores-1:0] pointer_q;
  entry_t          [NumCores-1:0] chosen_d;
  entry_t          [NumCores-1:0] chosen_q;
  mqv_credit_msg_t [NumCores-1:0] req_q;
  logic            [NumCores-1:0] sent;

  always_comb begin
    for (int unsigned g = 0; g < NumCores; g++) begin
      logic [CreditEntryBits:0] first;
      first       = first_from(pending_q[g*PairEntries+:PairEntries], pointer_q[g]);
      chosen_d[g] = first[CreditEntryBits] ? first[CreditEntryBits-1:0] : pointer_q[g];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chosen_q <= '0;
      req_q    <= '0;
    end else begin
      if (choose_q) begin
        chosen_q <= chosen_d;
      end
      if (load_q) begin
        for (int unsigned g = 0; g < NumCores; g++) begin
          req_q[g].valid <= 1'b1;
          req_q[g].entry <= chosen_q[g];
          req_q[g].count <= snap_count_q[{core_id_t'(g), chosen_q[g]}];
        end
      end
    end
  end

  assign req_o = req_q;

  // ==========================================================================
  // Sent reports, phase 0
  // ==========================================================================

  always_comb begin
    for (int unsigned g = 0; g < NumCores; g++) begin
      sent[g] = slot_start_i && loaded_q && !peer_held[g]
          && ((core_id_t'(g) == core_id_i) || tx_sent_i[g]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= '0;
      sent_q    <= '0;
      mark_q    <= '0;
      wake_q    <= '0;
    end else begin
      for (int unsigned g = 0; g < NumCores; g++) begin
        if (sent[g]) begin
          pointer_q[g] <= req_q[g].entry + entry_t'(1);
          sent_q[{core_id_t'(g), req_q[g].entry}] <= req_q[g].count;
          if (snap_mark_q[{core_id_t'(g), req_q[g].entry}]) begin
            mark_q[{core_id_t'(g), req_q[g].entry}] <= 1'b0;
          end
        end
        if (fire[g]) begin
          wake_q[g] <= 1'b1;
          for (int unsigned e = 0; e < PairEntries; e++) begin
            if (blocked[g*PairEntries+e]) begin
              mark_q[g*PairEntries+e] <= 1'b1;
            end
          end
        end else if (sent[g]) begin
          wake_q[g] <= 1'b0;
        end
        if (peer_restart_i[g]) begin
          mark_q[g*PairEntries+:PairEntries] <= '1;
        end
      end
    end
  end

  assign wake_o = wake_q;

  // ==========================================================================
  // Counter events
  // ==========================================================================

  always_comb begin
    ev_o.grant_rx = gnt_take_q;
    ev_o.stale_rx = gnt_stale_q;
    ev_o.wake     = fire;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (NumVoqs == Cfg.NumCores * Cfg.NumPorts * Cfg.NumClasses && PairEntries * NumCores
        == NumVoqs)
    else $fatal(1, "the VOQ tables are sized for 8 OMs of 32 VOQs");
  end

  for (genvar g = 0; g < NumCores; g++) begin : g_check
    // A pick needs credit and a waiting cell (section 14.8). A pick made
    // before a restart may complete in the quiet period that follows it.
    a_pick_credit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pick_valid_q[g] && !held_q[g] |-> balance_q[{core_id_t'(g), pick_entry_q[g]}] != '0
        || (gnt_take_q[g] && gnt_entry_q[g] == pick_entry_q[g]));

    a_void_balance :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        held_q[g] |=> balance_q[g*PairEntries+:PairEntries] == '0
        && granted_q[g*PairEntries+:PairEntries] == '0);

    a_pick_waiting :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pick_valid_q[g] |-> waiting_q[{core_id_t'(g), pick_entry_q[g]}] != '0);

    a_pick_group :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pick_valid_i[g] |-> pick_i[g].om == core_id_t'(g));

    a_grant_rate :
    assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_valid_d[g] |=> !gnt_valid_d[g]);
  end

  a_no_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wrap == '0);
`endif

endmodule
