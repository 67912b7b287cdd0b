// ============================================================================
// mqv_pkg.sv : shared types, configuration and cell format
// ============================================================================

package mqv_pkg;

  // ==========================================================================
  // Build-time configuration
  // ==========================================================================

  // Core, port and link counts are fixed at 8 in this release because the
  // header fields are sized for them. Buffer, bank and window sizes scale.
  typedef struct packed {
    int unsigned NumCores;
    int unsigned NumPorts;
    int unsigned NumLinks;
    int unsigned NumClasses;
    int unsigned IbufCells;
    int unsigned IbufBanks;
    int unsigned EbufCells;
    int unsigned EbufBanks;
    int unsigned WindowCells;
    int unsigned MaxPktCells;
    int unsigned TxStaticDepth;
    int unsigned TxDischargeDepth;
    int unsigned EligLagSlots;
    int unsigned PickLeadSlots;
    int unsigned SPrepSlots;
  } mqv_cfg_t;

  localparam mqv_cfg_t MqvDefaultCfg = '{
      NumCores:         8,
      NumPorts:         8,
      NumLinks:         8,
      NumClasses:       4,
      IbufCells:        8192,
      IbufBanks:        8,
      EbufCells:        4096,
      EbufBanks:        8,
      WindowCells:      256,
      MaxPktCells:      40,
      TxStaticDepth:    4,
      TxDischargeDepth: 5,
      EligLagSlots:     3,
      PickLeadSlots:    4,
      SPrepSlots:       6
  };

  // Layout build with smaller buffers. Logic per VOQ, port, link and beat
  // is kept, and only the RAM depths and the counts sized from them shrink.
  localparam mqv_cfg_t MqvLayoutCfg = '{
      NumCores:         8,
      NumPorts:         8,
      NumLinks:         8,
      NumClasses:       4,
      IbufCells:        2048,
      IbufBanks:        8,
      EbufCells:        1024,
      EbufBanks:        8,
      WindowCells:      64,
      MaxPktCells:      40,
      TxStaticDepth:    4,
      TxDischargeDepth: 5,
      EligLagSlots:     3,
      PickLeadSlots:    4,
      SPrepSlots:       6
  };

  // ==========================================================================
  // Fixed format constants
  // ==========================================================================

  localparam int unsigned BeatBits      = 512;
  localparam int unsigned BeatBytes     = 64;
  localparam int unsigned SlotBeats     = 4;
  localparam int unsigned CellBytes     = 256;
  localparam int unsigned HdrBytes      = 12;
  localparam int unsigned PayloadBytes  = 240;
  localparam int unsigned PayloadBits   = PayloadBytes * 8;
  localparam int unsigned CellBits      = CellBytes * 8;
  localparam int unsigned CrcByteOffset = 252;
  localparam int unsigned MaxPktBytes   = 9600;
  localparam int unsigned SlotBits      = 16;
  localparam int unsigned TargetBits    = 7;
  localparam int unsigned PairSeqBits   = 9;
  localparam int unsigned FlowSeqBits   = 6;
  localparam int unsigned StampCountBits = FlowSeqBits + 1;
  localparam int unsigned SkipBits      = 12;
  localparam int unsigned NumVoqs       = 256;
  localparam int unsigned CtrBits       = 48;

  // ==========================================================================
  // Identifiers
  // ==========================================================================

  typedef logic [2:0] core_id_t;
  typedef logic [2:0] port_id_t;
  typedef logic [2:0] link_id_t;
  typedef logic [1:0] cls_t;
  typedef logic [SlotBits-1:0] slot_t;
  typedef logic [TargetBits-1:0] target_t;
  typedef logic [PairSeqBits-1:0] pair_seq_t;
  typedef logic [FlowSeqBits-1:0] flow_seq_t;
  typedef logic [StampCountBits-1:0] stamp_count_t;
  typedef logic [7:0] cell_len_t;
  typedef logic [PayloadBits-1:0] payload_t;
  typedef logic [BeatBits-1:0] beat_t;

  // VOQ index {om, port, class}; flat index is om*32 + port*4 + class
  typedef struct packed {
    core_id_t om;
    port_id_t port;
    cls_t     cls;
  } mqv_voq_t;

  // Egress flow {source, port, class}
  typedef struct packed {
    core_id_t src;
    port_id_t port;
    cls_t     cls;
  } mqv_flow_t;

  // ==========================================================================
  // Cell header, 96 bits in bytes 0 to 11 (byte 0 in bits 7:0)
  // ==========================================================================

  typedef enum logic [1:0] {
    CellIdle    = 2'd0,
    CellData    = 2'd1,
    CellSleep   = 2'd2,
    CellRestart = 2'd3
  } mqv_cell_type_e;

  typedef struct packed {
    logic           discharge;
    logic [2:0]     shift;
  } mqv_dec_entry_t;

  // Field order runs from bit 95 down to bit 0
  typedef struct packed {
    mqv_dec_entry_t [3:0] dec_entry;     // 95:80, entry e is target - 3 + e
    target_t              dec_target;    // 79:73
    logic                 dec_arbiter;   // 72
    logic [6:0]           gnt_count;     // 71:65
    logic [4:0]           gnt_flow;      // 64:60, {port, class}
    logic                 gnt_valid;     // 59
    logic [6:0]           req_count;     // 58:52
    logic [4:0]           req_voq;       // 51:47, {port, class}
    logic                 req_valid;     // 46
    logic [7:0]           row;           // 45:38
    cell_len_t            len;           // 37:30
    logic                 eop;           // 29
    logic                 sop;           // 28
    flow_seq_t            flow_seq;      // 27:22
    pair_seq_t            pair_seq;      // 21:13
    cls_t                 cls;           // 12:11
    port_id_t             port;          // 10:8
    core_id_t             dst;           // 7:5
    core_id_t             src;           // 4:2
    mqv_cell_type_e       ctype;         // 1:0
  } mqv_hdr_t;

  // ==========================================================================
  // Host AXI4-Stream and APB4 defaults for the type parameters
  // ==========================================================================

  typedef struct packed {
    logic        tvalid;
    logic [511:0] tdata;
    logic [63:0] tkeep;
    logic        tlast;
    logic [2:0]  tid;
    logic [5:0]  tdest;
    logic [1:0]  tuser;
  } mqv_axis_req_t;

  typedef struct packed {
    logic tready;
  } mqv_axis_rsp_t;

  typedef struct packed {
    logic        psel;
    logic        penable;
    logic        pwrite;
    logic [11:0] paddr;
    logic [31:0] pwdata;
    logic [3:0]  pstrb;
    logic [2:0]  pprot;
  } mqv_apb_req_t;

  typedef struct packed {
    logic        pready;
    logic [31:0] prdata;
    logic        pslverr;
  } mqv_apb_rsp_t;

  // ==========================================================================
  // Ingress path transfers
  // ==========================================================================

  // Payload byte p of a cell sits in bits 8p+7:8p of payload_t

  // Host ingress to IBM, one cell of the current packet on a channel
  typedef struct packed {
    payload_t  data;
    cell_len_t len;
    logic      sop;
    logic      eop;
  } mqv_icell_t;

  // Host ingress to IBM, packet end on a channel after its last cell
  typedef struct packed {
    logic      commit;
    mqv_voq_t  voq;
    target_t   slot;
  } mqv_pkt_end_t;

  // IBM enqueue event, a whole packet appended to a VOQ
  typedef struct packed {
    mqv_voq_t   voq;
    port_id_t   chan;
    logic [5:0] cells;
    target_t    slot;
  } mqv_enq_ev_t;

  // Dispatcher to IBM, one dequeue from a group
  typedef struct packed {
    mqv_voq_t voq;
    link_id_t link;
    logic     discharge;
    target_t  target;
  } mqv_deq_req_t;

  // IBM to link TX, one cell entering a TX queue
  typedef struct packed {
    payload_t  data;
    mqv_voq_t  voq;
    cell_len_t len;
    logic      sop;
    logic      eop;
    logic      discharge;
    target_t   target;
  } mqv_tx_cell_t;

  // ==========================================================================
  // Egress path transfers
  // ==========================================================================

  // Link RX to resequencer, one good cell for this core
  typedef struct packed {
    mqv_hdr_t hdr;
    payload_t data;
  } mqv_rx_cell_t;

  // Resequencer to egress buffer, one cell or notice released in pair order
  typedef struct packed {
    mqv_flow_t              flow;
    flow_seq_t              flow_seq;
    logic                   sop;
    logic                   eop;
    cell_len_t              len;
    logic [11:0]            addr;
    logic [SkipBits-1:0]    skip_total;
    logic                   lost;
    logic                   notice;
  } mqv_rel_cell_t;

  // Sequence report of a source, taken by the resequencer and the egress
  // credit scheduler alike
  typedef struct packed {
    port_id_t     port;
    cls_t         cls;
    stamp_count_t count;
    pair_seq_t    pos;
  } mqv_report_t;

  // ==========================================================================
  // Discharge slots
  // ==========================================================================

  // Slots from a staging slot to its discharge slot, and the latency bound
  // margin that a lead must leave over the chassis latency
  localparam int unsigned StageLeadSlots = 6;
  localparam int unsigned LeadMarginSlots = 13;
  localparam int unsigned RowLagSlots = 3;
  localparam int unsigned DischargeCells = 8;

  // Decision fields of a header, bits 95:72
  typedef struct packed {
    mqv_dec_entry_t [3:0] entry;
    target_t              target;
    logic                 arbiter;
  } mqv_hdr_dec_t;

  // Follower table read by dispatch and link TX, updated at each slot start:
  // depart is slot + 1, pick is slot + 4 and stage is slot + 6 (in time)
  typedef struct packed {
    mqv_dec_entry_t depart;
    logic           depart_late;
    mqv_dec_entry_t pick;
    mqv_dec_entry_t stage;
  } mqv_dec_view_t;

  typedef struct packed {
    logic       dis_slot;
    logic       dis_late;
    logic       arb_order;
    logic [7:0] idle_fill;
  } mqv_dis_ev_t;

  // ==========================================================================
  // Run-time configuration, active copy from the register block
  // ==========================================================================

  typedef struct packed {
    logic [3:0][13:0] voq_thresh;
    logic [3:0][13:0] shared_thresh;
    logic [7:0][13:0] drr_quantum;
    logic [9:0]       loss_timeout;
    logic [11:0]      reasm_timeout;
    logic [3:0]       down_crc;
    logic [3:0]       up_good;
    logic [7:0]       tx_enable;
    logic [6:0]       arb_lead;
    logic [5:0]       arb_max_lat;
    logic [5:0]       arb_spacing;
    logic [7:0]       arb_row_age;
    logic [13:0]      load_on;
    logic [13:0]      load_off;
  } mqv_rt_cfg_t;

  localparam mqv_rt_cfg_t MqvRtCfgReset = '{
      voq_thresh:    {4{14'd1024}},
      shared_thresh: {14'd6144, 14'd6912, 14'd7488, 14'd7872},
      drr_quantum:   {8{14'd240}},
      loss_timeout:  10'd48,
      reasm_timeout: 12'd1024,
      down_crc:      4'd4,
      up_good:       4'd4,
      tx_enable:     8'hff,
      arb_lead:      7'd64,
      arb_max_lat:   6'd40,
      arb_spacing:   6'd2,
      arb_row_age:   8'd16,
      load_on:       14'd8,
      load_off:      14'd4
  };

  // ==========================================================================
  // Power and recovery
  // ==========================================================================

  // Slots of a load measurement period and the bank count of the set size
  localparam int unsigned LoadPeriodSlots = 256;
  localparam int unsigned LoadBits        = 11;
  localparam int unsigned QuietMin        = 81;
  localparam int unsigned QuietLatMargin  = 4;

  typedef struct packed {
    logic                bank_sleep;
    logic                link_sleep;
    logic [7:0]          sleep_idle;
    logic [1:0]          wake_slots;
    logic [LoadBits-1:0] sleep_level;
    logic [7:0]          quiet;
    logic [5:0]          bank_wake;
    logic [5:0]          bank_fill;
    logic [3:0]          bank_min;
    logic [7:0]          bank_hold;
  } mqv_pwr_cfg_t;

  localparam mqv_pwr_cfg_t MqvPwrCfgReset = '{
      bank_sleep:  1'b0,
      link_sleep:  1'b0,
      sleep_idle:  8'd8,
      wake_slots:  2'd2,
      sleep_level: 11'd222,
      quiet:       8'd96,
      bank_wake:   6'd16,
      bank_fill:   6'd12,
      bank_min:    4'd1,
      bank_hold:   8'd16
  };

  // Hold bits of CLK_HOLD_UNIT
  typedef struct packed {
    logic       arbiter;
    logic [7:0] host;
    logic [7:0] bank;
    logic [7:0] rx;
  } mqv_clk_hold_t;

  // Field order follows the counter map, last field first
  typedef struct packed {
    logic       bank_wait;
    logic [7:0] restart_rx;
    logic [7:0] restart;
    logic [7:0] quiet_drop;
    logic [7:0] sleep_rx;
    logic [7:0] ctrl_tx;
    logic [7:0] sleep_tx;
    logic [7:0] sleep_slot;
    logic [7:0] bank_en;
  } mqv_pwr_ev_t;

  typedef struct packed {
    logic [7:0]          tx_sleep;
    logic [7:0]          bank_en;
    logic [LoadBits-1:0] load;
    logic [2:0]          bank_set;
  } mqv_pwr_status_t;

  // ==========================================================================
  // Counter events, one bit or one count per counter and cycle
  // ==========================================================================

  localparam int unsigned EvCountBits = 4;
  localparam int unsigned EvLostBits  = 8;

  // events of one counter in one cycle, 0 to 8
  typedef logic [EvCountBits-1:0] ev_count_t;

  typedef struct packed {
    logic [7:0] pkt_in;
    logic [7:0] drop_admit;
    logic [7:0] drop_tkeep;
    logic [7:0] drop_oversize;
  } mqv_ing_ev_t;

  typedef struct packed {
    logic [7:0] cells_tx;
    logic [7:0] idle_tx;
    logic [7:0] cells_rx;
    logic [7:0] idle_rx;
    logic [7:0] crc_err;
    logic [7:0] misroute;
    logic [7:0] down;
    logic [7:0] stage_drop;
  } mqv_link_ev_t;

  // Per source. A skip loses up to 255 entries at once.
  typedef struct packed {
    logic      [7:0][EvLostBits-1:0] lost;
    ev_count_t [7:0]                 late;
    ev_count_t [7:0]                 dup;
    ev_count_t [7:0]                 out_of_window;
    ev_count_t [7:0]                 no_buffer;
  } mqv_reseq_ev_t;

  // Per port. The two release lanes can each drop a packet of one port.
  typedef struct packed {
    logic [7:0]      pkt_out;
    logic [7:0][1:0] drop_gap;
    logic [7:0]      drop_timeout;
  } mqv_ebm_ev_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic [7:0] voq_index(mqv_voq_t voq);
    return {voq.om, voq.port, voq.cls};
  endfunction

  // ==========================================================================
  // Credits
  // ==========================================================================

  // Counts ride the header mod 128 and are applied when ahead by 1 to 63
  localparam int unsigned CreditCountBits = 7;
  localparam int unsigned PairEntries     = 32;
  localparam int unsigned CreditEntryBits = 5;
  localparam int unsigned PaceBits        = 20;
  localparam int unsigned PaceCharge      = 16 * PayloadBytes;
  localparam int unsigned PaceCap         = 16 * PaceCharge;
  localparam int unsigned GrantMargin     = 16;
  // Free cells kept past the margin for the write token of each of eight RX lanes
  localparam int unsigned FreeMargin      = GrantMargin + 8;
  localparam int unsigned LendCells       = 40;

  // Request field (bits 58:46) or grant field (bits 71:59) of a header
  typedef struct packed {
    logic [CreditCountBits-1:0] count;
    logic [CreditEntryBits-1:0] entry;
    logic                       valid;
  } mqv_credit_msg_t;

  // Credit registers, active copy
  typedef struct packed {
    logic [5:0]       window;
    logic [3:0][5:0]  allow;
    logic [7:0]       ctrl_wait;
    logic [3:0][3:0]  class_weight;
    logic [7:0][3:0]  src_weight;
    logic [12:0]      port_min;
    logic [12:0]      port_cap;
    logic [7:0][15:0] rate;
  } mqv_credit_cfg_t;

  // Reset values of a build. A small egress buffer cannot hold the standing
  // allowance of every flow beside the held-back packets, so it resets A to 0.
  function automatic mqv_credit_cfg_t mqv_credit_cfg_reset(int unsigned ebuf_cells);
    mqv_credit_cfg_t reset;
    reset.window       = 6'd48;
    reset.allow        = (ebuf_cells >= 2048) ? {4{6'd4}} : '0;
    reset.ctrl_wait    = 8'd16;
    reset.class_weight = {4{4'd1}};
    reset.src_weight   = {8{4'd1}};
    reset.port_min     = (ebuf_cells >= 896) ? 13'd64 : 13'(ebuf_cells / 8 - 48);
    reset.port_cap     = 13'(ebuf_cells / 4);
    reset.rate         = {8{16'd2083}};
    return reset;
  endfunction

  localparam mqv_credit_cfg_t MqvCreditCfgReset = mqv_credit_cfg_reset(MqvDefaultCfg.EbufCells);

  // Resequencer to egress scheduler, a cell taken into the window
  typedef struct packed {
    mqv_flow_t flow;
    cell_len_t len;
    logic      stored;
  } mqv_acc_ev_t;

  // Egress scheduler, one grant applied
  typedef struct packed {
    logic     valid;
    core_id_t src;
    cls_t     cls;
    logic     lent;
  } mqv_grant_t;

  typedef struct packed {
    logic [7:0] grant_rx;
    logic [7:0] stale_rx;
    logic [7:0] wake;
  } mqv_credit_ev_t;

  typedef struct packed {
    logic [7:0] grants;
    logic [7:0] lent;
    logic [7:0] no_space;
    logic [7:0] stale_rx;
    logic [7:0] wake;
  } mqv_ecs_ev_t;

  // First set bit of vec in the order start, start + 1, ... (mod 32), with
  // a found flag in the top bit
  function automatic logic [CreditEntryBits:0] first_from(logic [PairEntries-1:0] vec,
                                                    logic [CreditEntryBits-1:0] start);
    logic [PairEntries-1:0] turned;
    logic [CreditEntryBits:0] result;
    turned = (vec >> start) | (vec << (CreditEntryBits + 1)'(PairEntries - int'(start)));
    result = '0;
    for (int k = PairEntries - 1; k >= 0; k--) begin
      if (turned[k]) begin
        result = {1'b1, start + CreditEntryBits'(k)};
      end
    end
    return result;
  endfunction

endpackage
