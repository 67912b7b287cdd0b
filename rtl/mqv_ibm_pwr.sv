// ============================================================================
// mqv_ibm_pwr.sv : ingress bank active set and sleep
// ============================================================================

module mqv_ibm_pwr
  import mqv_pkg::*;
#(
    parameter mqv_cfg_t Cfg = MqvDefaultCfg,
    localparam int unsigned NumBanks = Cfg.IbufBanks,
    localparam int unsigned NumChans = Cfg.NumPorts,
    localparam int unsigned NumGroups = Cfg.NumCores,
    localparam int unsigned IdxBits = $clog2(Cfg.IbufCells / Cfg.IbufBanks),
    localparam int unsigned SetBits = $clog2(NumBanks + 1),
    localparam int unsigned CreditedBits = $clog2(Cfg.IbufCells + 1)
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  mqv_pwr_cfg_t                               cfg_i,
    input  logic                                       slot_start_i,
    input  logic         [    NumBanks-1:0]            hold_i,
    input  logic         [    NumBanks-1:0][IdxBits:0] used_i,
    input  logic         [    NumBanks-1:0]            access_i,
    input  logic         [    NumBanks-1:0]            write_i,
    input  logic         [    NumBanks-1:0]            free_i,
    input  logic         [    NumChans-1:0]            chan_busy_i,
    input  logic         [   NumGroups-1:0]            group_busy_i,
    input  logic         [CreditedBits-1:0]            credited_i,
    output logic         [    NumBanks-1:0]            write_ok_o,
    output logic         [    NumBanks-1:0]            ram_pd_o,
    output logic         [    NumBanks-1:0]            bank_en_o,
    output logic         [     SetBits-1:0]            set_size_o,
    output logic                                       waking_o,
    output logic         [    LoadBits-1:0]            load_o
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  localparam int unsigned HeldBits = IdxBits + 1 + $clog2(NumBanks);
  localparam int unsigned SlotAccBits = $clog2(NumBanks * SlotBeats + 1);
  localparam int unsigned HistSlots = 4;
  localparam int unsigned RateBits = SlotAccBits + $clog2(HistSlots);
  localparam int unsigned FillBits = 6;
  localparam int unsigned BoundBits = FillBits + SetBits;
  localparam int unsigned WakeBits = 6;
  localparam int unsigned HoldCountBits = 8;
  localparam int unsigned PeriodBits = $clog2(LoadPeriodSlots);
  localparam int unsigned LoadAccBits = LoadBits + 1;
  localparam int unsigned DemandBits = $clog2(NumChans + NumGroups + 1);
  // A bank above half its access budget per slot over the history asks for
  // another bank, and one below a quarter lets one go
  localparam int unsigned GrowRate = 2 * HistSlots;
  localparam int unsigned ShrinkRate = HistSlots;
  // Each busy channel or group may take one access per slot, and a bank
  // keeps half of its four for the wake time of the next one
  localparam int unsigned DemandPerBank = SlotBeats / 2;
  // A bank with fewer free cells than this no longer counts toward the
  // demand, so the set grows while the bank can still take the writes of
  // a wake
  localparam int unsigned BankCells = Cfg.IbufCells / Cfg.IbufBanks;
  localparam int unsigned ReserveCells = 64;
  localparam int unsigned OpenUsed = BankCells - ReserveCells;
  // While at most a quarter of the set is awake, an awake bank of it takes
  // at most two slots of writes, which any groups read back within the
  // read bound of one slot and its spare
  localparam int unsigned WakeQuota = 2 * SlotBeats;
  localparam int unsigned QuotaBits = $clog2(WakeQuota + 1);
  typedef enum logic [1:0] {
    BankAwake  = 2'd0,
    BankSleep  = 2'd1,
    BankWaking = 2'd2
  } bank_state_e;

  // The link fields of the configuration belong to the link layer
  logic unused_link_cfg;
  assign unused_link_cfg = ^{
    cfg_i.link_sleep, cfg_i.sleep_idle, cfg_i.wake_slots, cfg_i.sleep_level, cfg_i.quiet
  };

  // ==========================================================================
  // Occupancy and access rate
  // ==========================================================================

  logic [    SetBits-1:0]                  size_q;
  logic [   HeldBits-1:0]                  held_set;
  logic [   HeldBits-1:0]                  held;
  logic [   NumBanks-1:0]                  in_set;
  logic [SlotAccBits-1:0]                  slot_acc_q;
  logic [  HistSlots-1:0][SlotAccBits-1:0] hist_q;
  logic [   RateBits-1:0]                  rate;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      in_set[b] = (SetBits'(b) < size_q);
    end
  end

  // Bank writes and frees are registered before they are counted, which
  // keeps the counts off the allocator's path. Each running count then
  // lags by one cycle, and its sum with the registered vector gives the
  // count up to the cycle before, as a slot start wants it.
  logic [   NumBanks-1:0]               write_q;
  logic [   NumBanks-1:0]               free_q;
  logic [   NumBanks-1:0]               access_q;
  logic [    SetBits-1:0]               size_prev_q;
  logic [   NumBanks-1:0][HeldBits-1:0] prefix_q;
  logic [SlotAccBits-1:0]               slot_total;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q     <= '0;
      free_q      <= '0;
      access_q    <= '0;
      size_prev_q <= SetBits'(NumBanks);
    end else begin
      write_q     <= write_i;
      free_q      <= free_i;
      access_q    <= access_i;
      size_prev_q <= size_q;
    end
  end

  // Cells held in banks 0 to k, one running count per set size, so a slot
  // start sees the banks as they were in the last cycle of the slot before
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefix_q <= '0;
    end else begin
      for (int unsigned k = 0; k < NumBanks; k++) begin
        logic [NumBanks-1:0] mask;
        mask = NumBanks'((NumBanks + 1)'(2) << k) - NumBanks'(1);
        prefix_q[k] <= prefix_q[k] + HeldBits'($countones(
            write_q & mask
        )) - HeldBits'($countones(
            free_q & mask
        ));
      end
    end
  end

  assign held_set = prefix_q[size_prev_q-SetBits'(1)];

  // Cells that wait for a credit round trip cannot be read before their
  // grant, so the fill counts at most the credited waiting cells
  assign held = (32'(credited_i) < 32'(held_set)) ? HeldBits'(credited_i) : held_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_acc_q <= '0;
      hist_q     <= '0;
    end else begin
      if (slot_start_i) begin
        hist_q     <= {hist_q[HistSlots-2:0], slot_total};
        slot_acc_q <= '0;
      end else begin
        slot_acc_q <= slot_total;
      end
    end
  end

  assign slot_total = slot_acc_q + SlotAccBits'($countones(access_q));

  always_comb begin
    rate = '0;
    for (int unsigned k = 0; k < HistSlots; k++) begin
      rate = rate + RateBits'(hist_q[k]);
    end
  end

  // Banks with room, as of the cycle before
  logic [NumBanks-1:0] open_q;
  logic [ SetBits-1:0] open_set;
  logic [ SetBits-1:0] open_less;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '1;
    end else begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        open_q[b] <= (32'(used_i[b]) <= OpenUsed);
      end
    end
  end

  always_comb begin
    open_set  = '0;
    open_less = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      open_set  = open_set + SetBits'(open_q[b] && in_set[b]);
      open_less = open_less + SetBits'(open_q[b] && (SetBits'(b + 1) < size_q));
    end
  end

  // Channels writing and groups reading
  logic [DemandBits-1:0] demand_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      demand_q <= '0;
    end else begin
      demand_q <= DemandBits'(unsigned'($countones({chan_busy_i, group_busy_i})));
    end
  end

  // ==========================================================================
  // Active set size
  // ==========================================================================

  logic [      SetBits-1:0] size_min;
  logic [      SetBits-1:0] size_less;
  logic [        SetBits:0] size_demand;
  logic [      SetBits-1:0] size_grow;
  logic [    BoundBits-1:0] grow_bound;
  logic [    BoundBits-1:0] shrink_bound;
  logic                     grow;
  logic                     shrink_ok;
  logic [HoldCountBits-1:0] shrink_count_q;
  logic [HoldCountBits-1:0] shrink_need;

  always_comb begin
    // A cell that finds no awake bank waits at the host channel, so one
    // bank is enough for the floor
    if (32'(cfg_i.bank_min) > NumBanks) begin
      size_min = SetBits'(NumBanks);
    end else if (cfg_i.bank_min != '0) begin
      size_min = SetBits'(cfg_i.bank_min);
    end else begin
      size_min = SetBits'(1);
    end
    size_less = size_q - SetBits'(1);
    grow_bound = BoundBits'(size_q) * BoundBits'(cfg_i.bank_fill);
    shrink_bound = BoundBits'(size_less) * BoundBits'(cfg_i.bank_fill);
    shrink_need = (cfg_i.bank_hold == '0) ? HoldCountBits'(1) : cfg_i.bank_hold;

    // Demand takes the set straight to its size, counting only the banks
    // with room, while fill and rate add one bank a slot
    if (32'(demand_q) > DemandPerBank * NumBanks) begin
      size_demand = (SetBits + 1)'(NumBanks);
    end else begin
      size_demand = (SetBits + 1)'((demand_q + DemandBits'(1)) >> 1);
    end
    size_demand = size_demand + (SetBits + 1)'(size_q - open_set);
    size_grow   = size_q;
    if ((32'(held) >= 32'(grow_bound)) || (32'(rate) > GrowRate * 32'(size_q))) begin
      size_grow = size_q + SetBits'(1);
    end
    if (32'(size_demand) > NumBanks) begin
      size_grow = SetBits'(NumBanks);
    end else if (SetBits'(size_demand) > size_grow) begin
      size_grow = SetBits'(size_demand);
    end
    if (size_min > size_grow) begin
      size_grow = size_min;
    end
    if (32'(size_grow) > NumBanks) begin
      size_grow = SetBits'(NumBanks);
    end
    grow = (size_grow > size_q);

    // Below the bound less half a bank of fill, so the set does not flap
    shrink_ok = (size_q > size_min) &&
        (32'(held) + 32'(cfg_i.bank_fill >> 1) < 32'(shrink_bound)) &&
        (32'(rate) <= ShrinkRate * 32'(size_less)) &&
        (32'(demand_q) <= DemandPerBank * 32'(open_less));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      size_q         <= SetBits'(NumBanks);
      shrink_count_q <= '0;
    end else if (!cfg_i.bank_sleep) begin
      size_q         <= SetBits'(NumBanks);
      shrink_count_q <= '0;
    end else if (slot_start_i) begin
      if (grow) begin
        size_q         <= size_grow;
        shrink_count_q <= '0;
      end else if (shrink_ok && (shrink_count_q + HoldCountBits'(1) >= shrink_need)) begin
        size_q         <= size_less;
        shrink_count_q <= '0;
      end else if (shrink_ok) begin
        shrink_count_q <= shrink_count_q + HoldCountBits'(1);
      end else begin
        shrink_count_q <= '0;
      end
    end
  end

  // ==========================================================================
  // Bank states
  // ==========================================================================

  bank_state_e [NumBanks-1:0]               state_q;
  logic        [NumBanks-1:0][WakeBits-1:0] wake_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {NumBanks{BankAwake}};
      wake_q  <= '0;
    end else begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        unique case (state_q[b])
          BankAwake: begin
            // Empty, out of the set and untouched for two cycles
            if (!in_set[b] && !hold_i[b] && used_i[b] == '0 && !access_i[b] && !access_q[b]) begin
              state_q[b] <= BankSleep;
            end
          end
          BankSleep: begin
            if (in_set[b] || hold_i[b]) begin
              state_q[b] <= (cfg_i.bank_wake == '0) ? BankAwake : BankWaking;
              wake_q[b]  <= cfg_i.bank_wake;
            end
          end
          BankWaking: begin
            if (wake_q[b] <= WakeBits'(1)) begin
              state_q[b] <= BankAwake;
            end
            wake_q[b] <= wake_q[b] - WakeBits'(1);
          end
          default: state_q[b] <= BankAwake;
        endcase
      end
    end
  end

  always_comb begin
    waking_o = 1'b0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (in_set[b] && state_q[b] == BankWaking) begin
        waking_o = 1'b1;
      end
    end
  end

  // Writes of each bank while the awake banks are short. The write of the
  // cycle before is added from its register, so the quota stays off the
  // allocator's path and may count one write from just before.
  logic [ SetBits-1:0]                awake_set;
  logic                               short_set;
  logic [NumBanks-1:0][QuotaBits-1:0] wake_writes_q;
  logic [NumBanks-1:0]                quota_ok;

  always_comb begin
    awake_set = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      awake_set = awake_set + SetBits'(in_set[b] && state_q[b] == BankAwake);
    end
    short_set = ({awake_set, 2'b00} <= {2'b00, size_q});
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_writes_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (!short_set) begin
          wake_writes_q[b] <= '0;
        end else if (write_q[b] && 32'(wake_writes_q[b]) < WakeQuota) begin
          wake_writes_q[b] <= wake_writes_q[b] + QuotaBits'(1);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      quota_ok[b]   = !short_set || (32'(wake_writes_q[b]) + 32'(write_q[b]) < WakeQuota);
      write_ok_o[b] = in_set[b] && (state_q[b] == BankAwake) && quota_ok[b];
      ram_pd_o[b]   = (state_q[b] == BankSleep);
      bank_en_o[b]  = (state_q[b] != BankSleep);
    end
  end

  assign set_size_o = size_q;

  // ==========================================================================
  // Measured load
  // ==========================================================================

  logic [ PeriodBits-1:0] period_q;
  logic [LoadAccBits-1:0] load_acc_q;
  logic [   LoadBits-1:0] load_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_q   <= '0;
      load_acc_q <= '0;
      load_q     <= '0;
    end else begin
      logic [LoadAccBits-1:0] total;
      total = load_acc_q + LoadAccBits'($countones(write_q));
      if (total[LoadAccBits-1]) begin
        total = {1'b0, {LoadBits{1'b1}}};
      end
      if (slot_start_i) begin
        period_q <= period_q + PeriodBits'(1);
      end
      if (slot_start_i && period_q == '1) begin
        load_q     <= total[LoadBits-1:0];
        load_acc_q <= '0;
      end else begin
        load_acc_q <= total;
      end
    end
  end

  assign load_o = load_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The running counts give exactly the sum over the set of the cycle before
  logic [HeldBits-1:0] held_sum_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_sum_q <= '0;
    end else begin
      logic [HeldBits-1:0] sum;
      sum = '0;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        sum = sum + (in_set[b] ? HeldBits'(used_i[b]) : '0);
      end
      held_sum_q <= sum;
    end
  end

  a_held_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_set == held_sum_q);

  a_size_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      size_q >= SetBits'(1) && 32'(size_q) <= NumBanks);

  for (genvar b = 0; b < NumBanks; b++) begin : g_sva
    // A sleeping bank holds nothing, so it is never read
    a_sleep_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        state_q[b] == BankSleep |-> used_i[b] == '0 && !access_i[b]);
    a_write_awake :
    assert property (@(posedge clk_i) disable iff (!rst_ni) write_i[b] |-> write_ok_o[b]);
    a_hold_awake :
    assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i[b] && $past(
        hold_i[b]
    ) && $past(
        hold_i[b], 2
    ) |-> state_q[b] != BankSleep);
  end
`endif

endmodule
