// ============================================================================
// tb_mqv_link.sv : link layer testbench over an eight-core fabric
// ============================================================================

module tb_mqv_link;
  import mqv_pkg::*;

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  localparam int NumCores = 8;
  localparam int NumLinks = 8;
  localparam int StDepth = int'(MqvDefaultCfg.TxStaticDepth);
  localparam int DisDepth = int'(MqvDefaultCfg.TxDischargeDepth);
  localparam int LineSize = 512;
  localparam int FirstHop = 8;
  localparam int MaxSkew = 128;
  localparam int SyncStart = 40;
  localparam int SyncEvery = 512;
  localparam int EvWindow = 8;
  localparam int RxWindow = 8;
  localparam int MaxCycles = 60000;
  localparam int MaxVectors = 256;
  localparam int MaxReports = 40;
  localparam int ArbCore = 7;
  localparam mqv_hdr_dec_t ArbFlag = '{arbiter: 1'b1, target: '0, entry: '0};

  localparam string VectorFile = "dv/tests/cases/crc32_cells.hex";

  typedef logic [CellBits-1:0] image_t;
  typedef logic [CellBits-33:0] body_t;

  typedef enum int {
    EvCellsTx   = 0,
    EvIdleTx    = 1,
    EvStageDrop = 2,
    EvCellsRx   = 3,
    EvIdleRx    = 4,
    EvCrcErr    = 5,
    EvMisroute  = 6,
    EvDown      = 7,
    EvIdleFill  = 8,
    EvRestartRx = 9,
    EvUpRise    = 10
  } ev_kind_e;
  localparam int NumKinds = 11;

  typedef enum int {
    FaultNone    = 0,
    FaultCorrupt = 1,
    FaultGap     = 2,
    FaultSof     = 3,
    FaultNoSof   = 4
  } fault_e;

  // What the sequence report of a cell shows, for the closing tallies
  typedef struct packed {
    logic valid;
    logic zero;
    logic same_cycle;
    logic other_dst;
    logic count_wrap;
    logic pair_wrap;
    logic restarted;
    logic after_dead;
  } report_t;

  // Cell held in a TX queue of the model
  typedef struct packed {
    mqv_tx_cell_t tx;
    pair_seq_t    pair_seq;
    flow_seq_t    flow_seq;
    logic         dead;
  } qcell_t;

  // Cell expected on a TX link. A cell of a core in sleep mode may be
  // missing or go out as SLEEP, which the wire shows at its first beat.
  typedef struct packed {
    logic [63:0] start;
    logic        data;
    logic        fill;
    logic        restart;
    logic        maybe;
    logic        sleep;
    logic        step;
    report_t     report;
    image_t      image;
  } send_t;

  // Cell expected at an RX output
  typedef struct packed {
    logic [63:0]  stamp;
    mqv_rx_cell_t rx;
  } rx_exp_t;

  // Beat in a fabric delay line
  typedef struct packed {
    logic       valid;
    logic       sof;
    logic [1:0] index;
    beat_t      data;
  } fbeat_t;

  // ==========================================================================
  // Clock, checks and watchdog
  // ==========================================================================

  logic        clk = 1'b0;
  longint      cyc = 0;
  int unsigned n_pass = 0;
  int unsigned n_fail = 0;

  always #1 clk = ~clk;

  function automatic void fail(string msg);
    n_fail++;
    if (n_fail <= MaxReports) $display("[%0d] FAIL %s", cyc, msg);
  endfunction

  `define CHECK(cond, msg) \
    if (cond) n_pass++; \
    else fail($sformatf msg);

  always @(posedge clk) begin
    if (cyc > MaxCycles) begin
      $display("[%0d] FAIL watchdog expired", cyc);
      $display("%0d passed, %0d failed", n_pass, n_fail + 1);
      $fatal(1, "watchdog");
    end
  end

  // ==========================================================================
  // Reference CRC, table driven over bytes
  // ==========================================================================

  logic [31:0] crc_table[256];

  function automatic void build_crc_table();
    logic [31:0] value;
    for (int i = 0; i < 256; i++) begin
      value = 32'(i);
      for (int k = 0; k < 8; k++) value = value[0] ? (value >> 1) ^ 32'hEDB88320 : value >> 1;
      crc_table[i] = value;
    end
  endfunction

  function automatic logic [31:0] zlib_crc(body_t body);
    logic [31:0] state = 32'hFFFFFFFF;
    for (int i = 0; i < CrcByteOffset; i++) begin
      state = crc_table[state[7:0]^body[8*i+:8]] ^ (state >> 8);
    end
    return ~state;
  endfunction

  // Restart controls of each core, read by the header model
  logic         [NumCores-1:0] peer_restart  [NumCores];
  logic         [NumCores-1:0] peer_quiet    [NumCores];

  // Report state of the model: the counts before the stamps of the cycle,
  // each link's pointer, and the stamps since the last restart unwrapped
  pair_seq_t                   pair_snap     [NumCores] [NumCores];
  stamp_count_t                flow_snap     [NumCores] [ NumVoqs];
  logic         [         4:0] report_ptr    [NumCores] [NumLinks];
  int                          pair_total    [NumCores] [NumCores];
  int                          flow_total    [NumCores] [ NumVoqs];
  logic                        restarted     [NumCores] [NumCores];
  logic                        dead_seen     [NumCores] [NumCores];
  int                          report_voq_now[NumCores] [NumLinks];

  // Sequence report of an IDLE or SLEEP cell from link l toward hdr.dst,
  // from the counts as they stood before the stamps of the cycle
  function automatic mqv_hdr_t add_report(mqv_hdr_t hdr, int c, int l, output report_t report);
    int dst;
    int voq;
    dst                  = int'(hdr.dst);
    voq                  = dst * (NumVoqs / NumCores) + int'(report_ptr[c][l]);
    report               = '0;
    report_voq_now[c][l] = -1;
    if (peer_restart[c][dst] || peer_quiet[c][dst]) begin
      report.zero = 1'b1;
      return hdr;
    end
    report_voq_now[c][l] = voq;
    report.valid         = 1'b1;
    report.other_dst     = (dst != (c + l) % NumCores);
    // One stamp of the cycle may already be in the totals
    report.count_wrap    = (flow_total[c][voq] > 128);
    report.pair_wrap     = (pair_total[c][dst] > 512);
    report.restarted     = restarted[c][dst];
    report.after_dead    = dead_seen[c][dst];
    hdr.eop              = 1'b1;
    hdr.port             = port_id_t'(report_ptr[c][l] >> 2);
    hdr.cls              = cls_t'(report_ptr[c][l]);
    hdr.pair_seq         = pair_snap[c][dst];
    hdr.flow_seq         = flow_seq_t'(flow_snap[c][voq]);
    hdr.sop              = flow_snap[c][voq][FlowSeqBits];
    return hdr;
  endfunction

  // Fixed credit fields per pair, so that every cell shows which pair's
  // fields it carries
  function automatic mqv_credit_msg_t req_msg(int src, int dst);
    return '{count: 7'(16 * src + dst + 1), entry: 5'(3 * src + dst), valid: 1'b1};
  endfunction

  function automatic mqv_credit_msg_t gnt_msg(int src, int dst);
    return
    '{count: 7'(64 + 8 * dst + src), entry: 5'(31 - src - dst), valid: (src + dst) % 3 != 0}
    ;
  endfunction

  // The fields follow the slot's destination. A staged cell of this test
  // may name another OM than its discharge, which the core never does.
  function automatic image_t make_image(mqv_hdr_t hdr, payload_t payload, int slot_dst = -1);
    body_t body;
    int    dst;
    dst           = (slot_dst < 0) ? int'(hdr.dst) : slot_dst;
    hdr.req_valid = req_msg(int'(hdr.src), dst).valid;
    hdr.req_voq   = req_msg(int'(hdr.src), dst).entry;
    hdr.req_count = req_msg(int'(hdr.src), dst).count;
    hdr.gnt_valid = gnt_msg(int'(hdr.src), dst).valid;
    hdr.gnt_flow  = gnt_msg(int'(hdr.src), dst).entry;
    hdr.gnt_count = gnt_msg(int'(hdr.src), dst).count;
    // A pair in its restart or quiet period gets empty credit fields
    if (peer_restart[hdr.src][dst] || peer_quiet[hdr.src][dst]) begin
      hdr.req_valid = 1'b0;
      hdr.req_voq   = '0;
      hdr.req_count = '0;
      hdr.gnt_valid = 1'b0;
      hdr.gnt_flow  = '0;
      hdr.gnt_count = '0;
    end
    body = {payload, hdr};
    return {zlib_crc(body), body};
  endfunction

  // The IDLE cell of a static slot, with the credit fields and the report
  // of the moment
  function automatic image_t idle_now(int c, int l, output report_t report);
    mqv_hdr_t hdr = '0;
    hdr.dec_arbiter = (c == ArbCore);
    hdr.ctype       = CellIdle;
    hdr.src         = core_id_t'(c);
    hdr.dst         = core_id_t'((c + l) % NumCores);
    hdr             = add_report(hdr, c, l, report);
    return make_image(hdr, '0);
  endfunction

  // The same cell sent as SLEEP
  function automatic image_t as_sleep(image_t image);
    body_t body;
    body      = image[CellBits-33:0];
    body[1:0] = 2'(CellSleep);
    return {zlib_crc(body), body};
  endfunction

  // A RESTART cell carries src, dst and type only
  function automatic image_t restart_image(int c, int l);
    mqv_hdr_t hdr = '0;
    body_t    body;
    hdr.ctype = CellRestart;
    hdr.src   = core_id_t'(c);
    hdr.dst   = core_id_t'((c + l) % NumCores);
    body      = {payload_t'(0), hdr};
    return {zlib_crc(body), body};
  endfunction

  function automatic payload_t mask_payload(payload_t data, cell_len_t len);
    payload_t masked = '0;
    for (int p = 0; p < int'(len) && p < PayloadBytes; p++) masked[8*p+:8] = data[8*p+:8];
    return masked;
  endfunction

  function automatic payload_t random_payload();
    payload_t data;
    for (int w = 0; w < PayloadBits / 32; w++) data[32*w+:32] = $urandom;
    return data;
  endfunction

  // ==========================================================================
  // Devices under test
  // ==========================================================================

  logic                           rst_n       [NumCores];
  mqv_rt_cfg_t                    cfg         [NumCores];
  logic                           synced      [NumCores];
  slot_t                          slot        [NumCores];
  logic            [         1:0] phase       [NumCores];
  logic            [NumLinks-1:0] tx_valid    [NumCores];
  logic            [NumLinks-1:0] tx_ready    [NumCores];
  mqv_tx_cell_t    [NumLinks-1:0] tx_cell     [NumCores];
  logic            [NumLinks-1:0] st_due      [NumCores];
  logic            [NumLinks-1:0] st_depart   [NumCores];
  logic            [NumLinks-1:0] dis_depart  [NumCores];
  beat_t           [NumLinks-1:0] tx_data     [NumCores];
  logic            [NumLinks-1:0] tx_sof      [NumCores];
  logic            [NumLinks-1:0] tx_lvalid   [NumCores];
  logic            [NumLinks-1:0] tx_sleep    [NumCores];
  beat_t           [NumLinks-1:0] rx_data     [NumCores];
  logic            [NumLinks-1:0] rx_sof      [NumCores];
  logic            [NumLinks-1:0] rx_lvalid   [NumCores];
  logic            [NumLinks-1:0] rx_up_in    [NumCores];
  logic            [NumLinks-1:0] rx_valid    [NumCores];
  mqv_rx_cell_t    [NumLinks-1:0] rx_cell     [NumCores];
  logic            [NumLinks-1:0] rx_hdr_valid[NumCores];
  mqv_hdr_t        [NumLinks-1:0] rx_hdr      [NumCores];
  logic            [NumLinks-1:0] rx_up       [NumCores];
  mqv_link_ev_t                   ev          [NumCores];
  logic            [NumLinks-1:0] idle_fill   [NumCores];
  mqv_dec_view_t                  dec_view    [NumCores];
  mqv_credit_msg_t [NumCores-1:0] crd_req     [NumCores];
  mqv_credit_msg_t [NumCores-1:0] crd_gnt     [NumCores];
  logic            [NumCores-1:0] crd_sent    [NumCores];
  logic            [NumLinks-1:0] tx_restart  [NumCores];
  logic            [NumLinks-1:0] restart_rx  [NumCores];
  logic            [NumLinks-1:0] up_rise     [NumCores];
  mqv_pwr_cfg_t                   pwr_cfg     [NumCores];
  logic            [NumLinks-1:0] tx_pick     [NumCores];
  logic            [NumLinks-1:0] sleep_slot  [NumCores];
  logic            [NumLinks-1:0] sleep_tx    [NumCores];
  logic            [NumLinks-1:0] sleep_rx    [NumCores];

  for (genvar c = 0; c < NumCores; c++) begin : g_core
    mqv_link #(
        .Cfg(MqvDefaultCfg)
    ) u_dut (
        .clk_i             (clk),
        .rst_ni            (rst_n[c]),
        .cfg_i             (cfg[c]),
        .pwr_cfg_i         (pwr_cfg[c]),
        .tx_hold_i         ('0),
        .rx_hold_i         ('0),
        .load_i            ('0),
        .core_id_i         (core_id_t'(c)),
        .synced_i          (synced[c]),
        .slot_i            (slot[c]),
        .phase_i           (phase[c]),
        .row_i             ('0),
        .tx_restart_i      (tx_restart[c]),
        .peer_restart_i    (peer_restart[c]),
        .peer_quiet_i      (peer_quiet[c]),
        .hdr_dec_i         ((c == ArbCore) ? ArbFlag : '0),
        .dec_view_i        (dec_view[c]),
        .tx_pick_i         (tx_pick[c]),
        .ctrl_wake_i       ('0),
        .full_shift_i      (1'b0),
        .tx_awake_o        (),
        .tx_valid_i        (tx_valid[c]),
        .tx_ready_o        (tx_ready[c]),
        .tx_i              (tx_cell[c]),
        .tx_static_due_i   (st_due[c]),
        .tx_static_depart_o(st_depart[c]),
        .tx_dis_depart_o   (dis_depart[c]),
        .lnk_tx_data_o     (tx_data[c]),
        .lnk_tx_sof_o      (tx_sof[c]),
        .lnk_tx_valid_o    (tx_lvalid[c]),
        .lnk_tx_sleep_o    (tx_sleep[c]),
        .lnk_rx_data_i     (rx_data[c]),
        .lnk_rx_sof_i      (rx_sof[c]),
        .lnk_rx_valid_i    (rx_lvalid[c]),
        .lnk_rx_up_i       (rx_up_in[c]),
        .rx_valid_o        (rx_valid[c]),
        .rx_o              (rx_cell[c]),
        .rx_hdr_valid_o    (rx_hdr_valid[c]),
        .rx_hdr_o          (rx_hdr[c]),
        .rx_up_o           (rx_up[c]),
        .restart_rx_o      (restart_rx[c]),
        .rx_up_rise_o      (up_rise[c]),
        .ev_o              (ev[c]),
        .idle_fill_o       (idle_fill[c]),
        .crd_req_i         (crd_req[c]),
        .crd_gnt_i         (crd_gnt[c]),
        .crd_sent_o        (crd_sent[c]),
        .sleep_slot_o      (sleep_slot[c]),
        .sleep_tx_o        (sleep_tx[c]),
        .ctrl_tx_o         (),
        .sleep_rx_o        (sleep_rx[c])
    );

    for (genvar j = 0; j < NumCores; j++) begin : g_pair
      assign crd_req[c][j] = req_msg(c, j);
      assign crd_gnt[c][j] = gnt_msg(c, j);
    end
  end

  // CRC units on their own for the vector test
  logic            vec_rst_n = 1'b0;
  logic            vec_start = 1'b0;
  mqv_hdr_t        vec_hdr = '0;
  payload_t        vec_payload = '0;
  logic            vec_done;
  logic     [31:0] vec_crc;
  logic     [31:0] vec_step_in = '0;
  beat_t           vec_step_data = '0;
  logic     [31:0] vec_step_out;
  image_t          vectors            [MaxVectors];

  mqv_crc32_gen u_vec_gen (
      .clk_i    (clk),
      .rst_ni   (vec_rst_n),
      .start_i  (vec_start),
      .hdr_i    (vec_hdr),
      .payload_i(vec_payload),
      .done_o   (vec_done),
      .crc_o    (vec_crc)
  );

  mqv_crc32_step #(
      .DataBits(BeatBits),
      .ZeroBits(0)
  ) u_vec_step (
      .crc_i (vec_step_in),
      .data_i(vec_step_data),
      .crc_o (vec_step_out)
  );

  // ==========================================================================
  // Test controls, set by the sequence at posedge and applied at negedge
  // ==========================================================================

  int                 load_pct       [NumCores];
  int                 dis_todo       [NumCores] [NumLinks] [        $];
  int                 dis_tab        [NumCores] [int];
  logic               rst_req        [NumCores];
  logic               rel_on_sof     [NumCores];
  logic               slip_req       [NumCores];
  mqv_rt_cfg_t        cfg_req        [NumCores];
  logic               up_req         [NumCores] [NumLinks];
  int                 fe_shift_req   [NumLinks];
  int                 fe_shift       [NumLinks];
  fault_e             fault_kind     [NumLinks] [NumCores];
  int                 fault_count    [NumLinks] [NumCores];
  logic               dark_req       [NumLinks] [NumCores];
  int                 due_pct        [NumCores];
  logic               restart_req    [NumCores] [NumCores];
  int                 quiet_left     [NumCores] [NumCores];
  int                 send_left      [NumCores] [NumLinks];
  int                 hot_voq        [NumCores];
  int                 aim_left       [NumCores] [NumLinks];
  mqv_pwr_cfg_t       pwr_req        [NumCores];

  // ==========================================================================
  // Stimulus and fabric state
  // ==========================================================================

  logic               drv_valid      [NumCores] [NumLinks];
  mqv_tx_cell_t       drv_cell       [NumCores] [NumLinks];
  logic               core_synced    [NumCores];
  logic         [1:0] core_phase     [NumCores];
  slot_t              core_slot      [NumCores];
  longint             release_cyc    [NumCores];
  longint             first_sof_cyc  [NumCores];
  int                 first_sof_link [NumCores];

  fbeat_t             line           [NumLinks] [NumCores] [ LineSize];
  int                 delay          [NumLinks] [NumCores];
  logic         [1:0] in_index       [NumCores] [NumLinks];
  fault_e             cur_kind       [NumLinks] [NumCores];
  int                 cur_beat       [NumLinks] [NumCores];
  int                 cur_bit        [NumLinks] [NumCores];
  logic               dark_on        [NumLinks] [NumCores];

  // ==========================================================================
  // Model state
  // ==========================================================================

  qcell_t             st_q           [NumCores] [NumLinks] [        $];
  qcell_t             dis_q          [NumCores] [NumLinks] [        $];
  send_t              sends          [NumCores] [NumLinks] [        $];
  pair_seq_t          pair_cnt       [NumCores] [NumCores];
  stamp_count_t       flow_cnt       [NumCores] [ NumVoqs];
  logic               alive          [NumCores];
  logic               prev_synced    [NumCores];
  logic         [1:0] prev_phase     [NumCores];
  int                 unreleased     [NumCores] [NumLinks];
  int                 owed           [NumCores] [NumLinks];
  longint             due_cyc        [NumCores] [NumLinks];
  longint             taken_cyc      [NumCores] [NumLinks];
  int                 held_core;
  int unsigned        held_departs;

  // VOQ stamped by each lane in this cycle, and the cores in link sleep
  int                 stamp_voq_now  [NumCores] [NumLinks];
  logic               sleep_mode     [NumCores];

  logic               rxm_in_cell    [NumCores] [NumLinks];
  int                 rxm_index      [NumCores] [NumLinks];
  beat_t              rxm_buf        [NumCores] [NumLinks] [SlotBeats];
  logic               rxm_up         [NumCores] [NumLinks];
  int                 rxm_err_run    [NumCores] [NumLinks];
  int                 rxm_good_run   [NumCores] [NumLinks];
  longint             rxm_changed    [NumCores] [NumLinks];
  longint             rxm_last_cyc   [NumCores] [NumLinks];
  longint             rxm_start_cyc  [NumCores] [NumLinks];
  rx_exp_t            exp_rx         [NumCores] [NumLinks] [        $];
  rx_exp_t            exp_hdr        [NumCores] [NumLinks] [        $];
  longint             ev_pend        [NumCores] [NumLinks] [ NumKinds] [$];

  // Tallies for the closing coverage checks
  int unsigned        tally          [NumKinds];
  int unsigned        backpressure;
  int unsigned        frame_errors;
  int unsigned        first_sof_seen;
  int unsigned        dis_refused;
  int unsigned        held_static;
  int unsigned        deferred_sends;
  logic         [2:0] en_hist        [NumCores] [NumLinks];
  int unsigned        dis_discarded;
  int unsigned        sent_reports;
  int unsigned        restart_sent;
  int unsigned        dead_static;
  int unsigned        dead_staged;
  int unsigned        dead_pushed;
  int unsigned        rep_idle;
  int unsigned        rep_sleep;
  int unsigned        rep_zero;
  int unsigned        rep_same_idle;
  int unsigned        rep_same_sleep;
  int unsigned        rep_other_dst;
  int unsigned        rep_count_wrap;
  int unsigned        rep_pair_wrap;
  int unsigned        rep_restarted;
  int unsigned        rep_after_dead;

  // ==========================================================================
  // Model helpers
  // ==========================================================================

  function automatic image_t data_image(int c, qcell_t q, int slot_dst = -1);
    mqv_hdr_t hdr = '0;
    hdr.dec_arbiter = (c == ArbCore);
    hdr.ctype       = CellData;
    hdr.src         = core_id_t'(c);
    hdr.dst         = q.tx.voq.om;
    hdr.port        = q.tx.voq.port;
    hdr.cls         = q.tx.voq.cls;
    hdr.pair_seq    = q.pair_seq;
    hdr.flow_seq    = q.flow_seq;
    hdr.sop         = q.tx.sop;
    hdr.eop         = q.tx.eop;
    hdr.len         = q.tx.len;
    return make_image(hdr, mask_payload(q.tx.data, q.tx.len), slot_dst);
  endfunction

  function automatic void count_report(send_t send);
    if (send.report.zero) rep_zero++;
    if (!send.report.valid) return;
    if (send.sleep) rep_sleep++;
    else rep_idle++;
    if (send.report.same_cycle && send.sleep) rep_same_sleep++;
    if (send.report.same_cycle && !send.sleep) rep_same_idle++;
    if (send.report.other_dst) rep_other_dst++;
    if (send.report.count_wrap) rep_count_wrap++;
    if (send.report.pair_wrap) rep_pair_wrap++;
    if (send.report.restarted) rep_restarted++;
    if (send.report.after_dead) rep_after_dead++;
  endfunction

  // Pointer that the take at the coming slot edge reads, with the step of a
  // sleep mode cell whose first beat is on the wire
  function automatic logic [4:0] next_report_ptr(int c, int l);
    logic [4:0] ptr;
    ptr = report_ptr[c][l];
    if (sends[c][l].size() != 0 && sends[c][l][0].maybe && sends[c][l][0].step &&
        sends[c][l][0].start == 64'(cyc) && tx_lvalid[c][l] && tx_sof[c][l]) begin
      ptr++;
    end
    return ptr;
  endfunction

  function automatic void push_ev(int c, int l, ev_kind_e kind);
    ev_pend[c][l][kind].push_back(cyc);
    tally[kind]++;
  endfunction

  function automatic int thresh(logic [3:0] value);
    return (value == 0) ? 1 : int'(value);
  endfunction

  function automatic void reset_model(int c);
    for (int l = 0; l < NumLinks; l++) begin
      en_hist[c][l] = '0;
      st_q[c][l].delete();
      dis_q[c][l].delete();
      dis_todo[c][l].delete();
      sends[c][l].delete();
      exp_rx[c][l].delete();
      exp_hdr[c][l].delete();
      for (int k = 0; k < NumKinds; k++) ev_pend[c][l][k].delete();
      rxm_in_cell[c][l]  = 1'b0;
      rxm_index[c][l]    = 0;
      rxm_up[c][l]       = 1'b1;
      rxm_err_run[c][l]  = 0;
      rxm_good_run[c][l] = 0;
      rxm_changed[c][l]  = cyc;
      rxm_last_cyc[c][l] = -10;
      unreleased[c][l]   = 0;
      owed[c][l]         = 0;
      report_ptr[c][l]   = '0;
    end
    dis_tab[c].delete();
    for (int d = 0; d < NumCores; d++) begin
      pair_cnt[c][d]   = '0;
      pair_total[c][d] = 0;
      restarted[c][d]  = 1'b0;
      dead_seen[c][d]  = 1'b0;
    end
    for (int v = 0; v < NumVoqs; v++) begin
      flow_cnt[c][v]   = '0;
      flow_total[c][v] = 0;
    end
    alive[c]       = 1'b0;
    prev_synced[c] = 1'b0;
    prev_phase[c]  = '0;
  endfunction

  // A CRC or framing error, and the link-down rule that follows it
  function automatic void rx_bad(int j, int r);
    push_ev(j, r, EvCrcErr);
    if (rxm_err_run[j][r] < 15) rxm_err_run[j][r]++;
    rxm_good_run[j][r] = 0;
    if (rx_up_in[j][r] && rxm_up[j][r] && rxm_err_run[j][r] >= thresh(cfg[j].down_crc)) begin
      rxm_up[j][r]      = 1'b0;
      rxm_changed[j][r] = cyc;
      push_ev(j, r, EvDown);
    end
  endfunction

  function automatic void rx_complete(int j, int r);
    image_t   image;
    mqv_hdr_t hdr;
    logic     forward;
    for (int b = 0; b < SlotBeats; b++) image[BeatBits*b+:BeatBits] = rxm_buf[j][r][b];
    rxm_last_cyc[j][r] = cyc;
    if (first_sof_cyc[j] >= 0 && rxm_start_cyc[j][r] == first_sof_cyc[j]) first_sof_seen++;
    if (zlib_crc(image[CellBits-33:0]) != image[CellBits-1-:32]) begin
      rx_bad(j, r);
      return;
    end
    rxm_err_run[j][r] = 0;
    if (rx_up_in[j][r] && rxm_good_run[j][r] < 15) rxm_good_run[j][r]++;
    hdr     = mqv_hdr_t'(image[95:0]);
    forward = (hdr.dst == core_id_t'(j)) && rxm_up[j][r] && rx_up_in[j][r];
    if (hdr.dst != core_id_t'(j)) push_ev(j, r, EvMisroute);
    else if (hdr.ctype == CellData) push_ev(j, r, EvCellsRx);
    else if (hdr.ctype == CellIdle) push_ev(j, r, EvIdleRx);
    if (forward && hdr.ctype == CellRestart && int'(hdr.src) == (j - r + NumCores) % NumCores) begin
      push_ev(j, r, EvRestartRx);
    end
    if (forward) begin
      exp_hdr[j][r].push_back('{stamp: cyc, rx: '{hdr: hdr, data: image[CellBits-33:96]}});
      if (hdr.ctype == CellData) begin
        exp_rx[j][r].push_back('{stamp: cyc, rx: '{hdr: hdr, data: image[CellBits-33:96]}});
      end
    end
    if (rx_up_in[j][r] && !rxm_up[j][r] && rxm_good_run[j][r] >= thresh(cfg[j].up_good)) begin
      rxm_up[j][r]      = 1'b1;
      rxm_changed[j][r] = cyc;
      push_ev(j, r, EvUpRise);
    end
  endfunction

  // ==========================================================================
  // Model and checks, at every rising edge
  // ==========================================================================

  // The loops over cores and links stay rolled, because Verilator would
  // otherwise unroll them into a build of several minutes.
  always @(posedge clk) begin
    // TX side of every core
    /*verilator unroll_disable*/
    for (int c = 0; c < NumCores; c++) begin
      if (!rst_n[c]) begin
        reset_model(c);
        for (int l = 0; l < NumLinks; l++) begin
          `CHECK(!tx_ready[c][l] && !tx_lvalid[c][l] && !rx_valid[c][l] && !rx_hdr_valid[c][l],
                 ("core %0d link %0d active in reset", c, l))
        end
        continue;
      end
      begin
        logic kill;
        kill = !synced[c] || (prev_synced[c] && phase[c] != prev_phase[c] + 2'd1);

        // A peer restart marks every cell toward the peer that has not left
        // and starts its pair and flow sequences again, before the take of
        // this cycle
        for (int x = 0; x < NumCores; x++) begin
          if (!peer_restart[c][x]) continue;
          pair_cnt[c][x]   = '0;
          pair_total[c][x] = 0;
          restarted[c][x]  = 1'b1;
          dead_seen[c][x]  = 1'b0;
          for (int v = 0; v < NumVoqs; v++) begin
            if (v / (NumVoqs / NumCores) == x) begin
              flow_cnt[c][v]   = '0;
              flow_total[c][v] = 0;
            end
          end
          for (int l = 0; l < NumLinks; l++) begin
            foreach (st_q[c][l][k])
            if (int'(st_q[c][l][k].tx.voq.om) == x) st_q[c][l][k].dead = 1'b1;
            foreach (dis_q[c][l][k])
            if (int'(dis_q[c][l][k].tx.voq.om) == x) dis_q[c][l][k].dead = 1'b1;
          end
        end

        // Counts that the reports of this cycle read
        if (synced[c] && phase[c] == 2'd0) begin
          for (int d = 0; d < NumCores; d++) pair_snap[c][d] = pair_cnt[c][d];
          for (int v = 0; v < NumVoqs; v++) flow_snap[c][v] = flow_cnt[c][v];
        end
        for (int l = 0; l < NumLinks; l++) begin
          report_voq_now[c][l] = -1;
          stamp_voq_now[c][l]  = -1;
        end

        for (int l = 0; l < NumLinks; l++) begin
          logic  exp_ready;
          logic  take_data;
          logic  take_dis;
          logic  drop_dis;
          send_t send;

          // Ready from the queue the offered cell would enter
          exp_ready = alive[c] && (tx_cell[c][l].discharge ? dis_q[c][l].size() < DisDepth :
                                                            st_q[c][l].size() < StDepth);
          `CHECK(tx_ready[c][l] == exp_ready,
                 ("core %0d link %0d tx_ready %0b, expected %0b", c, l, tx_ready[c][l], exp_ready))
          if (tx_valid[c][l] && !tx_ready[c][l] && alive[c]) backpressure++;
          if (!tx_valid[c][l] && tx_cell[c][l].discharge && !tx_ready[c][l] && alive[c]) begin
            dis_refused++;
          end

          // Realign or loss of sync drops every cell not fully sent
          if (kill) begin
            foreach (sends[c][l][s]) if (sends[c][l][s].data) push_ev(c, l, EvStageDrop);
            sends[c][l].delete();
          end

          // A cell of a core in sleep mode shows at its first beat whether
          // it was sent and as which type, and only a sent cell moves the
          // report pointer
          if (sends[c][l].size() != 0 && sends[c][l][0].maybe &&
              sends[c][l][0].start == 64'(cyc)) begin
            if (tx_lvalid[c][l] && tx_sof[c][l]) begin
              mqv_hdr_t seen;
              seen = mqv_hdr_t'(tx_data[c][l][95:0]);
              if (seen.ctype == CellSleep) begin
                sends[c][l][0].sleep = 1'b1;
                sends[c][l][0].image = as_sleep(sends[c][l][0].image);
              end
              sends[c][l][0].maybe = 1'b0;
              if (sends[c][l][0].step) report_ptr[c][l]++;
            end else begin
              void'(sends[c][l].pop_front());
            end
          end

          // Take at phase 0 for the next slot. In a discharge slot a link
          // sends the cell staged for that slot or an IDLE cell to the
          // discharge OM, and static cells wait. A staged cell that is not
          // sent in its slot, or whose slot has passed, is dropped.
          take_data = 1'b0;
          take_dis  = 1'b0;
          if (st_due[c][l]) begin
            owed[c][l]++;
            due_cyc[c][l] = cyc;
          end
          drop_dis = 1'b0;
          if (synced[c] && phase[c] == 2'd0) begin
            int   depart;
            logic due;
            logic stale;
            logic link_on;
            depart = int'(slot[c] + 1) % 128;
            due = dis_q[c][l].size() != 0 && int'(dis_q[c][l][0].tx.target) == depart;
            stale = dis_q[c][l].size() != 0 && !due &&
                ((depart - int'(dis_q[c][l][0].tx.target) + 128) % 128) < 64;
            // The arbiter core keeps a cleared link sending for three slots
            link_on = cfg[c].tx_enable[l] || (c == ArbCore && en_hist[c][l] != '0);
            if (link_on && !cfg[c].tx_enable[l]) deferred_sends++;
            en_hist[c][l] = {en_hist[c][l][1:0], cfg[c].tx_enable[l]};
            // The pair's fields go when the static link sends to its own OM,
            // and never with a RESTART cell. A sleeping link sends no cell
            // and so no fields.
            `CHECK(
                crd_sent[c][(c+l)%NumCores] == (link_on && (dis_tab[c].exists(depart
                    ) ? dis_tab[c][depart] == l : !tx_restart[c][l])) || (sleep_mode[c] && !crd_sent[c][(c+l)%NumCores]),
                    ("core %0d link %0d sent report %0b", c, l, crd_sent[c][(c+l)%NumCores]))
            if (crd_sent[c][(c+l)%NumCores]) sent_reports++;
            if (link_on) begin
              send.start   = 64'(cyc + SlotBeats);
              send.fill    = 1'b0;
              send.restart = 1'b0;
              send.maybe   = sleep_mode[c];
              send.sleep   = 1'b0;
              send.step    = 1'b0;
              send.report  = '0;
              if (dis_tab[c].exists(depart)) begin
                if (due && !dis_q[c][l][0].dead) begin
                  send.data = 1'b1;
                  send.image =
                      data_image(c, dis_q[c][l].pop_front(), (c + dis_tab[c][depart]) % NumCores);
                  take_dis = 1'b1;
                end else begin
                  mqv_hdr_t hdr = '0;
                  if (due) begin
                    void'(dis_q[c][l].pop_front());
                    push_ev(c, l, EvStageDrop);
                    take_dis = 1'b1;
                    dead_staged++;
                  end
                  hdr.dec_arbiter = (c == ArbCore);
                  hdr.ctype       = CellIdle;
                  hdr.src         = core_id_t'(c);
                  hdr.dst         = core_id_t'(c + dis_tab[c][depart]);
                  hdr             = add_report(hdr, c, l, send.report);
                  send.data       = 1'b0;
                  send.fill       = 1'b1;
                  send.step       = send.report.valid && dis_tab[c][depart] == l;
                  send.image      = make_image(hdr, '0);
                end
                if (st_q[c][l].size() != 0 && owed[c][l] != 0) held_static++;
              end else if (st_q[c][l].size() != 0 && owed[c][l] != 0 &&
                           !st_q[c][l][0].dead && !tx_restart[c][l]) begin
                owed[c][l]--;
                taken_cyc[c][l] = cyc;
                send.data = 1'b1;
                send.image = data_image(c, st_q[c][l].pop_front());
                take_data = 1'b1;
              end else begin
                // A cell toward a restarted peer leaves the queue in its
                // slot and is counted, and the slot carries what it would
                // carry without it
                if (st_q[c][l].size() != 0 && owed[c][l] != 0) begin
                  owed[c][l]--;
                  taken_cyc[c][l] = cyc;
                  void'(st_q[c][l].pop_front());
                  push_ev(c, l, EvStageDrop);
                  take_data = 1'b1;
                  dead_static++;
                end
                send.data    = 1'b0;
                send.restart = tx_restart[c][l];
                if (tx_restart[c][l]) begin
                  send.image = restart_image(c, l);
                  restart_sent++;
                end else begin
                  send.image = idle_now(c, l, send.report);
                  send.step  = send.report.valid;
                end
              end

              // The pointer moves with each IDLE or SLEEP cell with a report
              // on the pair's own path
              if (send.step && !send.maybe) report_ptr[c][l]++;
              sends[c][l].push_back(send);
            end
            if ((due || stale) && !take_dis) begin
              void'(dis_q[c][l].pop_front());
              push_ev(c, l, EvStageDrop);
              drop_dis = 1'b1;
            end
          end
          `CHECK(st_depart[c][l] == take_data && dis_depart[c][l] == (take_dis || drop_dis),
                 ("core %0d link %0d depart %0b/%0b, expected %0b/%0b", c, l, st_depart[c][l],
                  dis_depart[c][l], take_data, take_dis || drop_dis))
          if (c == held_core && st_depart[c][l]) held_departs++;

          // Handshake, stamped in the model
          if (tx_valid[c][l] && tx_ready[c][l]) begin
            qcell_t q;
            q.tx = tx_cell[c][l];
            q.pair_seq = pair_cnt[c][tx_cell[c][l].voq.om];
            q.flow_seq = flow_seq_t'(flow_cnt[c][voq_index(tx_cell[c][l].voq)]);
            q.dead = peer_restart[c][tx_cell[c][l].voq.om] || peer_quiet[c][tx_cell[c][l].voq.om];
            if (q.dead) begin
              dead_pushed++;
              dead_seen[c][tx_cell[c][l].voq.om] = 1'b1;
            end else begin
              pair_cnt[c][tx_cell[c][l].voq.om]++;
              flow_cnt[c][voq_index(tx_cell[c][l].voq)]++;
              pair_total[c][tx_cell[c][l].voq.om]++;
              flow_total[c][voq_index(tx_cell[c][l].voq)]++;
              stamp_voq_now[c][l] = int'(voq_index(tx_cell[c][l].voq));
            end
            if (q.tx.discharge) begin
              int lead;
              lead = (int'(q.tx.target) - int'(slot[c] + 1) + 128) % 128;
              `CHECK(
                  lead >= 1 && lead <= StageLeadSlots,
                  ("core %0d link %0d staged cell for slot %0d taken in slot %0d phase %0d", c, l, q.tx.target, slot[c] % 128, phase[c]))
              dis_q[c][l].push_back(q);
            end else begin
              st_q[c][l].push_back(q);
              unreleased[c][l]++;
            end
            drv_valid[c][l] = 1'b0;
          end

          // Wire
          if (sends[c][l].size() != 0 && sends[c][l][0].start <= 64'(cyc)) begin
            int b;
            b = int'(64'(cyc) - sends[c][l][0].start);
            `CHECK(
                tx_lvalid[c][l] && tx_sof[c][l] == (b == 0) && phase[c] == 2'(b) && tx_data[c][l] == sends[c][l][0].image[BeatBits*b+:BeatBits],
                ("core %0d link %0d beat %0d wrong (valid %0b sof %0b)", c, l, b, tx_lvalid[c][l], tx_sof[c][l]))
            if (b == SlotBeats - 1) begin
              if (!sends[c][l][0].restart && !sends[c][l][0].sleep) begin
                push_ev(c, l, sends[c][l][0].data ? EvCellsTx : EvIdleTx);
              end
              if (!sends[c][l][0].data && !sends[c][l][0].restart) count_report(sends[c][l][0]);
              if (sends[c][l][0].fill) push_ev(c, l, EvIdleFill);
              void'(sends[c][l].pop_front());
            end
          end else begin
            `CHECK(!tx_lvalid[c][l] && !tx_sof[c][l],
                   ("core %0d link %0d drives a beat with none due", c, l))
          end
          `CHECK(!tx_sleep[c][l] || sleep_mode[c], ("core %0d link %0d sleep raised", c, l))
        end

        // A report whose VOQ took a stamp in the cycle of the read
        for (int l = 0; l < NumLinks; l++) begin
          if (report_voq_now[c][l] < 0) continue;
          for (int k = 0; k < NumLinks; k++) begin
            if (stamp_voq_now[c][k] == report_voq_now[c][l]) begin
              sends[c][l][sends[c][l].size()-1].report.same_cycle = 1'b1;
            end
          end
        end
        if (synced[c] && phase[c] == 2'd0) dis_tab[c].delete(int'(slot[c] + 1) % 128);
      end
    end

    // Fabric inputs
    /*verilator unroll_disable*/
    for (int i = 0; i < NumCores; i++) begin
      for (int r = 0; r < NumLinks; r++) begin
        if (tx_lvalid[i][r]) begin
          int     j;
          int     at;
          fbeat_t beat;
          j = (i + r + fe_shift[r]) % NumCores;
          in_index[i][r] = tx_sof[i][r] ? 2'd0 : in_index[i][r] + 2'd1;
          at = int'((cyc + longint'(delay[r][j])) % LineSize);
          `CHECK(!line[r][j][at].valid, ("fabric collision on FE %0d output %0d", r, j))
          beat.valid = 1'b1;
          beat.sof = tx_sof[i][r];
          beat.index = in_index[i][r];
          beat.data = tx_data[i][r];
          line[r][j][at] = beat;
        end
      end
    end

    // RX model
    /*verilator unroll_disable*/
    for (int j = 0; j < NumCores; j++) begin
      if (!rst_n[j]) continue;
      for (int r = 0; r < NumLinks; r++) begin
        if (!rx_up_in[j][r]) begin
          if (rxm_up[j][r]) begin
            rxm_up[j][r]      = 1'b0;
            rxm_changed[j][r] = cyc;
            push_ev(j, r, EvDown);
          end
          rxm_good_run[j][r] = 0;
        end
        if (rx_lvalid[j][r] && rx_sof[j][r]) begin
          if (rxm_in_cell[j][r]) begin
            frame_errors++;
            rx_bad(j, r);
          end
          rxm_in_cell[j][r]   = 1'b1;
          rxm_buf[j][r][0]    = rx_data[j][r];
          rxm_index[j][r]     = 1;
          rxm_start_cyc[j][r] = cyc;
        end else if (rx_lvalid[j][r] && rxm_in_cell[j][r]) begin
          rxm_buf[j][r][rxm_index[j][r]] = rx_data[j][r];
          if (rxm_index[j][r] == SlotBeats - 1) begin
            rxm_in_cell[j][r] = 1'b0;
            rx_complete(j, r);
          end else begin
            rxm_index[j][r]++;
          end
        end else if (!rx_lvalid[j][r] && rxm_in_cell[j][r]) begin
          frame_errors++;
          rxm_in_cell[j][r] = 1'b0;
          rx_bad(j, r);
        end
      end
    end

    // RX outputs against the model
    /*verilator unroll_disable*/
    for (int j = 0; j < NumCores; j++) begin
      if (!rst_n[j]) continue;
      for (int r = 0; r < NumLinks; r++) begin
        if (rx_hdr_valid[j][r]) begin
          if (exp_hdr[j][r].size() == 0) begin
            fail($sformatf("core %0d link %0d unexpected header", j, r));
          end else begin
            rx_exp_t e;
            e = exp_hdr[j][r].pop_front();
            `CHECK(rx_hdr[j][r] == e.rx.hdr && 64'(cyc) - e.stamp <= RxWindow,
                   ("core %0d link %0d header mismatch", j, r))
          end
        end
        if (rx_valid[j][r]) begin
          if (exp_rx[j][r].size() == 0) begin
            fail($sformatf("core %0d link %0d unexpected cell", j, r));
          end else begin
            rx_exp_t e;
            e = exp_rx[j][r].pop_front();
            `CHECK(rx_cell[j][r] == e.rx && 64'(cyc) - e.stamp <= RxWindow,
                   ("core %0d link %0d cell mismatch (pair_seq %0d, expected %0d)", j, r,
                    rx_cell[j][r].hdr.pair_seq, e.rx.hdr.pair_seq))
          end
        end
        while (exp_hdr[j][r].size() != 0 && exp_hdr[j][r][0].stamp + RxWindow < 64'(cyc)) begin
          fail($sformatf("core %0d link %0d header never delivered", j, r));
          void'(exp_hdr[j][r].pop_front());
        end
        while (exp_rx[j][r].size() != 0 && exp_rx[j][r][0].stamp + RxWindow < 64'(cyc)) begin
          fail($sformatf("core %0d link %0d cell never delivered", j, r));
          void'(exp_rx[j][r].pop_front());
        end
        if (cyc - rxm_changed[j][r] >= 6 && cyc - release_cyc[j] >= 6) begin
          `CHECK(rx_up[j][r] == rxm_up[j][r],
                 ("core %0d link %0d up %0b, expected %0b", j, r, rx_up[j][r], rxm_up[j][r]))
        end
      end
    end

    // Counter events against the model
    /*verilator unroll_disable*/
    for (int c = 0; c < NumCores; c++) begin
      if (!rst_n[c]) continue;
      for (int l = 0; l < NumLinks; l++) begin
        logic [NumKinds-1:0] pulse;
        pulse = {
          up_rise[c][l],
          restart_rx[c][l],
          idle_fill[c][l],
          ev[c].down[l],
          ev[c].misroute[l],
          ev[c].crc_err[l],
          ev[c].idle_rx[l],
          ev[c].cells_rx[l],
          ev[c].stage_drop[l],
          ev[c].idle_tx[l],
          ev[c].cells_tx[l]
        };
        for (int k = 0; k < NumKinds; k++) begin
          ev_kind_e kind;
          kind = ev_kind_e'(k);
          if (pulse[k]) begin
            if (ev_pend[c][l][k].size() != 0 && ev_pend[c][l][k][0] + EvWindow >= cyc) begin
              void'(ev_pend[c][l][k].pop_front());
              n_pass++;
            end else begin
              fail($sformatf("core %0d link %0d unexpected event %s", c, l, kind.name()));
            end
          end
          while (ev_pend[c][l][k].size() != 0 && ev_pend[c][l][k][0] + EvWindow < cyc) begin
            fail($sformatf("core %0d link %0d missing event %s", c, l, kind.name()));
            void'(ev_pend[c][l][k].pop_front());
          end
        end
      end
    end

    for (int c = 0; c < NumCores; c++) begin
      alive[c]       = rst_n[c];
      prev_synced[c] = rst_n[c] && synced[c];
      prev_phase[c]  = phase[c];
    end
    cyc++;
  end

  // ==========================================================================
  // Stimulus, slot timing and fabric outputs, at every falling edge
  // ==========================================================================

  always @(negedge clk) begin
    logic pulse;
    pulse = (cyc >= SyncStart) && ((cyc - SyncStart) % SyncEvery == 0);

    /*verilator unroll_disable*/
    for (int c = 0; c < NumCores; c++) begin
      cfg[c]     = cfg_req[c];
      pwr_cfg[c] = pwr_req[c];

      // Reset, released on an RX sof when asked
      if (rst_req[c]) begin
        rst_n[c] = 1'b0;
      end else if (!rst_n[c]) begin
        logic release_now;
        release_now = 1'b1;
        first_sof_link[c] = -1;
        if (rel_on_sof[c]) begin
          release_now = 1'b0;
          for (int r = 0; r < NumLinks; r++) begin
            fbeat_t e;
            e = line[r][c][int'(cyc%LineSize)];
            if (e.valid && e.sof && !release_now) begin
              release_now = 1'b1;
              first_sof_link[c] = r;
            end
          end
        end
        if (release_now) begin
          rst_n[c] = 1'b1;
          release_cyc[c] = cyc;
          if (rel_on_sof[c]) first_sof_cyc[c] = cyc;
          rel_on_sof[c] = 1'b0;
        end
      end

      // Slot timer of the core
      if (!rst_n[c]) begin
        core_synced[c] = 1'b0;
        core_phase[c]  = '0;
        core_slot[c]   = '0;
      end else if (pulse) begin
        if (!core_synced[c]) core_slot[c] = '0;
        else core_slot[c] = {core_slot[c][SlotBits-1:7], 7'd0};
        core_synced[c] = 1'b1;
        core_phase[c]  = '0;
      end else if (core_synced[c]) begin
        if (slip_req[c] && core_phase[c] != 2'd3) begin
          core_phase[c] = '0;
          slip_req[c]   = 1'b0;
        end else begin
          if (core_phase[c] == 2'd3) core_slot[c]++;
          core_phase[c]++;
        end
      end
      synced[c] = core_synced[c];
      phase[c] = core_phase[c];
      slot[c] = core_slot[c];
      dec_view[c] = '0;
      if (dis_tab[c].exists(int'(core_slot[c] + 1) % 128)) begin
        dec_view[c].depart.discharge = 1'b1;
        dec_view[c].depart.shift = 3'(dis_tab[c][int'(core_slot[c]+1)%128]);
      end

      // Peer restart controls: a pulse, a quiet level and RESTART links
      for (int x = 0; x < NumCores; x++) begin
        peer_restart[c][x] = rst_n[c] && restart_req[c][x];
        restart_req[c][x]  = 1'b0;
        peer_quiet[c][x]   = quiet_left[c][x] != 0;
        if (quiet_left[c][x] != 0) quiet_left[c][x]--;
      end
      for (int l = 0; l < NumLinks; l++) begin
        tx_restart[c][l] = send_left[c][l] != 0;
        if (send_left[c][l] != 0) send_left[c][l]--;
      end

      // Releases of queued static cells come at slot starts, one per slot at
      // most, and never for a cell that is not yet in the queue
      for (int l = 0; l < NumLinks; l++) begin
        st_due[c][l] = 1'b0;
        if (rst_n[c] && synced[c] && phase[c] == 2'd0 && unreleased[c][l] != 0 && $urandom_range(
                99
            ) < due_pct[c]) begin
          st_due[c][l] = 1'b1;
          unreleased[c][l]--;
        end
      end

      // Host side of the TX lanes
      for (int l = 0; l < NumLinks; l++) begin
        // A staged cell that can no longer reach its slot is not offered, as
        // the buffer manager never delivers one that late
        while (dis_todo[c][l].size() != 0 && !drv_valid[c][l] &&
               ((dis_todo[c][l][0] - int'(core_slot[c] + 1) + 128) % 128 < 1 ||
                (dis_todo[c][l][0] - int'(core_slot[c] + 1) + 128) % 128 > StageLeadSlots)) begin
          void'(dis_todo[c][l].pop_front());
          dis_discarded++;
        end
        // An aimed cell enters at a slot edge, toward the VOQ whose report
        // that edge reads, in a slot that sends no DATA cell
        if (!drv_valid[c][l] && dis_todo[c][l].size() == 0 && aim_left[c][l] != 0 && rst_n[c] &&
            core_synced[c] && core_phase[c] == 2'd0 && !st_due[c][l] &&
            st_q[c][l].size() < StDepth) begin
          mqv_tx_cell_t fresh;
          logic [4:0] ptr;
          ptr             = next_report_ptr(c, l);
          fresh           = '0;
          fresh.data      = random_payload();
          fresh.voq.om    = core_id_t'((c + l) % NumCores);
          fresh.voq.port  = port_id_t'(ptr >> 2);
          fresh.voq.cls   = cls_t'(ptr);
          fresh.len       = cell_len_t'(PayloadBytes);
          fresh.sop       = 1'b1;
          fresh.eop       = 1'b1;
          drv_cell[c][l]  = fresh;
          drv_valid[c][l] = 1'b1;
          aim_left[c][l]--;
        end else if (!drv_valid[c][l] && (dis_todo[c][l].size() != 0 || $urandom_range(
                99
            ) < load_pct[c])) begin
          mqv_tx_cell_t fresh;
          fresh.data = random_payload();
          fresh.voq.om = core_id_t'((c + l) % NumCores);
          fresh.voq.port = port_id_t'($urandom_range(7));
          fresh.voq.cls = cls_t'($urandom_range(3));
          if (hot_voq[c] >= 0) begin
            fresh.voq.port = port_id_t'(hot_voq[c] >> 2);
            fresh.voq.cls  = cls_t'(hot_voq[c]);
          end
          fresh.len = ($urandom_range(3) == 0) ? cell_len_t'($urandom_range(1, PayloadBytes)) :
              cell_len_t'(PayloadBytes);
          fresh.sop = 1'($urandom);
          fresh.eop = 1'($urandom);
          fresh.discharge = (dis_todo[c][l].size() != 0);
          fresh.target = '0;
          if (dis_todo[c][l].size() != 0) fresh.target = target_t'(dis_todo[c][l].pop_front());
          drv_cell[c][l]  = fresh;
          drv_valid[c][l] = 1'b1;
        end
        tx_valid[c][l] = drv_valid[c][l];
        if (drv_valid[c][l]) begin
          tx_cell[c][l] = drv_cell[c][l];
        end else begin
          tx_cell[c][l].discharge = 1'($urandom);
        end
      end
    end

    // Fabric routing changes on whole slots
    if (cyc % SlotBeats == (SyncStart % SlotBeats)) begin
      for (int r = 0; r < NumLinks; r++) fe_shift[r] = fe_shift_req[r];
    end

    // Fabric outputs with faults
    /*verilator unroll_disable*/
    for (int r = 0; r < NumLinks; r++) begin
      for (int j = 0; j < NumCores; j++) begin
        fbeat_t e;
        int     at;
        at = int'(cyc % LineSize);
        e = line[r][j][at];
        line[r][j][at] = '0;
        if (e.valid && e.index == 2'd0) begin
          dark_on[r][j]  = dark_req[r][j];
          cur_kind[r][j] = FaultNone;
          if (fault_count[r][j] != 0) begin
            fault_count[r][j]--;
            cur_kind[r][j] = fault_kind[r][j];
            cur_bit[r][j]  = $urandom_range(BeatBits - 1);
            unique case (fault_kind[r][j])
              FaultCorrupt: cur_beat[r][j] = $urandom_range(SlotBeats - 1);
              FaultNoSof:   cur_beat[r][j] = 0;
              default:      cur_beat[r][j] = $urandom_range(1, SlotBeats - 1);
            endcase
          end
        end
        if (e.valid && dark_on[r][j]) begin
          e.valid = 1'b0;
          e.sof   = 1'b0;
        end else if (e.valid && cur_kind[r][j] != FaultNone && int'(e.index) == cur_beat[r][j]) begin
          unique case (cur_kind[r][j])
            FaultCorrupt: e.data[cur_bit[r][j]] = ~e.data[cur_bit[r][j]];
            FaultGap:     e.valid = 1'b0;
            FaultSof:     e.sof = 1'b1;
            default:      e.valid = 1'b0;
          endcase
        end
        rx_lvalid[j][r] = e.valid;
        rx_sof[j][r]    = e.valid && e.sof;
        rx_data[j][r]   = e.data;

        // PHY up changes wait until the previous cycle held no last beat
        if (rx_up_in[j][r] != up_req[j][r] && rxm_last_cyc[j][r] != cyc - 1) begin
          rx_up_in[j][r] = up_req[j][r];
        end
      end
    end
  end

  // ==========================================================================
  // Sequence helpers
  // ==========================================================================

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_slots(int n);
    wait_cycles(n * SlotBeats);
  endtask

  task automatic set_load(int pct);
    for (int c = 0; c < NumCores; c++) load_pct[c] = pct;
  endtask

  task automatic arm_fault(int r, int j, fault_e kind, int count);
    fault_kind[r][j]  = kind;
    fault_count[r][j] = count;
  endtask

  // Restart toward peer x as the restart unit drives it, with RESTART cells
  // on the static link toward x for part of the quiet period when asked
  task automatic restart_peer(int c, int x, int quiet_slots, int send_slots);
    restart_req[c][x] = 1'b1;
    if (quiet_left[c][x] < quiet_slots * SlotBeats) quiet_left[c][x] = quiet_slots * SlotBeats;
    if (send_slots > 0) send_left[c][(x-c+NumCores)%NumCores] = send_slots * SlotBeats;
  endtask

  task automatic wait_chassis_pulse();
    @(posedge clk);
    while (((cyc - SyncStart) % SyncEvery) != 1) @(posedge clk);
  endtask

  // ==========================================================================
  // CRC unit against the zlib vectors
  // ==========================================================================

  task automatic crc_vector_test();
    image_t sentinel;
    int     count;
    string  path;
    sentinel = {CellBytes{8'hA5}};
    foreach (vectors[i]) vectors[i] = sentinel;
    if (!$value$plusargs("crc_vectors=%s", path)) path = VectorFile;
    $readmemh(path, vectors);
    count = 0;
    while (count < MaxVectors && vectors[count] != sentinel) count++;
    `CHECK(count >= 32, ("only %0d CRC vectors read from %s", count, path))

    @(negedge clk);
    vec_rst_n = 1'b1;
    for (int i = 0; i < count; i++) begin
      image_t vector;
      image_t flipped;
      logic [31:0] state;
      vector = vectors[i];

      // Reference table against zlib
      `CHECK(zlib_crc(vector[CellBits-33:0]) == vector[CellBits-1-:32],
             ("vector %0d: reference CRC disagrees with zlib", i))

      // Streaming generator, four chunks after the start
      @(negedge clk);
      vec_hdr     = mqv_hdr_t'(vector[95:0]);
      vec_payload = vector[CellBits-33:96];
      vec_start   = 1'b1;
      @(negedge clk);
      vec_start = 1'b0;
      repeat (3) @(negedge clk);
      `CHECK(vec_done && vec_crc == vector[CellBits-1-:32],
             ("vector %0d: generator %08h, zlib %08h", i, vec_crc, vector[CellBits-1-:32]))

      // Beat steps of the receiver, whole cell to the residue
      state = 32'hFFFFFFFF;
      for (int b = 0; b < SlotBeats; b++) begin
        vec_step_in   = state;
        vec_step_data = vector[BeatBits*b+:BeatBits];
        @(negedge clk);
        state = vec_step_out;
      end
      `CHECK(state == 32'hDEBB20E3, ("vector %0d: residue %08h", i, state))

      // One flipped bit must break the residue
      flipped = vector;
      flipped[$urandom_range(CellBits-1)] ^= 1'b1;
      state = 32'hFFFFFFFF;
      for (int b = 0; b < SlotBeats; b++) begin
        vec_step_in   = state;
        vec_step_data = flipped[BeatBits*b+:BeatBits];
        @(negedge clk);
        state = vec_step_out;
      end
      `CHECK(state != 32'hDEBB20E3, ("vector %0d: flipped bit passes", i))
    end
    $display("[%0d] CRC vectors: %0d cells checked", cyc, count);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    int unsigned fail_mark;

    build_crc_table();
    /*verilator unroll_disable*/
    for (int c = 0; c < NumCores; c++) begin
      rst_n[c]          = 1'b0;
      rst_req[c]        = 1'b1;
      rel_on_sof[c]     = 1'b0;
      slip_req[c]       = 1'b0;
      load_pct[c]       = 0;
      cfg_req[c]        = MqvRtCfgReset;
      cfg[c]            = MqvRtCfgReset;
      pwr_cfg[c]        = MqvPwrCfgReset;
      pwr_req[c]        = MqvPwrCfgReset;
      hot_voq[c]        = -1;
      sleep_mode[c]     = 1'b0;
      tx_pick[c]        = '0;
      release_cyc[c]    = 0;
      due_pct[c]        = 75;
      st_due[c]         = '0;
      first_sof_cyc[c]  = -1;
      first_sof_link[c] = -1;
      core_synced[c]    = 1'b0;
      core_phase[c]     = '0;
      core_slot[c]      = '0;
      synced[c]         = 1'b0;
      phase[c]          = '0;
      slot[c]           = '0;
      tx_valid[c]       = '0;
      tx_cell[c]        = '0;
      rx_lvalid[c]      = '0;
      rx_sof[c]         = '0;
      rx_data[c]        = '0;
      rx_up_in[c]       = '1;
      tx_restart[c]     = '0;
      peer_restart[c]   = '0;
      peer_quiet[c]     = '0;
      for (int x = 0; x < NumCores; x++) begin
        restart_req[c][x] = 1'b0;
        quiet_left[c][x]  = 0;
        send_left[c][x]   = 0;
      end
      reset_model(c);
      for (int l = 0; l < NumLinks; l++) begin
        drv_valid[c][l] = 1'b0;
        drv_cell[c][l]  = '0;
        up_req[c][l]    = 1'b1;
        in_index[c][l]  = '0;
        aim_left[c][l]  = 0;
      end
    end
    /*verilator unroll_disable*/
    for (int r = 0; r < NumLinks; r++) begin
      fe_shift[r]     = 0;
      fe_shift_req[r] = 0;
      for (int j = 0; j < NumCores; j++) begin
        delay[r][j]       = FirstHop + $urandom_range(MaxSkew);
        fault_kind[r][j]  = FaultNone;
        fault_count[r][j] = 0;
        cur_kind[r][j]    = FaultNone;
        cur_beat[r][j]    = 0;
        cur_bit[r][j]     = 0;
        dark_req[r][j]    = 1'b0;
        dark_on[r][j]     = 1'b0;
        for (int a = 0; a < LineSize; a++) line[r][j][a] = '0;
      end
    end
    foreach (tally[k]) tally[k] = 0;
    held_core           = -1;
    held_departs        = 0;
    backpressure        = 0;
    frame_errors        = 0;
    first_sof_seen      = 0;
    dis_refused         = 0;
    held_static         = 0;
    deferred_sends      = 0;
    dis_discarded       = 0;
    sent_reports        = 0;
    restart_sent        = 0;
    dead_static         = 0;
    dead_staged         = 0;
    dead_pushed         = 0;
    rep_idle            = 0;
    rep_sleep           = 0;
    rep_zero            = 0;
    rep_same_idle       = 0;
    rep_same_sleep      = 0;
    rep_other_dst       = 0;
    rep_count_wrap      = 0;
    rep_pair_wrap       = 0;
    rep_restarted       = 0;
    rep_after_dead      = 0;

    // Link thresholds differ per core, including the zero settings
    cfg_req[2].down_crc = 4'd2;
    cfg_req[2].up_good  = 4'd3;
    cfg_req[5].down_crc = 4'd0;
    cfg_req[5].up_good  = 4'd0;

    crc_vector_test();

    // Cells offered during reset are taken only once it ends
    set_load(60);
    wait_cycles(6);
    for (int c = 0; c < NumCores; c++) rst_req[c] = 1'b0;
    wait_chassis_pulse();
    wait_cycles(2);
    `CHECK(synced[0] && synced[7], ("cores not synchronised"))

    // Heavy static traffic with backpressure
    $display("[%0d] phase: static traffic", cyc);
    fail_mark = n_fail;
    wait_slots(600);
    `CHECK(n_fail == fail_mark, ("static traffic phase failed"))

    // Every link of core 1 stamps one VOQ past 128 cells and its pair past
    // 512, and the idle slots at the end name every VOQ in a report
    $display("[%0d] phase: report wrap", cyc);
    fail_mark   = n_fail;
    load_pct[1] = 100;
    hot_voq[1]  = 22;
    wait_slots(200);
    hot_voq[1] = -1;
    wait_slots(200);
    load_pct[1] = 0;
    wait_slots(50);
    `CHECK(
        rep_count_wrap >= NumLinks && rep_pair_wrap > 0,
        ("reports past the wrap: %0d of a count, %0d of pair_seq", rep_count_wrap, rep_pair_wrap))
    `CHECK(n_fail == fail_mark, ("report wrap phase failed"))

    // Core 0 stamps the reported VOQ in the cycle in which each IDLE cell
    // reads its report, every second slot
    $display("[%0d] phase: report with a stamp in its cycle", cyc);
    begin
      int mark_same;
      mark_same   = rep_same_idle;
      load_pct[0] = 0;
      due_pct[0]  = 100;
      wait_slots(10);
      for (int l = 0; l < NumLinks; l++) aim_left[0][l] = 12;
      wait_slots(40);
      `CHECK(rep_same_idle - mark_same >= 12 * NumLinks,
             ("%0d IDLE reports with a stamp in their cycle, expected %0d", rep_same_idle - mark_same,
              12 * NumLinks))
    end

    // Core 0 in link sleep without releases: SLEEP cells and keep-alives
    // carry reports, and cells stamped at the keep-alive wake reach them
    $display("[%0d] phase: SLEEP reports", cyc);
    begin
      int   mark_sleep;
      int   mark_same;
      logic seen_asleep[NumLinks];
      logic aimed      [NumLinks];
      mark_sleep    = rep_sleep;
      mark_same     = rep_same_sleep;
      due_pct[0]    = 0;
      sleep_mode[0] = 1'b1;
      wait_cycles(1);
      pwr_req[0].link_sleep = 1'b1;
      for (int l = 0; l < NumLinks; l++) begin
        seen_asleep[l] = 1'b0;
        aimed[l]       = 1'b0;
      end
      for (int n = 0; n < 170 * SlotBeats; n++) begin
        @(posedge clk);
        for (int l = 0; l < NumLinks; l++) begin
          if (tx_sleep[0][l]) begin
            seen_asleep[l] = 1'b1;
          end else if (seen_asleep[l] && !aimed[l]) begin
            aim_left[0][l] = StDepth;
            aimed[l]       = 1'b1;
          end
        end
      end
      pwr_req[0].link_sleep = 1'b0;
      wait_slots(6);
      sleep_mode[0] = 1'b0;
      for (int l = 0; l < NumLinks; l++) begin
        `CHECK(aimed[l] && st_q[0][l].size() == StDepth,
               ("core 0 link %0d slept %0b with %0d cells held", l, aimed[l], st_q[0][l].size()))
        aim_left[0][l] = 0;
      end
      due_pct[0] = 75;
      `CHECK(rep_sleep - mark_sleep >= 3 * NumLinks,
             ("%0d SLEEP cells with a report, expected %0d", rep_sleep - mark_sleep, 3 * NumLinks))
      `CHECK(rep_same_sleep - mark_same == NumLinks,
             ("%0d SLEEP reports with a stamp in their cycle, expected %0d",
              rep_same_sleep - mark_same, NumLinks))
      wait_slots(10);
    end

    // Random corrupted cells, some in runs that take links down
    $display("[%0d] phase: corruption", cyc);
    set_load(25);
    for (int n = 0; n < 16; n++) begin
      arm_fault($urandom_range(NumLinks - 1), $urandom_range(NumCores - 1), FaultCorrupt,
                $urandom_range(1, 5));
      wait_slots(20);
    end

    // DOWN_CRC consecutive errors, then UP_GOOD good cells
    $display("[%0d] phase: down by CRC errors", cyc);
    begin
      longint down_at;
      longint up_at;
      down_at = -1;
      up_at   = -1;
      arm_fault(3, 0, FaultCorrupt, 4);
      for (int n = 0; n < 80 * SlotBeats && up_at < 0; n++) begin
        @(posedge clk);
        if (!rx_up[0][3] && down_at < 0) down_at = cyc;
        if (rx_up[0][3] && down_at >= 0) up_at = cyc;
      end
      `CHECK(down_at >= 0 && up_at >= 0, ("link 3 of core 0 did not go down and up"))
      `CHECK(up_at - down_at >= 3 * SlotBeats && up_at - down_at <= 5 * SlotBeats,
             ("link 3 of core 0 down for %0d cycles, UP_GOOD is four cells", up_at - down_at))
    end

    // PHY down with cells flowing, and a dark link
    $display("[%0d] phase: PHY down", cyc);
    up_req[4][1]   = 1'b0;
    dark_req[6][6] = 1'b1;
    wait_slots(50);
    up_req[6][6] = 1'b0;
    wait_slots(30);
    `CHECK(!rx_up[4][1] && !rx_up[6][6], ("links up while the PHY is down"))
    up_req[4][1] = 1'b1;
    up_req[6][6] = 1'b1;
    wait_slots(10);
    dark_req[6][6] = 1'b0;
    wait_slots(60);
    `CHECK(rx_up[4][1] && rx_up[6][6], ("links not back up after the PHY"))

    // Framing errors
    $display("[%0d] phase: framing", cyc);
    for (int n = 0; n < 18; n++) begin
      arm_fault($urandom_range(NumLinks - 1), $urandom_range(NumCores - 1),
                fault_e'(FaultGap + (n % 3)), $urandom_range(1, 2));
      wait_slots(15);
    end

    // Misrouting fabric element
    $display("[%0d] phase: misroute", cyc);
    fe_shift_req[5] = 1;
    wait_slots(25);
    fe_shift_req[5] = 0;
    wait_slots(60);

    // Without releases the static queues fill and nothing departs, then each
    // release sends one cell in the next slot
    $display("[%0d] phase: release", cyc);
    set_load(40);
    due_pct[4] = 0;
    wait_slots(StDepth + 1);
    held_core = 4;
    wait_slots(30);
    held_core = -1;
    `CHECK(held_departs == 0, ("%0d static cells left core 4 without a release", held_departs))
    `CHECK(st_q[4][1].size() == StDepth,
           ("core 4 link 1 holds %0d cells without releases", st_q[4][1].size()))
    load_pct[4] = 0;
    due_pct[4]  = 100;
    wait_slots(1);
    wait_cycles(1);
    `CHECK(taken_cyc[4][1] == due_cyc[4][1] && owed[4][1] == 0,
           ("core 4 link 1 release at %0d, taken at %0d", due_cyc[4][1], taken_cyc[4][1]))
    wait_slots(8);
    `CHECK(st_q[4][1].size() == 0 && owed[4][1] == 0, ("core 4 link 1 not drained by releases"))

    // TX_ENABLE cleared on two links, queues hold
    $display("[%0d] phase: TX enable", cyc);
    set_load(40);
    cfg_req[1].tx_enable[2] = 1'b0;
    cfg_req[1].tx_enable[5] = 1'b0;
    cfg_req[ArbCore].tx_enable[3] = 1'b0;
    wait_slots(40);
    cfg_req[1].tx_enable = '1;
    cfg_req[ArbCore].tx_enable = '1;
    wait_slots(60);
    `CHECK(deferred_sends >= 3, ("arbiter core sent %0d cells on a cleared link", deferred_sends))

    // Discharge slots on core 2: five links staged, three fill with IDLE,
    // and link 1 is disabled at the slot so its staged cell is dropped
    $display("[%0d] phase: discharge slots", cyc);
    set_load(40);
    begin
      int t;
      int mark_fill;
      int mark_drop;
      int mark_held;
      mark_fill = tally[EvIdleFill];
      mark_drop = tally[EvStageDrop];
      while (phase[2] != 2'd1) @(posedge clk);
      t = (int'(slot[2]) + 6) % 128;
      dis_tab[2][t] = 3;
      for (int l = 0; l < 5; l++) dis_todo[2][l].push_back(t);
      wait_slots(3);
      cfg_req[2].tx_enable[1] = 1'b0;
      wait_slots(4);
      cfg_req[2].tx_enable[1] = 1'b1;
      `CHECK(tally[EvIdleFill] - mark_fill == 3,
             ("core 2 idle fill %0d, expected 3", tally[EvIdleFill] - mark_fill))
      `CHECK(tally[EvStageDrop] - mark_drop == 1,
             ("core 2 stage drops %0d, expected 1", tally[EvStageDrop] - mark_drop))

      // Late discharge on core 4 under heavy static load: every link sends
      // IDLE and the static cells wait for the next static slot
      set_load(90);
      wait_slots(10);
      mark_fill = tally[EvIdleFill];
      mark_held = held_static;
      while (phase[4] != 2'd1) @(posedge clk);
      t = (int'(slot[4]) + 2) % 128;
      dis_tab[4][t] = 5;
      wait_slots(4);
      `CHECK(tally[EvIdleFill] - mark_fill == NumLinks,
             ("core 4 idle fill %0d, expected %0d", tally[EvIdleFill] - mark_fill, NumLinks))
      `CHECK(held_static > mark_held, ("no static cell held by the late discharge"))

      // Five discharge slots staged at once fill the discharge queues of
      // core 6 (three in a row, a static slot, two more)
      set_load(0);
      wait_slots(8);
      while (phase[6] != 2'd1) @(posedge clk);
      for (int k = 0; k < 6; k++) begin
        if (k == 3) continue;
        t = (int'(slot[6]) + 3 + k) % 128;
        dis_tab[6][t] = k;
        for (int l = 0; l < NumLinks; l++) dis_todo[6][l].push_back(t);
      end
      wait_slots(10);

      // Random discharge slots, staged cells on some links, late ones and
      // links disabled now and then
      set_load(40);
      for (int n = 0; n < 150; n++) begin
        int c;
        c = $urandom_range(NumCores - 1);
        if (phase[c] == 2'd1 || phase[c] == 2'd2) begin
          int lead;
          lead = $urandom_range(2, 6);
          t = (int'(slot[c]) + lead) % 128;
          if (!dis_tab[c].exists(
                  t
              ) && !dis_tab[c].exists(
                  (t + 1) % 128
              ) && !dis_tab[c].exists(
                  (t + 127) % 128
              )) begin
            dis_tab[c][t] = $urandom_range(NumCores - 1);
            if (lead >= 2 && $urandom_range(3) != 0) begin
              for (int l = 0; l < NumLinks; l++) begin
                if ($urandom_range(
                        2
                    ) != 0 && dis_todo[c][l].size() == 0 &&
                        (dis_q[c][l].size() == 0 || int'(dis_q[c][l][$].tx.target) != t)) begin
                  dis_todo[c][l].push_back(t);
                end
              end
            end
          end
        end
        if ($urandom_range(9) == 0) begin
          cfg_req[c].tx_enable[$urandom_range(NumLinks-1)] = 1'b0;
        end else if ($urandom_range(3) == 0) begin
          cfg_req[c].tx_enable = '1;
        end
        wait_cycles($urandom_range(1, 8));
      end
      for (int c = 0; c < NumCores; c++) cfg_req[c].tx_enable = '1;
      wait_slots(12);
      $display("[%0d] discharge: idle fill %0d, stage drops %0d, static cells held %0d, late %0d",
               cyc, tally[EvIdleFill], tally[EvStageDrop], held_static, dis_discarded);
    end
    `CHECK(sent_reports > 1000, ("pair sent reports %0d", sent_reports))
    `CHECK(rep_other_dst > 0, ("no fill cell reported toward a discharge OM"))

    // Slot timer realign under traffic
    $display("[%0d] phase: realign", cyc);
    set_load(60);
    wait_cycles(2);
    slip_req[5] = 1'b1;
    wait_slots(40);

    // Two realigns in a row hold phase 0 for two cycles
    wait_cycles(3);
    slip_req[2] = 1'b1;
    while (slip_req[2]) @(posedge clk);
    slip_req[2] = 1'b1;
    wait_slots(2);
    `CHECK(!slip_req[2], ("second realign of core 2 not applied"))
    wait_chassis_pulse();
    wait_slots(60);

    // Reset of one core mid-traffic, released on an RX sof
    $display("[%0d] phase: core reset", cyc);
    wait_cycles($urandom_range(2, 9));
    rst_req[3]    = 1'b1;
    rel_on_sof[3] = 1'b1;
    wait_cycles(12);
    rst_req[3] = 1'b0;
    wait_cycles(40);
    `CHECK(rst_n[3] && first_sof_link[3] >= 0, ("core 3 reset not released on a sof"))
    wait_chassis_pulse();
    wait_slots(150);

    // Link-up restart of core 2 toward core 5 under traffic, RESTART heard
    // again, and a core restart of core 6 (every link, every peer quiet)
    $display("[%0d] phase: restart", cyc);
    set_load(60);
    begin
      int mark_drop;
      int mark_heard;
      int mark_sent;
      mark_drop  = tally[EvStageDrop];
      mark_heard = tally[EvRestartRx];
      mark_sent  = restart_sent;
      restart_peer(2, 5, 40, 30);
      wait_slots(9);
      restart_peer(2, 5, 40, 0);
      wait_cycles(3);
      restart_peer(2, 5, 40, 0);
      for (int x = 0; x < NumCores; x++) restart_peer(6, x, 30, 0);
      for (int l = 0; l < NumLinks; l++) send_left[6][l] = 25 * SlotBeats;
      wait_slots(60);
      `CHECK(tally[EvStageDrop] > mark_drop, ("no cell dropped toward a restarted peer"))
      `CHECK(restart_sent - mark_sent >= 30 + 8 * 24,
             ("only %0d RESTART cells sent", restart_sent - mark_sent))
      `CHECK(tally[EvRestartRx] - mark_heard >= 30 + 8 * 24,
             ("only %0d RESTART cells heard", tally[EvRestartRx] - mark_heard))

      // Restarts under discharge slots drop staged cells of the peer
      for (int n = 0; n < 120; n++) begin
        int c;
        int t;
        c = $urandom_range(NumCores - 1);
        if (phase[c] == 2'd1 && n % 3 == 0) begin
          t = (int'(slot[c]) + 4) % 128;
          if (!dis_tab[c].exists(
                  t
              ) && !dis_tab[c].exists(
                  (t + 1) % 128
              ) && !dis_tab[c].exists(
                  (t + 127) % 128
              )) begin
            dis_tab[c][t] = $urandom_range(NumCores - 1);
            for (int l = 0; l < NumLinks; l++) begin
              if (dis_todo[c][l].size() == 0 &&
                  (dis_q[c][l].size() == 0 || int'(dis_q[c][l][$].tx.target) != t)) begin
                dis_todo[c][l].push_back(t);
              end
            end
            if ($urandom_range(1) == 0) restart_peer(c, $urandom_range(NumCores - 1), 2, 0);
          end
        end
        if ($urandom_range(7) == 0) restart_peer(c, $urandom_range(NumCores - 1), 3, 0);
        wait_cycles($urandom_range(1, 8));
      end
      wait_slots(20);
      `CHECK(dead_staged > 0 && dead_static > 0 && dead_pushed > 0,
             ("dead cells: %0d staged, %0d static, %0d offered", dead_staged, dead_static,
              dead_pushed))
      `CHECK(rep_zero > 0 && rep_restarted > 0 && rep_after_dead > 0,
             ("reports: %0d empty in a quiet period, %0d after a restart, %0d after a drop",
              rep_zero, rep_restarted, rep_after_dead))
      $display("[%0d] restart: RESTART sent %0d, dropped %0d static, %0d staged, %0d offered", cyc,
               restart_sent, dead_static, dead_staged, dead_pushed);
    end

    // Mixed faults at moderate load
    $display("[%0d] phase: mixed", cyc);
    set_load(30);
    for (int n = 0; n < 20; n++) begin
      arm_fault($urandom_range(NumLinks - 1), $urandom_range(NumCores - 1), fault_e'($urandom_range(
                FaultCorrupt, FaultNoSof)), 1);
      wait_slots(12);
    end

    // Drain
    $display("[%0d] phase: drain", cyc);
    set_load(0);
    wait_slots(80);
    for (int c = 0; c < NumCores; c++) begin
      for (int l = 0; l < NumLinks; l++) begin
        `CHECK(!drv_valid[c][l] && st_q[c][l].size() == 0 && exp_rx[c][l].size() == 0,
               ("core %0d link %0d not drained", c, l))
        `CHECK(dis_q[c][l].size() == 0,
               ("core %0d link %0d holds %0d discharge cells", c, l, dis_q[c][l].size()))
        `CHECK(rx_up[c][l], ("core %0d link %0d down at the end", c, l))
      end
    end

    // Every case was exercised
    `CHECK(tally[EvCellsRx] > 10000, ("only %0d DATA cells received", tally[EvCellsRx]))
    `CHECK(tally[EvCrcErr] > 20, ("only %0d CRC errors", tally[EvCrcErr]))
    `CHECK(frame_errors > 10, ("only %0d framing errors", frame_errors))
    `CHECK(tally[EvMisroute] > 20, ("only %0d misrouted cells", tally[EvMisroute]))
    `CHECK(tally[EvDown] > 4, ("only %0d link downs", tally[EvDown]))
    `CHECK(tally[EvStageDrop] > 0, ("no stage drop"))
    `CHECK(backpressure > 100, ("only %0d cycles of backpressure", backpressure))
    `CHECK(dis_refused > 0, ("full discharge queue never refused a cell"))
    `CHECK(first_sof_seen > 0, ("no cell taken from the first cycle after reset"))
    `CHECK(tally[EvUpRise] > 4, ("only %0d link-up events", tally[EvUpRise]))

    $display("[%0d] events: cells_tx %0d idle_tx %0d stage_drop %0d cells_rx %0d idle_rx %0d", cyc,
             tally[EvCellsTx], tally[EvIdleTx], tally[EvStageDrop], tally[EvCellsRx],
             tally[EvIdleRx]);
    $display("[%0d] events: crc_err %0d (framing %0d) misroute %0d down %0d", cyc, tally[EvCrcErr],
             frame_errors, tally[EvMisroute], tally[EvDown]);
    $display("[%0d] reports: IDLE %0d SLEEP %0d empty %0d, stamp in cycle %0d/%0d, fill %0d", cyc,
             rep_idle, rep_sleep, rep_zero, rep_same_idle, rep_same_sleep, rep_other_dst);
    $display("[%0d] reports: count wrap %0d pair wrap %0d after restart %0d after drop %0d", cyc,
             rep_count_wrap, rep_pair_wrap, rep_restarted, rep_after_dead);
    $display("%0d passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0) $fatal(1, "tb_mqv_link failed");
    $finish;
  end

endmodule
