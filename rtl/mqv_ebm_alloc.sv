// ============================================================================
// mqv_ebm_alloc.sv : egress cell tokens and bank write stage
// ============================================================================

module mqv_ebm_alloc
  import mqv_pkg::*;
  import mqv_ebm_pkg::*;
#(
    parameter mqv_cfg_t Cfg = MqvDefaultCfg,
    localparam int unsigned Lanes = Cfg.NumLinks,
    localparam int unsigned Banks = Cfg.EbufBanks,
    localparam int unsigned BankCells = Cfg.EbufCells / Cfg.EbufBanks,
    localparam int unsigned IndexBits = $clog2(BankCells),
    localparam int unsigned BankBits = $clog2(Banks),
    localparam int unsigned FreeBits = IndexBits + 1
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // Free list heads and counts
    input  logic     [Banks-1:0]                   head_valid_i,
    input  logic     [Banks-1:0][   IndexBits-1:0] head_index_i,
    input  logic     [Banks-1:0][    FreeBits-1:0] free_count_i,
    output logic     [Banks-1:0]                   pop_o,
    // Tokens and writes
    output logic     [Lanes-1:0]                   alloc_valid_o,
    output logic     [Lanes-1:0][CellAddrBits-1:0] alloc_addr_o,
    input  logic     [Lanes-1:0]                   wr_valid_i,
    input  logic     [Lanes-1:0][CellAddrBits-1:0] wr_addr_i,
    input  payload_t [Lanes-1:0]                   wr_data_i,
    // Bank writes, one to four cycles after the lane write
    output logic     [Banks-1:0]                   bank_we_o,
    output logic     [Banks-1:0][   IndexBits-1:0] bank_windex_o,
    output payload_t [Banks-1:0]                   bank_wdata_o,
    output logic     [Lanes-1:0]                   stage_valid_o,
    output logic     [Lanes-1:0][CellAddrBits-1:0] stage_addr_o,
    // Tokens consumed this cycle, and a token being handed between lanes
    output logic     [Lanes-1:0]                   consume_o,
    output logic                                   move_valid_o
);

  localparam int unsigned LaneBits = $clog2(Lanes);
  localparam int unsigned RankBits = $clog2(Banks) + 1;
  localparam int unsigned IdleBits = 3;
  localparam int unsigned IdleCycles = 7;
  localparam int unsigned BankLoad = 4;
  localparam int unsigned BankLoadBits = $clog2(BankLoad + 1);
  localparam int unsigned AgeBits = $clog2(BankLoad);

  // ==========================================================================
  // Token registers
  // ==========================================================================

  // Tokens may share a bank. A bank holds at most BankLoad tokens and staged
  // writes together, the oldest staged write of a bank goes first, and a lane
  // writes at most once in BankLoad cycles, so every staged write lands within
  // BankLoad cycles of its lane write, before the lane's next one.
  logic     [       Lanes-1:0]                   tok_valid_q;
  logic     [       Lanes-1:0][CellAddrBits-1:0] tok_addr_q;
  logic     [       Lanes-1:0]                   stage_valid_q;
  logic     [       Lanes-1:0][CellAddrBits-1:0] stage_addr_q;
  payload_t [       Lanes-1:0]                   stage_data_q;
  logic     [       Lanes-1:0][     AgeBits-1:0] stage_age_q;
  logic     [       Banks-1:0][       Lanes-1:0] bank_lane_q;
  logic     [       Banks-1:0][BankLoadBits-1:0] load_q;
  logic     [       Lanes-1:0][CellAddrBits-1:0] stage_addr_d;
  logic     [       Lanes-1:0]                   stage_valid_d;
  logic     [       Lanes-1:0][     AgeBits-1:0] stage_age_d;
  logic     [       Lanes-1:0]                   serve;
  logic     [       Banks-1:0]                   bank_serve;
  logic     [       Banks-1:0][       Lanes-1:0] next_pick;
  logic     [    BankBits-1:0]                   rot_q;
  logic     [       Lanes-1:0][    IdleBits-1:0] idle_q;

  // Token handed from an idle lane to a lane without one
  logic                                          move_valid_q;
  logic     [    LaneBits-1:0]                   move_from_q;
  logic     [    LaneBits-1:0]                   move_to_q;
  logic     [CellAddrBits-1:0]                   move_addr_q;

  logic     [       Lanes-1:0]                   consume;
  logic     [       Lanes-1:0]                   move_write;
  logic                                          move_land;
  logic     [       Lanes-1:0]                   short;
  logic     [       Lanes-1:0]                   donor;
  logic                                          move_start;
  logic     [    LaneBits-1:0]                   move_from;
  logic     [    LaneBits-1:0]                   move_to;
  logic     [       Lanes-1:0]                   need;
  logic     [       Banks-1:0]                   avail;
  logic     [       Lanes-1:0][       Lanes-1:0] lane_ahead;
  logic     [       Banks-1:0][       Banks-1:0] bank_ahead;
  logic     [       Banks-1:0][       Banks-1:0] bank_ahead_q;
  logic     [       Lanes-1:0][    RankBits-1:0] lane_rank;
  logic     [       Banks-1:0][    RankBits-1:0] bank_rank;
  logic     [       Lanes-1:0][       Banks-1:0] got;
  logic     [       Lanes-1:0]                   got_any;
  logic     [       Lanes-1:0][CellAddrBits-1:0] got_addr;

  function automatic logic [BankBits-1:0] bank_of(logic [CellAddrBits-1:0] addr);
    return BankBits'(addr >> IndexBits);
  endfunction

  // Pairwise adder tree, so that a count is log2(Banks) adders deep
  function automatic logic [RankBits-1:0] count_set(logic [Banks-1:0] bits);
    logic [Banks-1:0][RankBits-1:0] sum;
    for (int unsigned i = 0; i < Banks; i++) begin
      sum[i] = RankBits'(bits[i]);
    end
    for (int unsigned span = 1; span < Banks; span = span * 2) begin
      for (int unsigned i = 0; i + span < Banks; i = i + 2 * span) begin
        sum[i] = sum[i] + sum[i+span];
      end
    end
    return sum[0];
  endfunction

  // A write of a token that was taken away in its decision cycle still
  // lands, and the token then stays with the lane that wrote it.
  always_comb begin
    move_write = '0;
    if (move_valid_q) begin
      move_write[move_from_q] = wr_valid_i[move_from_q];
    end
  end

  assign move_land = move_valid_q && !wr_valid_i[move_from_q];
  assign consume   = wr_valid_i & (tok_valid_q | move_write);
  assign consume_o = consume;

  // The receiving lane of a move waits for it and is kept out of the refill
  always_comb begin
    need = ~tok_valid_q | (wr_valid_i & tok_valid_q);
    if (move_valid_q) begin
      need[move_to_q] = 1'b0;
    end
  end

  // ==========================================================================
  // Bank load
  // ==========================================================================

  // The load of a bank (tokens, the moving token and staged writes) is kept
  // in a counter rather than summed over the lanes each cycle. A consumed
  // token turns into a staged write and a moving token into a token or a
  // staged write in the same bank, so only pops raise the load and only
  // bank writes lower it.
  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      bank_serve[b] = |bank_lane_q[b];
      avail[b] = head_valid_i[b] && (load_q[b] != BankLoadBits'(BankLoad) || bank_serve[b]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q <= '0;
    end else begin
      for (int unsigned b = 0; b < Banks; b++) begin
        load_q[b] <= load_q[b] - BankLoadBits'(bank_serve[b]) + BankLoadBits'(pop_o[b]);
      end
    end
  end

  // ==========================================================================
  // Refill matching
  // ==========================================================================

  // Rotated order: entry m is ahead of entry n when it comes earlier counting
  // from rot_q
  always_comb begin
    for (int unsigned n = 0; n < Lanes; n++) begin
      for (int unsigned m = 0; m < Lanes; m++) begin
        lane_ahead[n][m] = LaneBits'(m - rot_q) < LaneBits'(n - rot_q);
      end
    end
  end

  // Banks are ordered by the cells left in their free lists, most first and
  // ties in rotated order, so every token comes from the fullest free list
  // and the free cells stay spread over the banks. The order is registered
  // to keep the count compares off the refill path, so it misses the pops of
  // the cycle before, which only delays the levelling by a cell.
  always_comb begin
    for (int unsigned n = 0; n < Banks; n++) begin
      for (int unsigned m = 0; m < Banks; m++) begin
        bank_ahead[n][m] = free_count_i[m] > free_count_i[n] ||
            (free_count_i[m] == free_count_i[n] &&
             BankBits'(m - rot_q) < BankBits'(n - rot_q));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned n = 0; n < Banks; n++) begin
        for (int unsigned m = 0; m < Banks; m++) begin
          bank_ahead_q[n][m] <= m < n;
        end
      end
    end else begin
      bank_ahead_q <= bank_ahead;
    end
  end

  // The k-th lane that needs a token, counted from a rotating start, gets the
  // k-th bank that can give one. Every rank is a count of its own, so no
  // lane or bank waits for the ranks ahead of it.
  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      lane_rank[l] = count_set(Banks'(need & lane_ahead[l]));
    end
    for (int unsigned b = 0; b < Banks; b++) begin
      bank_rank[b] = count_set(avail & bank_ahead_q[b]);
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      for (int unsigned b = 0; b < Banks; b++) begin
        got[l][b] = need[l] && avail[b] && (lane_rank[l] == bank_rank[b]);
      end
    end
    pop_o = '0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      got_any[l]  = |got[l];
      got_addr[l] = '0;
      for (int unsigned b = 0; b < Banks; b++) begin
        got_addr[l] |= CellAddrBits'({BankBits'(b), head_index_i[b]}) & {CellAddrBits{got[l][b]}};
        pop_o[b] |= got[l][b];
      end
    end
  end

  // ==========================================================================
  // Token moves
  // ==========================================================================

  // When no bank can give a token, a lane that has written within IdleCycles
  // and is left without one takes the token of a lane that has not, so one
  // busy lane is not held to the bank it last drew from while idle lanes pin
  // the others. The token leaves its lane at once and reaches the new lane a
  // cycle later, unless the old lane writes it in that cycle.
  always_comb begin
    logic [Lanes-1:0] first_short;
    logic [Lanes-1:0] first_donor;
    for (int unsigned l = 0; l < Lanes; l++) begin
      short[l] = need[l] && !got_any[l] && (consume[l] || idle_q[l] != IdleBits'(IdleCycles));
      donor[l] = tok_valid_q[l] && !consume[l] && idle_q[l] == IdleBits'(IdleCycles);
    end
    for (int unsigned l = 0; l < Lanes; l++) begin
      first_short[l] = short[l] && !(|(short & lane_ahead[l]));
      first_donor[l] = donor[l] && !(|(donor & lane_ahead[l]));
    end
    move_from = '0;
    move_to   = '0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      move_to |= LaneBits'(l) & {LaneBits{first_short[l]}};
      move_from |= LaneBits'(l) & {LaneBits{first_donor[l]}};
    end
    move_start = !move_valid_q && |short && |donor;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      move_valid_q <= 1'b0;
      idle_q       <= '0;
    end else begin
      move_valid_q <= move_start;
      for (int unsigned l = 0; l < Lanes; l++) begin
        if (consume[l]) begin
          idle_q[l] <= '0;
        end else if (idle_q[l] != IdleBits'(IdleCycles)) begin
          idle_q[l] <= idle_q[l] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (move_start) begin
      move_from_q <= move_from;
      move_to_q   <= move_to;
      move_addr_q <= tok_addr_q[move_from];
    end
  end

  assign move_valid_o = move_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tok_valid_q <= '0;
      rot_q       <= '0;
    end else begin
      rot_q <= rot_q + 1'b1;
      for (int unsigned l = 0; l < Lanes; l++) begin
        if (need[l]) begin
          tok_valid_q[l] <= got_any[l];
        end
      end
      if (move_start) begin
        tok_valid_q[move_from] <= 1'b0;
      end
      if (move_land) begin
        tok_valid_q[move_to_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      if (need[l] && got_any[l]) begin
        tok_addr_q[l] <= got_addr[l];
      end
    end
    if (move_land) begin
      tok_addr_q[move_to_q] <= move_addr_q;
    end
  end

  assign alloc_valid_o = tok_valid_q;
  assign alloc_addr_o  = tok_addr_q;

  // ==========================================================================
  // Write stage
  // ==========================================================================

  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      stage_addr_d[l] = move_write[l] ? move_addr_q : tok_addr_q[l];
    end
  end

  // Staged writes wait for their bank, oldest first and then by lane. The
  // lane feeding each bank is decided a cycle ahead from the next stage
  // state, so the bank write below is a one-hot AND-OR per bank rather than
  // a chain of lane-indexed writes across the whole data width.
  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      serve[l] = 1'b0;
      for (int unsigned b = 0; b < Banks; b++) begin
        serve[l] |= bank_lane_q[b][l];
      end
      stage_valid_d[l] = consume[l] || (stage_valid_q[l] && !serve[l]);
      if (consume[l]) begin
        stage_age_d[l] = '0;
      end else if (stage_valid_q[l] && stage_age_q[l] != '1) begin
        stage_age_d[l] = stage_age_q[l] + 1'b1;
      end else begin
        stage_age_d[l] = stage_age_q[l];
      end
    end
  end

  // Pairwise age compare, ties to the lower lane
  always_comb begin
    logic [Lanes-1:0][Banks-1:0] next_bank;
    logic [Lanes-1:0][Lanes-1:0] beats;
    for (int unsigned l = 0; l < Lanes; l++) begin
      next_bank[l] = '0;
      next_bank[l][bank_of(consume[l]?stage_addr_d[l] : stage_addr_q[l])] = stage_valid_d[l];
      for (int unsigned m = 0; m < Lanes; m++) begin
        beats[l][m] = (l < m) ? stage_age_d[l] >= stage_age_d[m] : stage_age_d[l] > stage_age_d[m];
      end
    end
    for (int unsigned b = 0; b < Banks; b++) begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        next_pick[b][l] = next_bank[l][b];
        for (int unsigned m = 0; m < Lanes; m++) begin
          if (m != l) begin
            next_pick[b][l] &= !next_bank[m][b] || beats[l][m];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      stage_age_q   <= '0;
      bank_lane_q   <= '0;
    end else begin
      stage_valid_q <= stage_valid_d;
      stage_age_q   <= stage_age_d;
      bank_lane_q   <= next_pick;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      if (consume[l]) begin
        stage_addr_q[l] <= stage_addr_d[l];
        stage_data_q[l] <= wr_data_i[l];
      end
    end
  end

  // Bank write select. The payload select sits in a module of its own, one
  // per bank, so that synthesis maps each as a small netlist.
  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      bank_we_o[b]     = bank_serve[b];
      bank_windex_o[b] = '0;
      for (int unsigned l = 0; l < Lanes; l++) begin
        bank_windex_o[b] |= stage_addr_q[l][IndexBits-1:0] & {IndexBits{bank_lane_q[b][l]}};
      end
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_wdata
    mqv_onehot_mux #(
        .Ways (Lanes),
        .Width(PayloadBits)
    ) u_wdata_sel (
        .sel_i (bank_lane_q[b]),
        .data_i(stage_data_q),
        .data_o(bank_wdata_o[b])
    );
  end

  assign stage_valid_o = serve;
  assign stage_addr_o  = stage_addr_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Bank load summed over the lanes, as the counter must hold it
  logic [Banks-1:0][BankLoadBits+1:0] load_sum;
  logic [Banks-1:0][       Lanes-1:0] got_by_bank;

  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      for (int unsigned b = 0; b < Banks; b++) begin
        got_by_bank[b][l] = got[l][b];
      end
    end
    load_sum = '0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      if (tok_valid_q[l]) begin
        load_sum[bank_of(tok_addr_q[l])] += 1'b1;
      end
      if (stage_valid_q[l]) begin
        load_sum[bank_of(stage_addr_q[l])] += 1'b1;
      end
    end
    if (move_valid_q) begin
      load_sum[bank_of(move_addr_q)] += 1'b1;
    end
  end

  initial begin
    assert (Banks >= Lanes && (Banks & (Banks - 1)) == 0 && (Lanes & (Lanes - 1)) == 0)
    else $error("bank and lane counts must be powers of two with banks >= lanes");
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank_sva
    a_bank_one_lane :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(bank_lane_q[b]));

    a_load_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (BankLoadBits + 2)'(load_q[b]) == load_sum[b]);

    a_bank_load :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        load_sum[b] - (BankLoadBits + 2)'(bank_serve[b]) + (BankLoadBits + 2)'(pop_o[b]) <=
        (BankLoadBits + 2)'(BankLoad));

    a_one_pop :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(got_by_bank[b]));

    // A bank that could give a token is passed over only for banks ahead
    for (genvar m = 0; m < Banks; m++) begin : g_order
      if (m != b) begin : g_other
        a_pop_order :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            pop_o[m] && avail[b] && !pop_o[b] |-> bank_ahead_q[b][m]);
      end
    end
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_lane_sva
    a_one_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(got[l]));

    a_write_has_token :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wr_valid_i[l] |-> alloc_valid_o[l] || move_write[l]);

    a_write_addr :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wr_valid_i[l] |-> wr_addr_i[l] == (move_write[l] ? move_addr_q : alloc_addr_o[l]));

    // A token stays on its lane until written, or until it is moved
    a_token_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        alloc_valid_o[l] && !wr_valid_i[l] && !(move_start && move_from == LaneBits'(l))
        |=> alloc_valid_o[l] && $stable(
        alloc_addr_o[l]
    ));

    a_move_from_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        move_start && move_from == LaneBits'(l) |-> alloc_valid_o[l] && !wr_valid_i[l]);

    // The resequencer brings at most one cell a slot on each lane
    a_lane_rate :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_i[l] |-> !$past(
        wr_valid_i[l], 1
    ) && !$past(
        wr_valid_i[l], 2
    ) && !$past(
        wr_valid_i[l], 3
    ));

    a_stage_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        consume[l] |-> !stage_valid_q[l] || serve[l]);

    a_stage_lands :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        stage_valid_q[l] && stage_age_q[l] == AgeBits'(BankLoad - 1) |-> serve[l]);

    a_serve_staged :
    assert property (@(posedge clk_i) disable iff (!rst_ni) serve[l] |-> stage_valid_q[l]);
  end
`endif

endmodule
