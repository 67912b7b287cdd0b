// ============================================================================
// mqv_load_mon.sv : overload row from waiting cells per OM
// ============================================================================

module mqv_load_mon
  import mqv_pkg::*;
#(
    parameter mqv_cfg_t Cfg = MqvDefaultCfg,
    parameter int unsigned CountBits = 14,
    parameter int unsigned HeldBits = 7,
    localparam int unsigned OwedBits = $clog2(Cfg.NumLinks + 1)
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   synced_i,
    input  logic [             1:0]                phase_i,
    input  logic [            13:0]                load_on_i,
    input  logic [            13:0]                load_off_i,
    input  logic [     NumVoqs-1:0][CountBits-1:0] voq_waiting_i,
    input  logic [     NumVoqs-1:0][CountBits-1:0] voq_credit_i,
    input  logic [Cfg.NumCores-1:0][ HeldBits-1:0] held_i,
    input  logic [Cfg.NumCores-1:0][ OwedBits-1:0] stage_owed_i,
    output logic [Cfg.NumCores-1:0]                row_o,
    output logic [   CountBits-1:0]                credited_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned NumOms = Cfg.NumCores;
  localparam int unsigned OmVoqs = NumVoqs / NumOms;
  localparam int unsigned QuadSums = OmVoqs / 4;
  localparam int unsigned HalfSums = 2;
  localparam int unsigned QuadBits = CountBits + 2;
  localparam int unsigned HalfBits = QuadBits + 2;
  localparam int unsigned SumBits = HalfBits + 1;
  localparam int unsigned ThreshBits = 14;
  localparam int unsigned LimitBits = ((ThreshBits > HeldBits + 3) ? ThreshBits : HeldBits + 3) + 2;

  typedef logic [CountBits-1:0] count_t;
  typedef logic [QuadBits-1:0] quad_t;
  typedef logic [HalfBits-1:0] half_t;
  typedef logic [SumBits-1:0] sum_t;
  typedef logic [LimitBits-1:0] limit_t;

  // ==========================================================================
  // Counted cells per VOQ
  // ==========================================================================

  // The dispatcher's credit leaves out the same picks as its waiting count
  count_t [NumVoqs-1:0] counted;

  always_comb begin
    for (int v = 0; v < NumVoqs; v++) begin
      counted[v] = (voq_credit_i[v] < voq_waiting_i[v]) ? voq_credit_i[v] : voq_waiting_i[v];
    end
  end

  // ==========================================================================
  // Sum over the 32 VOQs of each OM
  // ==========================================================================

  // The dispatcher's counts hold the joins of slot p and the picks up to slot
  // p - 1 from phase 1 on, so the sample is taken in phase 1.
  quad_t  [NumOms-1:0][QuadSums-1:0] quad_q;
  logic   [NumOms-1:0][OwedBits-1:0] owed_q;
  half_t  [NumOms-1:0][HalfSums-1:0] half_q;
  sum_t   [NumOms-1:0]               waiting_q;
  limit_t [NumOms-1:0]               on_limit_q;
  limit_t [NumOms-1:0]               off_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quad_q <= '0;
      owed_q <= '0;
    end else if (phase_i == 2'd1) begin
      owed_q <= stage_owed_i;
      for (int j = 0; j < NumOms; j++) begin
        for (int k = 0; k < QuadSums; k++) begin
          quad_q[j][k] <= quad_t'(counted[j*OmVoqs+4*k]) + quad_t'(counted[j*OmVoqs+4*k+1]) +
              quad_t'(counted[j*OmVoqs+4*k+2]) + quad_t'(counted[j*OmVoqs+4*k+3]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_q      <= '0;
      on_limit_q  <= '0;
      off_limit_q <= '0;
    end else if (phase_i == 2'd2) begin
      for (int j = 0; j < NumOms; j++) begin
        for (int h = 0; h < HalfSums; h++) begin
          half_q[j][h] <= half_t'(quad_q[j][4*h]) + half_t'(quad_q[j][4*h+1]) +
              half_t'(quad_q[j][4*h+2]) + half_t'(quad_q[j][4*h+3]);
        end
        on_limit_q[j]  <= limit_t'(load_on_i) + (limit_t'(held_i[j]) << 3) + limit_t'(owed_q[j]);
        off_limit_q[j] <= limit_t'(load_off_i) + (limit_t'(held_i[j]) << 3) + limit_t'(owed_q[j]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
    end else if (phase_i == 2'd3) begin
      for (int j = 0; j < NumOms; j++) begin
        waiting_q[j] <= sum_t'(half_q[j][0]) + sum_t'(half_q[j][1]);
      end
    end
  end

  // Counted cells of all OMs for the bank sleep of the ingress buffer, formed
  // beside the per-OM sums so both stand for the same sample
  localparam int unsigned TotalBits = HalfBits + $clog2(NumOms * HalfSums);

  logic [TotalBits-1:0] total;
  logic [CountBits-1:0] credited_q;

  always_comb begin
    total = '0;
    for (int j = 0; j < NumOms; j++) begin
      for (int h = 0; h < HalfSums; h++) begin
        total = total + TotalBits'(half_q[j][h]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credited_q <= '0;
    end else if (phase_i == 2'd3) begin
      credited_q <= (total > TotalBits'({CountBits{1'b1}})) ? '1 : CountBits'(total);
    end
  end

  assign credited_o = credited_q;

  // ==========================================================================
  // Hysteresis and header copy
  // ==========================================================================

  // N >= ON and N < OFF are compared as W >= ON + 8H and W < OFF + 8H.
  // Staging picks that the sample missed are added to both limits, because
  // the row counts them in their staging slot. The row of slot p is formed in
  // phase 0 of slot p + 1 and copied for the header at the end of that slot,
  // so it stands for all of slot p + 2.
  logic [NumOms-1:0] row_q;
  logic [NumOms-1:0] row_hdr_q;
  logic [NumOms-1:0] row_d;

  always_comb begin
    for (int j = 0; j < NumOms; j++) begin
      if ((SumBits + 1)'(waiting_q[j]) >= (SumBits + 1)'(on_limit_q[j])) begin
        row_d[j] = 1'b1;
      end else if ((SumBits + 1)'(waiting_q[j]) < (SumBits + 1)'(off_limit_q[j])) begin
        row_d[j] = 1'b0;
      end else begin
        row_d[j] = row_q[j];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q     <= '0;
      row_hdr_q <= '0;
    end else if (synced_i) begin
      if (phase_i == 2'd0) begin
        row_q <= row_d;
      end
      if (phase_i == 2'd3) begin
        row_hdr_q <= row_q;
      end
    end
  end

  assign row_o = row_hdr_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (NumOms == 8 && OmVoqs == 32 && QuadSums == 4 * HalfSums)
    else $fatal(1, "the sum stages are sized for 8 OMs of 32 VOQs");
  end

  for (genvar j = 0; j < NumOms; j++) begin : g_owed_check
    a_owed_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(stage_owed_i[j]) <= Cfg.NumLinks);
  end

  a_row_hdr_at_slot_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
      row_hdr_q
  ) |-> $past(
      phase_i
  ) == 2'd3 && $past(
      synced_i
  ));

  a_row_at_slot_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
      row_q
  ) |-> $past(
      phase_i
  ) == 2'd0 && $past(
      synced_i
  ));

  logic [NumOms-1:0] reach_on;
  logic [NumOms-1:0] under_off;

  always_comb begin
    for (int j = 0; j < NumOms; j++) begin
      reach_on[j]  = (SumBits + 1)'(waiting_q[j]) >= (SumBits + 1)'(on_limit_q[j]);
      under_off[j] = (SumBits + 1)'(waiting_q[j]) < (SumBits + 1)'(off_limit_q[j]);
    end
  end

  a_rise_on_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (row_q & ~$past(
      row_q
  ) & ~$past(
      reach_on
  )) == '0);

  a_fall_under_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (~row_q & $past(
      row_q
  ) & ~$past(
      under_off & ~reach_on
  )) == '0);
`endif

endmodule
