// ============================================================================
// mqv_link_tx.sv : fabric TX link, queues, header, CRC, beats
// ============================================================================

module mqv_link_tx
  import mqv_pkg::*;
#(
    parameter mqv_pkg::mqv_cfg_t Cfg = mqv_pkg::MqvDefaultCfg
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               clk_hold_i,
    input  core_id_t                           core_id_i,
    input  link_id_t                           link_i,
    input  logic                               enable_i,
    input  logic                               restart_i,
    input  logic                               quiet_i,
    input  logic                               sleep_i,
    input  logic                               sleep_cell_i,
    input  logic            [Cfg.NumCores-1:0] peer_restart_i,
    input  logic            [Cfg.NumCores-1:0] peer_quiet_i,
    input  logic                               synced_i,
    input  logic            [             1:0] phase_i,
    input  logic                               dis_slot_i,
    input  logic            [             2:0] dis_shift_i,
    input  target_t                            depart_slot_i,
    input  mqv_hdr_t                           slot_hdr_i,
    input  mqv_credit_msg_t [Cfg.NumCores-1:0] crd_req_i,
    input  mqv_credit_msg_t [Cfg.NumCores-1:0] crd_gnt_i,
    output logic                               crd_sent_o,
    input  logic                               tx_valid_i,
    output logic                               tx_ready_o,
    input  mqv_tx_cell_t                       tx_i,
    input  pair_seq_t                          pair_seq_i,
    input  flow_seq_t                          flow_seq_i,
    output mqv_voq_t                           report_voq_o,
    input  pair_seq_t                          report_pair_i,
    input  stamp_count_t                       report_count_i,
    input  logic                               static_due_i,
    output logic                               static_depart_o,
    output logic                               dis_depart_o,
    output beat_t                              lnk_data_o,
    output logic                               lnk_sof_o,
    output logic                               lnk_valid_o,
    output logic                               lnk_sleep_o,
    output logic                               awake_o,
    output logic                               data_o,
    output logic                               owed_o,
    output logic                               cells_tx_o,
    output logic                               idle_tx_o,
    output logic                               idle_fill_o,
    output logic                               stage_drop_o
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  localparam int unsigned StDepth = Cfg.TxStaticDepth;
  localparam int unsigned DisDepth = Cfg.TxDischargeDepth;
  localparam int unsigned QDepth = StDepth + DisDepth;
  localparam int unsigned AddrW = $clog2(QDepth);
  localparam int unsigned StPtrW = (StDepth > 1) ? $clog2(StDepth) : 1;
  localparam int unsigned DisPtrW = (DisDepth > 1) ? $clog2(DisDepth) : 1;
  localparam int unsigned StCntW = $clog2(StDepth + 1);
  localparam int unsigned DisCntW = $clog2(DisDepth + 1);
  localparam int unsigned HdrBits = HdrBytes * 8;
  localparam int unsigned BodyBits = HdrBits + PayloadBits;
  localparam int unsigned TailBits = BodyBits - (SlotBeats - 1) * BeatBits;
  localparam int unsigned DropCntW = 3;
  localparam int unsigned DropMax = 2 ** DropCntW - 1;
  localparam int unsigned EntryBits = $bits(mqv_voq_t) - $bits(core_id_t);

  typedef enum logic [2:0] {
    TxDown    = 3'd0,
    TxRestart = 3'd1,
    TxAwake   = 3'd2,
    TxSleep   = 3'd3,
    TxWake    = 3'd4
  } tx_state_e;

  // One queue entry, a whole cell with its stamps
  typedef struct packed {
    payload_t  data;
    mqv_voq_t  voq;
    cell_len_t len;
    logic      sop;
    logic      eop;
    pair_seq_t pair_seq;
    flow_seq_t flow_seq;
  } entry_t;

  typedef logic [AddrW-1:0] addr_t;
  typedef logic [StPtrW-1:0] st_ptr_t;
  typedef logic [DisPtrW-1:0] dis_ptr_t;
  typedef logic [StCntW-1:0] st_cnt_t;
  typedef logic [DisCntW-1:0] dis_cnt_t;
  typedef logic [BodyBits-1:0] body_t;
  typedef logic [TailBits-1:0] tail_t;
  typedef logic [EntryBits-1:0] pointer_t;

  // Only the piggyback fields of the slot header are used
  localparam mqv_hdr_t PiggyMask = '{
      dec_entry: '1,
      dec_target: '1,
      dec_arbiter: 1'b1,
      gnt_count: '1,
      gnt_flow: '1,
      gnt_valid: 1'b1,
      req_count: '1,
      req_voq: '1,
      req_valid: 1'b1,
      row: '1,
      len: '0,
      eop: 1'b0,
      sop: 1'b0,
      flow_seq: '0,
      pair_seq: '0,
      cls: '0,
      port: '0,
      dst: '0,
      src: '0,
      ctype: CellIdle
  };

  // ==========================================================================
  // Signals
  // ==========================================================================

  tx_state_e                state_q;
  tx_state_e                state_d;
  logic                     restart_slot;
  logic                     restart_q;
  logic                     alive_q;
  logic                     synced_q;
  logic      [         1:0] phase_q;
  logic                     slot_edge;
  logic                     slip;
  logic                     kill;
  logic                     quiet_next_q;
  logic                     quiet_slot_q;
  logic                     gate_en;
  logic                     gated_clk;

  st_ptr_t                  st_wr_q;
  st_ptr_t                  st_rd_q;
  st_cnt_t                  st_cnt_q;
  dis_ptr_t                 dis_wr_q;
  dis_ptr_t                 dis_rd_q;
  dis_cnt_t                 dis_cnt_q;
  logic                     st_full;
  logic                     dis_full;
  logic                     push;
  logic                     push_st;
  logic                     push_dis;
  addr_t                    waddr;
  entry_t                   wentry;
  payload_t                 keep_mask;

  target_t   [DisDepth-1:0] dis_target_q;
  core_id_t  [DisDepth-1:0] dis_om_q;
  logic      [DisDepth-1:0] dis_dead_q;
  logic      [ StDepth-1:0] st_dead_q;
  logic                     push_dead;
  logic                     st_live;
  logic                     dis_live;
  logic                     take_st_live;
  logic                     take_dis_live;
  logic                     dead_drop;
  logic                     dis_due;
  logic                     dis_stale;
  logic                     drop_dis;
  logic                     fill;
  core_id_t                 slot_dst;
  core_id_t                 slot_dst_q;
  logic                     fill_q;
  logic                     build_fill_q;
  logic                     restart_cell_q;
  logic                     tail_fill_q;
  logic                     tail_restart_q;
  logic                     sleep_cell_q;
  logic                     build_sleep_q;
  logic                     tail_sleep_q;
  logic                     sleep_out_q;
  logic                     sleep_next_q;
  logic                     fill_out_q;

  logic                     sending;
  st_cnt_t                  owed_q;
  logic                     owed;
  logic                     take_st;
  logic                     take_dis;
  logic                     take_data;
  logic                     pop_dis;
  addr_t                    raddr;
  entry_t                   rentry;
  logic                     take_q;
  logic                     take_data_q;
  mqv_hdr_t                 piggy_q;
  mqv_hdr_t                 slot_piggy;
  logic                     pair_open;
  pointer_t                 report_ptr_q;
  logic                     report_step;

  core_id_t                 static_dst;
  mqv_hdr_t                 build_hdr;
  payload_t                 build_pay;
  mqv_hdr_t                 build_hdr_q;
  payload_t                 build_pay_q;
  logic                     build_valid_q;
  logic                     build_data_q;
  logic                     crc_start_q;
  body_t                    body;
  logic                     crc_done;
  logic      [        31:0] crc;

  tail_t                    tail_q;
  logic                     tail_valid_q;
  logic                     tail_data_q;
  beat_t                    beat_d;
  logic                     valid_d;
  logic                     sof_d;
  beat_t                    beat_q;
  logic                     valid_q;
  logic                     sof_q;
  logic                     cells_q;
  logic                     idle_q;

  logic      [DropCntW-1:0] drop_pend_q;
  logic      [DropCntW-1:0] drop_pend_d;
  logic      [DropCntW-1:0] killed;

  assign static_dst = core_id_i + core_id_t'(link_i);

  // ==========================================================================
  // Slot state
  // ==========================================================================

  // A slot timer realign moves phase 0 under the cells in flight. They are
  // dropped and counted, and their remaining beats are not driven, so no beat
  // ever leaves out of phase.
  assign slot_edge  = synced_i && (phase_i == 2'd0);
  assign slip       = synced_i && synced_q && (phase_i != phase_q + 2'd1);
  assign kill       = !synced_i || slip;

  // The sleep control gives the quiet slots. DOWN wins, and a RESTART run
  // waits while the link is still in SLEEP or WAKE.
  always_comb begin
    state_d = state_q;
    if (!synced_i) begin
      state_d = TxDown;
    end else if (slot_edge) begin
      if (!enable_i) begin
        state_d = TxDown;
      end else if (quiet_i) begin
        state_d = sleep_i ? TxSleep : TxWake;
      end else if (restart_i) begin
        state_d = TxRestart;
      end else begin
        state_d = TxAwake;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= TxDown;
      alive_q  <= 1'b0;
      synced_q <= 1'b0;
      phase_q  <= '0;
    end else begin
      state_q  <= state_d;
      alive_q  <= 1'b1;
      synced_q <= synced_i;
      phase_q  <= phase_i;
    end
  end

  // ==========================================================================
  // Clock gate
  // ==========================================================================

  // The take stage, the queue and the state stay on the free clock, and the
  // gate covers the build, CRC and beat stages. A cell taken at phase 0 is in
  // those stages until phase 3 of its own slot, so the gate is open while
  // either the state set at the last edge or the state of the slot before it
  // sends. Both flops read DOWN from reset and from a loss of sync.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_next_q <= 1'b1;
      quiet_slot_q <= 1'b1;
    end else begin
      quiet_next_q <= (state_d == TxDown) || (state_d == TxSleep);
      if (!synced_i) begin
        quiet_slot_q <= 1'b1;
      end else if (slot_edge) begin
        quiet_slot_q <= quiet_next_q;
      end
    end
  end

  assign gate_en = !alive_q || clk_hold_i || !quiet_next_q || !quiet_slot_q;

  mqv_clock_gate u_gate (
      .clk_i    (clk_i),
      .en_i     (gate_en),
      .test_en_i(1'b0),
      .clk_o    (gated_clk)
  );

  // ==========================================================================
  // Queue write
  // ==========================================================================

  assign st_full    = (st_cnt_q == st_cnt_t'(StDepth));
  assign dis_full   = (dis_cnt_q == dis_cnt_t'(DisDepth));
  assign tx_ready_o = alive_q && (tx_i.discharge ? !dis_full : !st_full);
  assign push       = tx_valid_i && tx_ready_o;
  assign push_st    = push && !tx_i.discharge;
  assign push_dis   = push && tx_i.discharge;

  // A cell toward a quiet peer was picked before the restart and never leaves
  assign push_dead  = peer_restart_i[tx_i.voq.om] || peer_quiet_i[tx_i.voq.om];

  // Bytes past the length go out as zero whatever the buffer held
  always_comb begin
    for (int unsigned p = 0; p < PayloadBytes; p++) begin
      keep_mask[8*p+:8] = (p < 32'(tx_i.len)) ? 8'hFF : 8'h00;
    end
  end

  always_comb begin
    wentry.data     = tx_i.data & keep_mask;
    wentry.voq      = tx_i.voq;
    wentry.len      = tx_i.len;
    wentry.sop      = tx_i.sop;
    wentry.eop      = tx_i.eop;
    wentry.pair_seq = pair_seq_i;
    wentry.flow_seq = flow_seq_i;
    if (tx_i.discharge) begin
      waddr = addr_t'(StDepth) + addr_t'(dis_wr_q);
    end else begin
      waddr = addr_t'(st_wr_q);
    end
  end

  mqv_ram_1r1w #(
      .Depth(QDepth),
      .Width($bits(entry_t))
  ) u_queue_ram (
      .clk_i  (clk_i),
      .we_i   (push),
      .waddr_i(waddr),
      .wdata_i(wentry),
      .re_i   (take_data),
      .raddr_i(raddr),
      .rdata_o(rentry)
  );

  // ==========================================================================
  // Queue pointers
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_wr_q  <= '0;
      st_rd_q  <= '0;
      st_cnt_q <= '0;
    end else begin
      if (push_st) begin
        st_wr_q <= (st_wr_q == st_ptr_t'(StDepth - 1)) ? '0 : st_wr_q + st_ptr_t'(1);
      end
      if (take_st) begin
        st_rd_q <= (st_rd_q == st_ptr_t'(StDepth - 1)) ? '0 : st_rd_q + st_ptr_t'(1);
      end
      if (push_st && !take_st) begin
        st_cnt_q <= st_cnt_q + st_cnt_t'(1);
      end else if (take_st && !push_st) begin
        st_cnt_q <= st_cnt_q - st_cnt_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dis_wr_q  <= '0;
      dis_rd_q  <= '0;
      dis_cnt_q <= '0;
    end else begin
      if (push_dis) begin
        dis_wr_q <= (dis_wr_q == dis_ptr_t'(DisDepth - 1)) ? '0 : dis_wr_q + dis_ptr_t'(1);
      end
      if (pop_dis) begin
        dis_rd_q <= (dis_rd_q == dis_ptr_t'(DisDepth - 1)) ? '0 : dis_rd_q + dis_ptr_t'(1);
      end
      if (push_dis && !pop_dis) begin
        dis_cnt_q <= dis_cnt_q + dis_cnt_t'(1);
      end else if (pop_dis && !push_dis) begin
        dis_cnt_q <= dis_cnt_q - dis_cnt_t'(1);
      end
    end
  end

  // Discharge slot and OM of each staged cell, kept beside the RAM
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dis_target_q <= '0;
      dis_om_q     <= '0;
    end else if (push_dis) begin
      dis_target_q[dis_wr_q] <= tx_i.target;
      dis_om_q[dis_wr_q]     <= tx_i.voq.om;
    end
  end

  // ==========================================================================
  // Drops toward a restarted peer
  // ==========================================================================

  // Cells toward the peer are marked, not removed, so that the static
  // releases and the staged slots keep their order. A marked cell is taken
  // as usual and replaced by the cell that the slot would carry without it.
  // Every static cell goes to the link's own destination.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_dead_q  <= '0;
      dis_dead_q <= '0;
    end else begin
      if (peer_restart_i[static_dst]) begin
        st_dead_q <= '1;
      end
      if (push_st) begin
        st_dead_q[st_wr_q] <= push_dead;
      end
      for (int unsigned k = 0; k < DisDepth; k++) begin
        if (peer_restart_i[dis_om_q[k]]) begin
          dis_dead_q[k] <= 1'b1;
        end
      end
      if (push_dis) begin
        dis_dead_q[dis_wr_q] <= push_dead;
      end
    end
  end

  // ==========================================================================
  // Take at phase 0
  // ==========================================================================

  // A static cell waits in the queue until the dispatcher releases its pick.
  // Releases that find the link disabled or a late discharge slot are owed
  // and paid in order later.
  assign owed = (owed_q != '0) || static_due_i;
  // A staged cell goes only in its own discharge slot. One that finds the
  // link disabled there, or whose slot has passed without a slot edge (sync
  // lost), is dropped at the next slot edge, one per slot.
  assign dis_due = (dis_cnt_q != '0) && (dis_target_q[dis_rd_q] == depart_slot_i);
  assign dis_stale = (dis_cnt_q != '0) &&
      (target_t'(depart_slot_i - dis_target_q[dis_rd_q]) < target_t'(1 << (TargetBits - 1))) &&
      !dis_due;
  assign sending = slot_edge && (state_d == TxAwake || state_d == TxRestart);
  assign restart_slot = (state_d == TxRestart) && !dis_slot_i;
  assign take_dis = sending && dis_slot_i && dis_due;
  assign take_st = sending && !dis_slot_i && owed && (st_cnt_q != '0);
  assign st_live = !st_dead_q[st_rd_q] && !peer_restart_i[static_dst] && !restart_slot;
  assign dis_live = !dis_dead_q[dis_rd_q] && !peer_restart_i[dis_om_q[dis_rd_q]];
  assign take_st_live = take_st && st_live;
  assign take_dis_live = take_dis && dis_live;
  assign take_data = take_st_live || take_dis_live;
  assign dead_drop = (take_st && !st_live) || (take_dis && !dis_live);
  assign drop_dis = slot_edge && (dis_due || dis_stale) && !take_dis;
  assign pop_dis = take_dis || drop_dis;
  assign fill = dis_slot_i && !take_dis_live;
  assign slot_dst = dis_slot_i ? core_id_i + core_id_t'(dis_shift_i) : static_dst;
  assign raddr = take_dis ? addr_t'(StDepth) + addr_t'(dis_rd_q) : addr_t'(st_rd_q);

  assign static_depart_o = take_st;

  // The pair's messages go with the static cell of the slot, except RESTART
  assign crd_sent_o = sending && (slot_dst == static_dst) && !restart_slot;

  // Sequence report of the slot, VOQ {slot_dst, pointer}. Its counts are
  // read from the stamp registers in this same cycle, before this cycle's
  // stamps, so a cell stamped now is not counted in them.
  assign report_voq_o = mqv_voq_t'({slot_dst, report_ptr_q});

  // A pair in its restart or quiet period gets empty credit and report
  // fields. A field chosen before the restart would otherwise carry a count
  // from before it, and could reach the peer after the peer's own quiet
  // period has ended.
  assign pair_open = !peer_restart_i[slot_dst] && !peer_quiet_i[slot_dst];

  always_comb begin
    slot_piggy           = slot_hdr_i & PiggyMask;
    slot_piggy.req_valid = 1'b0;
    slot_piggy.req_voq   = '0;
    slot_piggy.req_count = '0;
    slot_piggy.gnt_valid = 1'b0;
    slot_piggy.gnt_flow  = '0;
    slot_piggy.gnt_count = '0;
    if (pair_open) begin
      slot_piggy.req_valid = crd_req_i[slot_dst].valid;
      slot_piggy.req_voq   = crd_req_i[slot_dst].entry;
      slot_piggy.req_count = crd_req_i[slot_dst].count;
      slot_piggy.gnt_valid = crd_gnt_i[slot_dst].valid;
      slot_piggy.gnt_flow  = crd_gnt_i[slot_dst].entry;
      slot_piggy.gnt_count = crd_gnt_i[slot_dst].count;
      slot_piggy.eop       = 1'b1;
      slot_piggy.port      = report_voq_o.port;
      slot_piggy.cls       = report_voq_o.cls;
      slot_piggy.pair_seq  = report_pair_i;
      slot_piggy.flow_seq  = report_count_i[FlowSeqBits-1:0];
      slot_piggy.sop       = report_count_i[FlowSeqBits];
    end
  end
  assign dis_depart_o = pop_dis;

  // The pointer moves at the take of an IDLE or SLEEP cell with a report on
  // the pair's own path, the cells that carry the pair's messages. It moves
  // even when a realign later cuts the cell, because the receiver takes
  // reports of any VOQ in any order.
  assign report_step  = crd_sent_o && !take_data && pair_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_ptr_q <= '0;
    end else if (report_step) begin
      report_ptr_q <= report_ptr_q + pointer_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + st_cnt_t'(static_due_i) - st_cnt_t'(take_st);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q       <= 1'b0;
      take_data_q  <= 1'b0;
      restart_q    <= 1'b0;
      sleep_cell_q <= 1'b0;
      piggy_q      <= '0;
      fill_q       <= 1'b0;
      slot_dst_q   <= '0;
    end else begin
      take_q       <= sending;
      take_data_q  <= take_data;
      restart_q    <= sending && restart_slot;
      sleep_cell_q <= sending && sleep_cell_i && !take_data && !restart_slot;
      fill_q       <= sending && fill;
      if (slot_edge) begin
        piggy_q    <= slot_piggy;
        slot_dst_q <= slot_dst;
      end
    end
  end

  // ==========================================================================
  // Header and build register, phase 1
  // ==========================================================================

  always_comb begin
    build_hdr       = piggy_q;
    build_hdr.src   = core_id_i;
    build_hdr.dst   = slot_dst_q;
    build_hdr.ctype = CellIdle;
    build_pay       = '0;
    if (restart_q) begin
      build_hdr       = '0;
      build_hdr.src   = core_id_i;
      build_hdr.dst   = slot_dst_q;
      build_hdr.ctype = CellRestart;
    end else if (sleep_cell_q) begin
      build_hdr.ctype = CellSleep;
    end else if (take_data_q) begin
      build_hdr.ctype    = CellData;
      build_hdr.dst      = rentry.voq.om;
      build_hdr.port     = rentry.voq.port;
      build_hdr.cls      = rentry.voq.cls;
      build_hdr.pair_seq = rentry.pair_seq;
      build_hdr.flow_seq = rentry.flow_seq;
      build_hdr.sop      = rentry.sop;
      build_hdr.eop      = rentry.eop;
      build_hdr.len      = rentry.len;
      build_pay          = rentry.data;
    end
  end

  always_ff @(posedge gated_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      build_hdr_q    <= '0;
      build_pay_q    <= '0;
      build_valid_q  <= 1'b0;
      build_data_q   <= 1'b0;
      build_fill_q   <= 1'b0;
      crc_start_q    <= 1'b0;
      restart_cell_q <= 1'b0;
      build_sleep_q  <= 1'b0;
    end else begin
      crc_start_q <= 1'b0;
      if (kill) begin
        build_valid_q <= 1'b0;
      end else if (phase_i == 2'd1) begin
        build_valid_q  <= take_q;
        build_data_q   <= take_data_q;
        build_fill_q   <= fill_q;
        crc_start_q    <= take_q;
        restart_cell_q <= restart_q;
        build_sleep_q  <= sleep_cell_q;
        if (take_q) begin
          build_hdr_q <= build_hdr;
          build_pay_q <= build_pay;
        end
      end
    end
  end

  assign body = {build_pay_q, build_hdr_q};

  // ==========================================================================
  // CRC, phases 2 to 1
  // ==========================================================================

  mqv_crc32_gen u_crc (
      .clk_i    (gated_clk),
      .rst_ni   (rst_ni),
      .start_i  (crc_start_q),
      .hdr_i    (build_hdr_q),
      .payload_i(build_pay_q),
      .done_o   (crc_done),
      .crc_o    (crc)
  );

  // ==========================================================================
  // Beats, beat b driven in phase b
  // ==========================================================================

  always_comb begin
    beat_d  = '0;
    valid_d = 1'b0;
    sof_d   = 1'b0;
    unique case (phase_i)
      2'd3: begin
        beat_d  = body[0*BeatBits+:BeatBits];
        valid_d = build_valid_q;
        sof_d   = build_valid_q;
      end
      2'd0: begin
        beat_d  = body[1*BeatBits+:BeatBits];
        valid_d = build_valid_q;
      end
      2'd1: begin
        beat_d  = body[2*BeatBits+:BeatBits];
        valid_d = build_valid_q;
      end
      2'd2: begin
        beat_d  = {crc, tail_q};
        valid_d = tail_valid_q;
      end
    endcase

    // Zero between cells, the value that a closed gate holds
    if (!valid_d) begin
      beat_d = '0;
    end
  end

  always_ff @(posedge gated_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q         <= '0;
      tail_valid_q   <= 1'b0;
      tail_data_q    <= 1'b0;
      tail_fill_q    <= 1'b0;
      tail_restart_q <= 1'b0;
      tail_sleep_q   <= 1'b0;
      fill_out_q     <= 1'b0;
      beat_q         <= '0;
      valid_q        <= 1'b0;
      sof_q          <= 1'b0;
      cells_q        <= 1'b0;
      idle_q         <= 1'b0;
    end else begin
      if (kill || phase_i == 2'd3) begin
        tail_valid_q <= 1'b0;
      end else if (phase_i == 2'd1) begin
        tail_q         <= body[(SlotBeats-1)*BeatBits+:TailBits];
        tail_valid_q   <= build_valid_q;
        tail_data_q    <= build_data_q;
        tail_fill_q    <= build_fill_q;
        tail_restart_q <= restart_cell_q;
        tail_sleep_q   <= build_sleep_q;
      end
      beat_q <= beat_d;
      valid_q <= valid_d && !kill;
      sof_q <= sof_d && !kill;
      cells_q <= (phase_i == 2'd2) && tail_valid_q && tail_data_q && !kill;
      idle_q <= (phase_i == 2'd2) && tail_valid_q && !tail_data_q && !tail_restart_q &&
          !tail_sleep_q && !kill;
      fill_out_q <= (phase_i == 2'd2) && tail_valid_q && !tail_data_q && tail_fill_q && !kill;
    end
  end

  // A kill in the cycle of a beat stops that beat as well
  assign lnk_data_o  = beat_q;
  assign lnk_valid_o = valid_q && !kill;
  assign lnk_sof_o   = sof_q && !kill;

  // A link that sends a SLEEP cell in the next slot counts as asleep
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sleep_next_q <= 1'b0;
    end else if (!synced_i) begin
      sleep_next_q <= 1'b0;
    end else if (slot_edge) begin
      sleep_next_q <= sending && sleep_cell_i;
    end
  end

  // The state is set at phase 0 of the slot before the one it covers, so the
  // sleep output is taken at phase 3 to cover all four cycles of its slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sleep_out_q <= 1'b0;
    end else if (!synced_i) begin
      sleep_out_q <= 1'b0;
    end else if (phase_i == 2'd3) begin
      sleep_out_q <= (state_q == TxSleep);
    end
  end

  assign lnk_sleep_o = sleep_out_q;
  assign awake_o     = (state_q != TxSleep) && (state_q != TxWake) && !sleep_next_q;
  assign data_o      = take_data;
  assign owed_o      = (owed_q != '0);

  // ==========================================================================
  // Counters
  // ==========================================================================

  // Up to two DATA cells die in one kill and the event is one bit wide, so
  // the drops are queued and reported one per cycle.
  always_comb begin
    killed = '0;
    if (kill) begin
      killed = DropCntW'(take_q && take_data_q) + DropCntW'(build_valid_q && build_data_q) +
          DropCntW'(tail_valid_q && tail_data_q);
    end
    killed = killed + DropCntW'(drop_dis) + DropCntW'(dead_drop);
    drop_pend_d = drop_pend_q + killed - DropCntW'(drop_pend_q != '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_pend_q <= '0;
    end else begin
      drop_pend_q <= drop_pend_d;
    end
  end

  assign cells_tx_o   = cells_q && !kill;
  assign idle_tx_o    = idle_q && !kill;
  assign idle_fill_o  = fill_out_q && !kill;
  assign stage_drop_o = (drop_pend_q != '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (StDepth >= 1 && DisDepth >= 1)
    else $fatal(1, "both TX queues need at least one entry");
    assert (TailBits + 32 == BeatBits)
    else $fatal(1, "cell layout does not match the beat width");
  end

  // verilog_format: off
  a_tx_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_valid_i && !tx_ready_o |=> tx_valid_i && $stable(tx_i));

  a_beat_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lnk_valid_o && phase_i != 2'd0 |-> $past(lnk_valid_o) && phase_i == phase_q + 2'd1);
  // verilog_format: on

  a_static_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_st |-> st_cnt_q < st_cnt_t'(StDepth));

  a_dis_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_dis |-> dis_cnt_q < dis_cnt_t'(DisDepth));

  a_static_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) st_cnt_q <= st_cnt_t'(StDepth));

  a_dis_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dis_cnt_q <= dis_cnt_t'(DisDepth));

  a_static_not_in_discharge :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_st |-> !dis_slot_i);

  // A staged cell leaves in its own slot or is dropped there and counted
  a_staged_in_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_dis |-> dis_slot_i && dis_target_q[dis_rd_q] == depart_slot_i);

  a_staged_slot_is_discharge :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sending && dis_due |-> dis_slot_i);

  a_dis_drop_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop_dis |=> drop_pend_q != '0);

  // A staged cell reaches its queue before the slot edge that sends it
  a_dis_push_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !synced_i)
      push_dis |-> target_t'(tx_i.target - depart_slot_i) inside {[1 : StageLeadSlots]});

  // A released cell is in the queue when its slot comes, so every static
  // cell departs exactly in its due slot while the link is enabled
  // A RESTART slot toward the static peer never drops a live cell
  a_restart_slot_dead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_st && restart_slot |-> st_dead_q[st_rd_q] || peer_restart_i[static_dst]);

  a_static_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sending && !dis_slot_i && owed |-> st_cnt_q != '0);

  a_owed_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(owed_q) + 32'(static_due_i) <= StDepth);

  a_due_on_slot_edge :
  assert property (@(posedge clk_i) disable iff (!rst_ni) static_due_i |-> slot_edge);

  a_static_dst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_st |-> tx_i.voq.om == static_dst);

  a_cell_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push |-> tx_i.len >= 8'd1 && tx_i.len <= 8'(PayloadBytes));

  // Checked from the third clock edge of reset on, because a reset held low
  // from time zero clears the flops only at the first edge in simulation.
  logic [1:0] reset_edges_q;
  initial reset_edges_q = 2'd0;
  always @(posedge clk_i) begin
    if (rst_ni) begin
      reset_edges_q <= 2'd0;
    end else if (reset_edges_q != 2'd3) begin
      reset_edges_q <= reset_edges_q + 2'd1;
    end
  end

  a_no_ready_in_reset :
  assert property (@(posedge clk_i) reset_edges_q == 2'd3 && !rst_ni |-> !tx_ready_o);

  a_sof_phase0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lnk_sof_o |-> lnk_valid_o && phase_i == 2'd0);

  a_beat_phase0_sof :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lnk_valid_o && phase_i == 2'd0 |-> lnk_sof_o);

  a_valid_synced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lnk_valid_o |-> synced_i);

  a_crc_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tail_valid_q && phase_i == 2'd2 |-> crc_done);

  a_drop_pend_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(drop_pend_q) + 32'(killed) - 32'(drop_pend_q != '0) <= DropMax);

  a_no_beat_asleep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lnk_sleep_o |-> !lnk_valid_o);

  a_no_data_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_edge && quiet_i && enable_i && !restart_i |-> !(owed && st_cnt_q != '0));

  // A closed gate holds no cell in the gated stages
  a_gate_closed_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !gate_en |-> state_q inside {TxDown, TxSleep} && !take_q && !build_valid_q &&
      !crc_start_q && !tail_valid_q && !valid_q && !cells_q && !idle_q && !fill_out_q);

  a_sleep_cell_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sending && sleep_cell_i |-> !take_data && !dis_slot_i);
`endif

endmodule
