// ============================================================================
// mqv_tb_pkg.sv : chassis testbench constants, helpers and shared state
// ============================================================================

package mqv_tb_pkg;

  import mqv_pkg::*;

  // ==========================================================================
  // Chassis figures
  // ==========================================================================

  localparam int NumCores = 8;
  localparam int NumChans = 8;
  localparam int NumLinks = 8;
  localparam int NumCls = 4;
  localparam int CyclesPerSlot = 4;
  localparam int SyncSlots = 128;
  localparam int TagBytes = 5;
  localparam int FabricDepth = 256;
  localparam int MaxOneWay = 40;
  localparam int MaxSkew = 32;

  // Egress buffer of every core, 512 cells in the small chassis build
`ifdef MQV_TB_SMALL_EBUF
  localparam int EbufCells = 512;
`else
  localparam int EbufCells = 4096;
`endif

  typedef logic [CellBits-1:0] cell_bits_t;

  // ==========================================================================
  // Register map
  // ==========================================================================

  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegStatus = 12'h004;
  localparam logic [11:0] RegCommit = 12'h008;
  localparam logic [11:0] RegIrqStatus = 12'h00C;
  localparam logic [11:0] RegIrqEnable = 12'h010;
  localparam logic [11:0] RegClkHold = 12'h014;
  localparam logic [11:0] RegVoqThresh = 12'h040;
  localparam logic [11:0] RegSharedThresh = 12'h050;
  localparam logic [11:0] RegDrrQuantum = 12'h060;
  localparam logic [11:0] RegLossTimeout = 12'h080;
  localparam logic [11:0] RegReasmTimeout = 12'h084;
  localparam logic [11:0] RegLinkErr = 12'h088;
  localparam logic [11:0] RegTxEnable = 12'h08C;
  localparam logic [11:0] RegSyncErr = 12'h100;

  localparam logic [31:0] IdValue = 32'h4D51_5601;

  // Counter indices within a group
  typedef enum int {
    IngPktIn,
    IngDropAdmit,
    IngDropTkeep,
    IngDropOversize
  } ing_ctr_e;

  typedef enum int {
    LnkCellsTx,
    LnkIdleTx,
    LnkCellsRx,
    LnkIdleRx,
    LnkCrcErr,
    LnkMisroute,
    LnkDown,
    LnkStageDrop
  } lnk_ctr_e;

  typedef enum int {
    RsqLost,
    RsqLate,
    RsqDup,
    RsqOutOfWindow,
    RsqNoBuffer
  } rsq_ctr_e;

  typedef enum int {
    EbmPktOut,
    EbmDropGap,
    EbmDropTimeout
  } ebm_ctr_e;

  localparam int NumIngCtr = 4;
  localparam int NumLnkCtr = 8;
  localparam int NumRsqCtr = 5;
  localparam int NumEbmCtr = 3;

  function automatic logic [11:0] ing_addr(int chan, int which);
    return 12'(32'h200 + 32'h20 * chan + 8 * which);
  endfunction

  function automatic logic [11:0] lnk_addr(int link, int which);
    return 12'(32'h400 + 32'h40 * link + 8 * which);
  endfunction

  function automatic logic [11:0] rsq_addr(int src, int which);
    return 12'(32'h600 + 32'h40 * src + 8 * which);
  endfunction

  function automatic logic [11:0] ebm_addr(int port, int which);
    return 12'(32'h800 + 32'h20 * port + 8 * which);
  endfunction

  // ==========================================================================
  // Check tally
  // ==========================================================================

  int unsigned n_pass;
  int unsigned n_fail;
  int unsigned n_shown;
  int unsigned fail_show_limit;

  function automatic void tally_reset();
    n_pass          = 0;
    n_fail          = 0;
    n_shown         = 0;
    fail_show_limit = 200;
  endfunction

  function automatic void fail(string what);
    n_fail++;
    if (n_shown < fail_show_limit) begin
      n_shown++;
      $display("%t FAIL %s", $time, what);
    end else if (n_shown == fail_show_limit) begin
      n_shown++;
      $display("%t FAIL further failures counted but not shown", $time);
    end
  endfunction

  // For per-cycle checks: every failure counts, the first few are shown
  function automatic int fail_few(int shown, string what);
    if (shown < 3) fail(what);
    else n_fail++;
    return shown + 1;
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) n_pass++;
    else fail(what);
  endfunction

  function automatic void check_eq(longint seen, longint expected, string what);
    if (seen == expected) n_pass++;
    else fail($sformatf("%s: expected %0d, seen %0d", what, expected, seen));
  endfunction

  function automatic void check_range(longint seen, longint low, longint high, string what);
    if (seen >= low && seen <= high) n_pass++;
    else fail($sformatf("%s: expected %0d to %0d, seen %0d", what, low, high, seen));
  endfunction

  // ==========================================================================
  // CRC-32 as zlib.crc32, reflected polynomial 0xEDB88320
  // ==========================================================================

  logic [31:0] crc_table[256];
  bit crc_table_ready;

  function automatic void crc_table_build();
    logic [31:0] value;
    for (int n = 0; n < 256; n++) begin
      value = 32'(n);
      for (int k = 0; k < 8; k++) value = value[0] ? (32'hEDB8_8320 ^ (value >> 1)) : (value >> 1);
      crc_table[n] = value;
    end
    crc_table_ready = 1;
  endfunction

  function automatic logic [31:0] cell_crc(cell_bits_t bits);
    logic [31:0] crc;
    if (!crc_table_ready) crc_table_build();
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < CrcByteOffset; i++) crc = crc_table[8'(crc)^bits[8*i+:8]] ^ (crc >> 8);
    return ~crc;
  endfunction

  // ==========================================================================
  // Packet content
  // ==========================================================================

  // Every 240-byte segment opens with a tag: packet id in four bytes, then
  // the cell index. The rest is a hash of id and byte offset.

  function automatic logic [63:0] mix64(int unsigned id, int word);
    logic [63:0] h;
    h = (64'(id) * 64'h9E37_79B9_7F4A_7C15) ^ (64'(unsigned'(word)) * 64'hC2B2_AE3D_27D4_EB4F);
    h = h ^ (h >> 29);
    h = h * 64'hBF58_476D_1CE4_E5B9;
    return h ^ (h >> 32);
  endfunction

  function automatic logic [7:0] tag_byte(int unsigned id, int segment, int offset);
    if (offset < 4) return id[8*offset+:8];
    return 8'(segment);
  endfunction

  function automatic logic [7:0] pkt_byte(int unsigned id, int k);
    int          offset;
    logic [63:0] h;
    offset = k % PayloadBytes;
    if (offset < TagBytes) return tag_byte(id, k / PayloadBytes, offset);
    h = mix64(id, k >> 3);
    return h[8*(k&7)+:8];
  endfunction

  // Beat of a packet, bytes past its end zero
  function automatic beat_t pkt_beat(int unsigned id, int beat, int bytes);
    beat_t data;
    int    first;
    int    seg_start;
    int    offset;
    /* verilator no_inline_task */
    first = beat * BeatBytes;
    for (int w = 0; w < BeatBytes / 8; w++) data[64*w+:64] = mix64(id, (first >> 3) + w);
    for (int s = first / PayloadBytes; s * PayloadBytes < first + BeatBytes; s++) begin
      seg_start = s * PayloadBytes;
      for (int o = 0; o < TagBytes; o++) begin
        offset = seg_start + o - first;
        if (offset >= 0 && offset < BeatBytes) data[8*offset+:8] = tag_byte(id, s, o);
      end
    end
    for (int b = 0; b < BeatBytes; b++) if (first + b >= bytes) data[8*b+:8] = 8'h00;
    return data;
  endfunction

  // Every byte of a delivered packet, bytes past tkeep on the last beat ignored
  function automatic bit pkt_beats_match(int unsigned id, int bytes, beat_t beats[$],
                                         logic [63:0] last_keep);
    beat_t mask;
    /* verilator no_inline_task */
    for (int b = 0; b < beats.size(); b++) begin
      mask = '1;
      if (b == beats.size() - 1)
        for (int k = 0; k < BeatBytes; k++) if (!last_keep[k]) mask[8*k+:8] = 8'h00;
      if ((beats[b] & mask) != pkt_beat(id, b, bytes)) return 0;
    end
    return 1;
  endfunction

  // Payload of one segment as it must leave in a cell, bytes past len zero.
  // Segments start on a word boundary of the hash, so each word is drawn once.
  function automatic logic [PayloadBits-1:0] seg_payload(int unsigned id, int index, int len);
    logic [PayloadBits-1:0] data;
    /* verilator no_inline_task */
    for (int w = 0; w < PayloadBytes / 8; w++)
    data[64*w+:64] = mix64(id, index * (PayloadBytes / 8) + w);
    for (int o = 0; o < TagBytes; o++) data[8*o+:8] = tag_byte(id, index, o);
    if (len < PayloadBytes) data &= ~({PayloadBits{1'b1}} << (8 * len));
    return data;
  endfunction

  function automatic int cells_of(int bytes);
    return (bytes + PayloadBytes - 1) / PayloadBytes;
  endfunction

  function automatic int beats_of(int bytes);
    return (bytes + BeatBytes - 1) / BeatBytes;
  endfunction

  function automatic int cell_len(int bytes, int index);
    int rest;
    rest = bytes - index * PayloadBytes;
    return (rest > PayloadBytes) ? PayloadBytes : rest;
  endfunction

  function automatic logic [63:0] keep_of(int count);
    return (count >= 64) ? '1 : ((64'd1 << count) - 64'd1);
  endfunction

  function automatic int popcount64(logic [63:0] value);
    int n;
    /* verilator no_inline_task */
    n = 0;
    for (int i = 0; i < 64; i++) n += int'(value[i]);
    return n;
  endfunction

  function automatic mqv_hdr_t cell_hdr(cell_bits_t bits);
    return mqv_hdr_t'(bits[8*HdrBytes-1:0]);
  endfunction

  function automatic logic [7:0] cell_payload_byte(cell_bits_t bits, int p);
    return bits[8*(HdrBytes+p)+:8];
  endfunction

  // ==========================================================================
  // Host traffic to the source BFMs
  // ==========================================================================

  typedef enum int {
    ErrNone,
    ErrKeepMid,
    ErrKeepHole,
    ErrKeepZero,
    ErrOversize
  } err_e;

  typedef struct {
    int unsigned id;
    int          bytes;
    err_e        err;
    int          err_beat;
    int          om;
    int          port;
    int          cls;
  } src_item_t;

  src_item_t src_q[NumCores][NumChans][$];
  int src_gap_pct;
  int sink_ready_pct[NumCores][NumChans];

  // Ingress ready watch, cycles a source saw tready low with tvalid high,
  // and the longest unbroken run of such cycles with the slot it ended in
  longint src_stall_cycles[NumCores][NumChans];
  int src_stall_run[NumCores][NumChans];
  int src_stall_longest[NumCores][NumChans];
  int src_stall_longest_slot[NumCores][NumChans];

  // ==========================================================================
  // APB command queues, one per core
  // ==========================================================================

  typedef struct {
    bit          write;
    logic [11:0] addr;
    logic [31:0] data;
  } apb_cmd_t;

  typedef struct {
    logic [31:0] rdata;
    logic        slverr;
    longint      cycle;
  } apb_res_t;

  apb_cmd_t apb_cmd_q[NumCores][$];
  apb_res_t apb_res_q[NumCores][$];

  // ==========================================================================
  // Fabric-element control
  // ==========================================================================

  typedef enum int {
    HitAny,
    HitSingle,
    HitMiddle,
    HitFirst
  } hit_sel_e;

  int fe_first_hop_slots;
  int fe_second_hop[NumLinks][NumCores];
  int fe_drop_from[NumLinks][NumCores];
  int fe_drop_to[NumLinks][NumCores];
  int fe_down_from[NumLinks][NumCores];
  int fe_down_to[NumLinks][NumCores];
  int fe_corrupt_data[NumLinks][NumCores];
  hit_sel_e fe_corrupt_sel[NumLinks][NumCores];
  int fe_corrupt_idle[NumLinks][NumCores];
  int fe_corrupt_cells[NumLinks][NumCores];
  int fe_truncate[NumLinks][NumCores];
  int fe_corrupt_ppm;

  // DATA cells of one flow dropped whole on any link, [source][destination]
  int fe_flow_drop[NumCores][NumCores];
  int fe_flow_drop_port[NumCores][NumCores];
  int fe_flow_drop_cls[NumCores][NumCores];

  // RX link state thresholds as configured in LINK_ERR
  int rx_down_crc[NumCores];
  int rx_up_good[NumCores];

  // Fabric tallies per output (link, receiving core), from that core's reset
  longint fe_data_out[NumLinks][NumCores];
  longint fe_data_fwd[NumLinks][NumCores];
  longint fe_idle_out[NumLinks][NumCores];
  longint fe_crc_bad[NumLinks][NumCores];
  longint fe_down_events[NumLinks][NumCores];
  longint fe_cells_hit[NumLinks][NumCores];
  longint fe_cells_maybe[NumLinks][NumCores];

  // RESTART cells that the receiver hears on the static path, per (source,
  // receiving core), and those that arrive as its link comes back up
  longint fe_restart_heard[NumCores][NumCores];
  longint fe_restart_maybe[NumCores][NumCores];

  // Sequence reports that reach the receiver on the pair's static path, per
  // (source, receiving core, VOQ entry {port, class})
  longint fe_report_fwd[NumCores][NumCores][32];

  // TX tallies per (core, link), from that core's reset
  longint tx_data_cnt[NumCores][NumLinks];
  longint tx_idle_cnt[NumCores][NumLinks];
  longint tx_sleep_cnt[NumCores][NumLinks];
  longint tx_asleep_slots[NumCores][NumLinks];
  bit [NumLinks-1:0] tx_asleep_now[NumCores];

  // Silent slots of a TX link between its sleep output falling and its next
  // cell, the WAKE_SLOTS in force with 3 taken as 2
  int tx_wake_slots = 2;
  bit [7:0] tx_enable_cfg[NumCores];

  // TX_ENABLE commits during a run, by the testbench slot of the commit
  typedef struct {
    int       slot;
    bit [7:0] mask;
  } tx_mask_at_t;

  tx_mask_at_t tx_enable_changes[NumCores][$];

  // Cells dropped at TX show as pair_seq holes, which the monitor then
  // accepts and counts per (source, destination)
  bit tx_gaps_ok;
  longint tx_gap_cells[NumCores][NumCores];

  // A link reads TX_ENABLE in phase 0 of the slot before its cell, so a
  // commit in slot c first acts on the cells of slot c + 2
  function automatic bit [7:0] tx_sending(int core, int slot);
    bit [7:0] mask;
    mask = tx_enable_cfg[core];
    foreach (tx_enable_changes[core][k])
    if (tx_enable_changes[core][k].slot + 2 <= slot) mask = tx_enable_changes[core][k].mask;
    return mask;
  endfunction

  function automatic void fabric_defaults();
    fe_first_hop_slots = 2;
    fe_corrupt_ppm     = 0;
    for (int r = 0; r < NumLinks; r++) begin
      for (int j = 0; j < NumCores; j++) begin
        fe_second_hop[r][j]    = 0;
        fe_drop_from[r][j]     = -1;
        fe_drop_to[r][j]       = -1;
        fe_down_from[r][j]     = -1;
        fe_down_to[r][j]       = -1;
        fe_corrupt_data[r][j]  = 0;
        fe_corrupt_sel[r][j]   = HitAny;
        fe_corrupt_idle[r][j]  = 0;
        fe_corrupt_cells[r][j] = 0;
        fe_truncate[r][j]      = 0;
      end
    end
    for (int i = 0; i < NumCores; i++) begin
      for (int j = 0; j < NumCores; j++) begin
        fe_flow_drop[i][j]      = 0;
        fe_flow_drop_port[i][j] = 0;
        fe_flow_drop_cls[i][j]  = 0;
      end
    end
  endfunction

  function automatic void fabric_tally_clear(int core);
    for (int r = 0; r < NumLinks; r++) begin
      fe_data_out[r][core]    = 0;
      fe_data_fwd[r][core]    = 0;
      fe_idle_out[r][core]    = 0;
      fe_crc_bad[r][core]     = 0;
      fe_down_events[r][core] = 0;
      fe_cells_hit[r][core]   = 0;
      fe_cells_maybe[r][core] = 0;
      tx_data_cnt[core][r]    = 0;
      tx_idle_cnt[core][r]    = 0;
      tx_sleep_cnt[core][r]   = 0;
      tx_asleep_slots[core][r] = 0;
    end
    for (int s = 0; s < NumCores; s++) begin
      fe_restart_heard[s][core] = 0;
      fe_restart_maybe[s][core] = 0;
      for (int e = 0; e < 32; e++) fe_report_fwd[s][core][e] = 0;
    end
    tx_enable_cfg[core] = 8'hFF;
    tx_enable_changes[core].delete();
    for (int d = 0; d < NumCores; d++) tx_gap_cells[core][d] = 0;
    rx_down_crc[core]   = 4;
    rx_up_good[core]    = 4;
  endfunction

  // Second-hop latencies in cycles: a base, then a spread of up to the skew
  function automatic void fabric_skew(int base_slots, int max_skew_slots);
    int span;
    span = max_skew_slots * CyclesPerSlot;
    for (int r = 0; r < NumLinks; r++)
    for (int j = 0; j < NumCores; j++)
    fe_second_hop[r][j] = base_slots * CyclesPerSlot + ((span > 0) ? $urandom_range(span, 0) : 0);
    // Pin both ends of the spread on two outputs
    if (span > 0) begin
      fe_second_hop[0][0]                   = base_slots * CyclesPerSlot;
      fe_second_hop[NumLinks-1][NumCores-1] = base_slots * CyclesPerSlot + span;
    end
  endfunction

endpackage
