// ============================================================================
// mqv_arb_follower.sv : decision table fed by headers and own engine
// ============================================================================

module mqv_arb_follower
  import mqv_pkg::*;
#(
    parameter mqv_cfg_t Cfg = MqvDefaultCfg,
    parameter int unsigned HeldBits = 7
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  core_id_t                                        core_id_i,
    input  logic                                            synced_i,
    input  target_t                                         slot_i,
    input  logic           [             1:0]               phase_i,
    input  logic           [Cfg.NumLinks-1:0]               hdr_valid_i,
    input  mqv_hdr_dec_t   [Cfg.NumLinks-1:0]               hdr_dec_i,
    input  target_t                                         arrival_i,
    input  logic                                            own_valid_i,
    input  target_t                                         own_target_i,
    input  mqv_dec_entry_t                                  own_entry_i,
    input  target_t                                         hdr_target_i,
    output mqv_dec_entry_t [             3:0]               hdr_entry_o,
    output mqv_dec_view_t                                   view_o,
    output logic           [Cfg.NumCores-1:0][HeldBits-1:0] held_o,
    output logic                                            dis_slot_o,
    output logic                                            dis_late_o,
    output logic                                            copy_dis_o
);

  // ==========================================================================
  // Sizes and types
  // ==========================================================================

  localparam int unsigned NumLinks = Cfg.NumLinks;
  localparam int unsigned NumOms = Cfg.NumCores;
  localparam int unsigned NumTargets = 2 ** TargetBits;
  localparam int unsigned HdrEntries = 4;
  localparam int unsigned WindowSlots = 64;
  localparam int unsigned TakeSlots = 2;
  localparam int unsigned HeldGroup = 16;
  localparam int unsigned HeldGroups = NumTargets / HeldGroup;
  localparam int unsigned GroupBits = $clog2(HeldGroup + 1);
  localparam int unsigned DepartSlots = 1;
  localparam int unsigned PickSlots = Cfg.PickLeadSlots;
  localparam int unsigned CopySlots = 2;

  typedef struct packed {
    mqv_dec_entry_t entry;
    logic           late;
  } slot_entry_t;

  // Entries of one header that pass the window rule, waiting for the slot
  // start at which they are taken
  typedef struct packed {
    target_t                    base;
    logic [HdrEntries-1:0]      write;
    logic [HdrEntries-1:0]      late;
    logic [HdrEntries-1:0][2:0] shift;
  } pending_t;

  // ==========================================================================
  // Header intake
  // ==========================================================================

  // A header reaches this point in phase 3 of its arrival slot q or in phases
  // 0 to 2 of slot q + 1, so every header held at the end of phase 3 arrived
  // in the slot before and is taken at the slot start that follows.
  pending_t [NumLinks-1:0] pend_q;
  logic     [NumLinks-1:0] pend_valid_q;
  pending_t [NumLinks-1:0] pend_d;
  logic                    slot_end;

  assign slot_end = synced_i && (phase_i == 2'd3);

  always_comb begin
    for (int r = 0; r < NumLinks; r++) begin
      target_t take_slot;
      target_t ahead;
      take_slot      = arrival_i + target_t'(TakeSlots);
      pend_d[r].base = hdr_dec_i[r].target - target_t'(HdrEntries - 1);
      for (int e = 0; e < HdrEntries; e++) begin
        ahead = pend_d[r].base + target_t'(e) - take_slot;
        pend_d[r].write[e] = hdr_dec_i[r].arbiter && hdr_dec_i[r].entry[e].discharge &&
            (ahead != '0) && (32'(ahead) <= WindowSlots);
        pend_d[r].late[e] = (32'(ahead) < StageLeadSlots);
        pend_d[r].shift[e] = hdr_dec_i[r].entry[e].shift;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q       <= '0;
      pend_valid_q <= '0;
    end else begin
      for (int r = 0; r < NumLinks; r++) begin
        if (hdr_valid_i[r]) begin
          pend_q[r]       <= pend_d[r];
          pend_valid_q[r] <= |pend_d[r].write;
        end else if (slot_end) begin
          pend_valid_q[r] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Table update at the slot start
  // ==========================================================================

  // The entry of the ending slot is cleared and a held discharge is kept.
  // Otherwise the own decision is written first, then the lowest link.
  slot_entry_t [NumTargets-1:0]                 table_q;
  slot_entry_t [NumTargets-1:0]                 table_d;
  logic        [  NumLinks-1:0][NumTargets-1:0] base_hit;

  always_comb begin
    for (int r = 0; r < NumLinks; r++) begin
      for (int x = 0; x < NumTargets; x++) begin
        base_hit[r][x] = (pend_q[r].base == target_t'(x));
      end
    end
  end

  logic own_late;

  assign own_late = 32'(target_t'(own_target_i - slot_i - target_t'(1))) < StageLeadSlots;

  for (genvar x = 0; x < NumTargets; x++) begin : g_entry
    slot_entry_t take;

    always_comb begin
      logic found;
      take  = '0;
      found = 1'b0;
      if (own_valid_i && own_entry_i.discharge && own_target_i == target_t'(x)) begin
        take.entry = own_entry_i;
        take.late  = own_late;
        found      = 1'b1;
      end
      for (int r = 0; r < NumLinks; r++) begin
        for (int e = 0; e < HdrEntries; e++) begin
          if (!found && pend_valid_q[r] && pend_q[r].write[e] &&
              base_hit[r][(x-e+NumTargets)%NumTargets]) begin
            take.entry.discharge = 1'b1;
            take.entry.shift     = pend_q[r].shift[e];
            take.late            = pend_q[r].late[e];
            found                = 1'b1;
          end
        end
      end
    end

    assign table_d[x] = (target_t'(x) == slot_i) ? '0 :
        table_q[x].entry.discharge ? table_q[x] : take;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q <= '0;
    end else if (slot_end) begin
      table_q <= table_d;
    end
  end

  // ==========================================================================
  // Views for the next slot
  // ==========================================================================

  mqv_dec_view_t view_q;
  slot_entry_t   depart_next;

  assign depart_next = table_d[slot_i+target_t'(1+DepartSlots)];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      view_q <= '0;
    end else if (slot_end) begin
      view_q.depart      <= depart_next.entry;
      view_q.depart_late <= depart_next.late && depart_next.entry.discharge;
      view_q.pick        <= table_d[slot_i+target_t'(1+PickSlots)].entry;
      view_q.stage       <= table_d[slot_i+target_t'(1+StageLeadSlots)].entry;
    end
  end

  assign view_o = view_q;

  // Slot t + 2, in which the first copy of an order made in slot t leaves
  logic copy_dis_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_dis_q <= 1'b0;
    end else if (slot_end) begin
      copy_dis_q <= table_d[slot_i+target_t'(1+CopySlots)].entry.discharge;
    end
  end

  assign copy_dis_o = copy_dis_q;

  // ==========================================================================
  // Header entries for the next slot
  // ==========================================================================

  // The four targets up to the header's target as the table holds them at
  // the next slot start
  mqv_dec_entry_t [HdrEntries-1:0] hdr_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_entry_q <= '0;
    end else if (slot_end) begin
      for (int e = 0; e < HdrEntries; e++) begin
        hdr_entry_q[e] <= table_d[hdr_target_i-target_t'(HdrEntries-1-e)].entry;
      end
    end
  end

  assign hdr_entry_o = hdr_entry_q;
  assign dis_slot_o  = synced_i && (phase_i == 2'd0) && view_q.depart.discharge;
  assign dis_late_o  = dis_slot_o && view_q.depart_late;

  // ==========================================================================
  // Held discharges per OM
  // ==========================================================================

  // Counted over the table at the slot start: targets T with (T - p) mod 128
  // from 6 to 64. Sixteen entries per group in phase 0, groups in phase 1.
  logic [NumOms-1:0][HeldGroups-1:0][GroupBits-1:0] group_q;
  logic [NumOms-1:0][  HeldBits-1:0]                held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q <= '0;
    end else if (phase_i == 2'd0) begin
      for (int j = 0; j < NumOms; j++) begin
        for (int g = 0; g < HeldGroups; g++) begin
          logic [GroupBits-1:0] count;
          count = '0;
          for (int k = 0; k < HeldGroup; k++) begin
            target_t ahead;
            ahead = target_t'(g * HeldGroup + k) - slot_i;
            if (table_q[g*HeldGroup+k].entry.discharge &&
                core_id_t'(core_id_i + table_q[g*HeldGroup+k].entry.shift) == core_id_t'(j) &&
                32'(ahead) >= StageLeadSlots && 32'(ahead) <= WindowSlots) begin
              count = count + GroupBits'(1);
            end
          end
          group_q[j][g] <= count;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else if (phase_i == 2'd1) begin
      for (int j = 0; j < NumOms; j++) begin
        logic [HeldBits-1:0] total;
        total = '0;
        for (int g = 0; g < HeldGroups; g++) begin
          total = total + HeldBits'(group_q[j][g]);
        end
        held_q[j] <= total;
      end
    end
  end

  assign held_o = held_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (HdrEntries == 4 && NumTargets % HeldGroup == 0 && 2 ** HeldBits > WindowSlots)
    else $fatal(1, "table sizes do not match the header and window");
  end

  // One header per link every slot at most
  for (genvar r = 0; r < NumLinks; r++) begin : g_check
    a_hdr_rate :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        hdr_valid_i[r] |=> !hdr_valid_i[r] ##1 !hdr_valid_i[r] ##1 !hdr_valid_i[r]);
  end

  // The entry of the slot that just ended is static
  a_cleared_after_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      slot_end
  ) |-> table_q[$past(
      slot_i
  )] == '0);

  // The views stand for the table held at the slot start
  a_view_matches_table :
  assert property (@(posedge clk_i) disable iff (!rst_ni) synced_i && $past(
      synced_i, 4
  ) |-> view_q.depart == table_q[slot_i+target_t'(DepartSlots)].entry &&
      view_q.pick == table_q[slot_i+target_t'(PickSlots)].entry &&
      view_q.stage == table_q[slot_i+target_t'(StageLeadSlots)].entry &&
      copy_dis_q == table_q[slot_i+target_t'(CopySlots)].entry.discharge);

  a_own_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_end && own_valid_i |-> own_target_i - slot_i > target_t'(TakeSlots + StageLeadSlots));

  for (genvar j = 0; j < NumOms; j++) begin : g_held_check
    a_held_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(held_q[j]) <= WindowSlots - StageLeadSlots + 1);
  end
`endif

endmodule
