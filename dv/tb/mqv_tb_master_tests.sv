// ============================================================================
// mqv_tb_master_tests.sv : host egress master order and handshake tests
// ============================================================================

// verilog_format: off
localparam int  MstOm           = 4;
localparam int  MstPort         = 2;
localparam int  MstReadAhead    = 5;
localparam int  MstJoinCycles   = 48;
localparam int  MstPrioSlots    = 3000;
localparam int  MstPrioPeriod   = 100;
localparam int  MstPrioReadyLow = 30;
localparam real MstPrioOffer    = 0.20;
localparam int  MstEdgeSlots    = 1500;
localparam real MstEdgeOffer    = 1.20;
localparam int  MstEdgeMode     = 64;
localparam int  MstEdgeMinHits  = 50;
localparam int  MstAllSlots     = 2000;
localparam int  MstAllFrom      = 800;
localparam real MstAllOffer     = 1.55;
localparam real MstAllNeed      = 1.55;
localparam int  MstAllJitter    = 8;
localparam int  MstShowLimit    = 5;
// verilog_format: on

// ============================================================================
// Reference of the port under test
// ============================================================================

typedef struct {
  int unsigned id;
  int          src;
  int          cls;
  int          bytes;
  longint      ready;
} mst_pkt_t;

// Packets of the port under test, once every cell up to their eop has
// reached the RX links of the OM. A source's cells are released in pair_seq
// order, so no packet can be complete before that cycle (ready).
mst_pkt_t                            mst_info          [int unsigned];
int unsigned                         mst_flow_q        [NumCores]     [NumCls] [$];
int unsigned                         mst_wait_q        [  NumCls]     [     $];

// RX arrivals of the OM, per source and pair_seq
bit                                  mst_rx_have       [NumCores]     [   512];
bit                                  mst_rx_eop        [NumCores]     [   512];
int                                  mst_rx_head       [NumCores];
longint                              mst_rx_cells;

// Port under test, per beat
bit                                  mst_on;
bit                                  mst_ref_on;
longint                              mst_cell_done     [longint];
longint                              mst_cells_sent;
int                                  mst_beat;
int                                  mst_pkt_beats;
int unsigned                         mst_pkt_id;
longint                              mst_pkt_cell0;
longint                              mst_first_valid;
bit                                  mst_prev_wait;
mqv_axis_req_t                       mst_prev_req;
bit                                  mst_prev_ready;
bit                                  mst_prev_last_hs;

// Tallies
longint                              mst_starts;
longint                              mst_contested;
longint                              mst_inversions;
longint                              mst_unready;
longint                              mst_misorder;
longint                              mst_axis_errors;
longint                              mst_fall_last;
longint                              mst_rise_last;
longint                              mst_fall_single;
longint                              mst_rise_single;
longint                              mst_valid_unready;
longint                              mst_back_to_back;
int                                  mst_shown;

mqv_axis_req_t                       mst_out_req;
mqv_axis_rsp_t                       mst_out_rsp;
logic          [NumLinks-1:0]        mst_rx_sof;
logic          [NumLinks-1:0]        mst_rx_valid;
logic          [NumLinks-1:0][511:0] mst_rx_data;

assign mst_out_req  = tb_mqv_chassis.out_req[MstOm][MstPort];
assign mst_out_rsp  = tb_mqv_chassis.out_rsp[MstOm][MstPort];
assign mst_rx_sof   = tb_mqv_chassis.rx_sof[MstOm];
assign mst_rx_valid = tb_mqv_chassis.rx_valid[MstOm];
assign mst_rx_data  = tb_mqv_chassis.rx_data[MstOm];

function automatic void mst_fail(string what);
  if (mst_shown < MstShowLimit) fail(what);
  else n_fail++;
  mst_shown++;
endfunction

function automatic void mst_reset();
  mst_info.delete();
  mst_cell_done.delete();
  for (int s = 0; s < NumCores; s++) begin
    for (int c = 0; c < NumCls; c++) mst_flow_q[s][c].delete();
    for (int q = 0; q < 512; q++) begin
      mst_rx_have[s][q] = 0;
      mst_rx_eop[s][q]  = 0;
    end
    mst_rx_head[s] = 0;
  end
  for (int c = 0; c < NumCls; c++) mst_wait_q[c].delete();
  mst_rx_cells      = 0;
  mst_cells_sent    = 0;
  mst_beat          = 0;
  mst_pkt_beats     = 0;
  mst_pkt_id        = 0;
  mst_pkt_cell0     = 0;
  mst_first_valid   = -1;
  mst_prev_wait     = 0;
  mst_prev_req      = '0;
  mst_prev_ready    = 0;
  mst_prev_last_hs  = 0;
  mst_starts        = 0;
  mst_contested     = 0;
  mst_inversions    = 0;
  mst_unready       = 0;
  mst_misorder      = 0;
  mst_axis_errors   = 0;
  mst_fall_last     = 0;
  mst_rise_last     = 0;
  mst_fall_single   = 0;
  mst_rise_single   = 0;
  mst_valid_unready = 0;
  mst_back_to_back  = 0;
  mst_shown         = 0;
endfunction

initial begin
  mst_on     = 0;
  mst_ref_on = 0;
  mst_reset();
end

// ============================================================================
// RX side: packets become ready in pair_seq order of their source
// ============================================================================

function automatic void mst_ready(int src, int seq, longint now);
  int unsigned id;
  mst_pkt_t    pkt;
  id = pair_id[src][MstOm][seq];
  if (id == 0 || !pkts.exists(id)) begin
    mst_fail(
        $sformatf(
        "core %0d RX: eop cell of source %0d pair_seq %0d names no known packet", MstOm, src, seq));
    return;
  end
  if (pkts[id].port != MstPort) return;
  pkt.id    = id;
  pkt.src   = src;
  pkt.cls   = pkts[id].cls;
  pkt.bytes = pkts[id].bytes;
  pkt.ready = now;
  mst_info[id] = pkt;
  mst_flow_q[src][pkt.cls].push_back(id);
  mst_wait_q[pkt.cls].push_back(id);
endfunction

always @(posedge clk_i) begin
  if (mst_on) begin
    for (int l = 0; l < NumLinks; l++) begin
      if (mst_rx_valid[l] && mst_rx_sof[l]) begin
        cell_bits_t bits;
        mqv_hdr_t   hdr;
        bits = '0;
        bits[511:0] = mst_rx_data[l];
        hdr = cell_hdr(bits);
        if (int'(hdr.ctype) == 1 && int'(hdr.dst) == MstOm) begin
          mst_rx_cells++;
          if (mst_ref_on) begin
            mst_rx_have[hdr.src][hdr.pair_seq] = 1;
            mst_rx_eop[hdr.src][hdr.pair_seq]  = hdr.eop;
          end
        end
      end
    end

    // The last beat of a cell comes three cycles after its sof
    if (mst_ref_on) begin
      for (int s = 0; s < NumCores; s++) begin
        while (mst_rx_have[s][mst_rx_head[s]]) begin
          mst_rx_have[s][mst_rx_head[s]] = 0;
          if (mst_rx_eop[s][mst_rx_head[s]]) mst_ready(s, mst_rx_head[s], cycle_i + 3);
          mst_rx_head[s] = (mst_rx_head[s] + 1) % 512;
        end
      end
    end
  end
end

// ============================================================================
// Host side: handshake rules, order and strict priority
// ============================================================================

// Cycle of the last handshake that carried a byte of each cell
function automatic void mst_cells_done(int beat, longint now);
  int bytes;
  int cells;
  if (!mst_info.exists(mst_pkt_id)) return;
  bytes = mst_info[mst_pkt_id].bytes;
  cells = cells_of(bytes);
  for (int k = 0; k < cells; k++) begin
    int last_byte;
    last_byte = (k * PayloadBytes + PayloadBytes - 1 < bytes) ? k * PayloadBytes + PayloadBytes - 1 :
        bytes - 1;
    if (last_byte / BeatBytes == beat) mst_cell_done[mst_pkt_cell0+k] = now;
  end
endfunction

// A packet of a lower class that was surely complete when the master could
// first have chosen this one must have gone first. The choice follows the
// read of the previous packet's last cell, which the master makes at most
// three cells ahead of the beats it sends. One more cell is allowed for the
// output stage and another for a beat that spans two cells.
function automatic void mst_start(mqv_axis_req_t req, longint now);
  int unsigned id;
  int          src;
  int          cls;
  longint      earliest;
  longint      bound_cell;
  src = int'(req.tid);
  cls = int'(req.tuser);
  mst_starts++;
  if (mst_flow_q[src][cls].size() == 0) begin
    mst_unready++;
    mst_fail($sformatf(
             "core %0d port %0d cycle %0d: packet of flow %0d.%0d.%0d (tag %08h) started before its last cell could have arrived",
             MstOm,
             MstPort,
             now,
             src,
             MstPort,
             cls,
             req.tdata[31:0]
             ));
    mst_pkt_id = 0;
    return;
  end
  id = mst_flow_q[src][cls][0];
  if (mst_info[id].bytes >= 4 && req.tdata[31:0] != 32'(id)) begin
    int found;
    found = -1;
    for (int k = 0; k < mst_flow_q[src][cls].size(); k++)
    if (mst_flow_q[src][cls][k] == req.tdata[31:0]) found = k;
    mst_misorder++;
    if (found > 0) begin
      mst_fail($sformatf(
               "core %0d port %0d cycle %0d: packet %0d of flow %0d.%0d.%0d started ahead of packet %0d, %0d earlier in the flow",
               MstOm,
               MstPort,
               now,
               req.tdata[31:0],
               src,
               MstPort,
               cls,
               id,
               found
               ));
      id = req.tdata[31:0];
      mst_flow_q[src][cls].delete(found);
    end else begin
      mst_fail($sformatf(
               "core %0d port %0d cycle %0d: packet with tag %08h of flow %0d.%0d.%0d is not a complete packet of the flow",
               MstOm,
               MstPort,
               now,
               req.tdata[31:0],
               src,
               MstPort,
               cls
               ));
      mst_pkt_id = 0;
      return;
    end
  end else begin
    void'(mst_flow_q[src][cls].pop_front());
  end
  mst_pkt_id    = id;
  mst_pkt_cell0 = mst_cells_sent;
  mst_cells_sent += cells_of(mst_info[id].bytes);
  mst_pkt_beats = beats_of(mst_info[id].bytes);

  // Earliest cycle of the choice
  earliest = mst_info[id].ready;
  bound_cell = mst_pkt_cell0 - 1 - MstReadAhead;
  if (bound_cell >= 0 && mst_cell_done.exists(
          bound_cell
      ) && mst_cell_done[bound_cell] + 1 > earliest)
    earliest = mst_cell_done[bound_cell] + 1;
  if (earliest > mst_first_valid) earliest = mst_first_valid;

  // Packets of other classes waiting, surely complete by then
  for (int c = 0; c < NumCls; c++) begin
    if (c == cls || mst_wait_q[c].size() == 0) continue;
    if (mst_info[mst_wait_q[c][0]].ready + MstJoinCycles > earliest) continue;
    if (c > cls) begin
      mst_contested++;
      continue;
    end
    mst_inversions++;
    mst_fail($sformatf(
             "core %0d port %0d cycle %0d: packet %0d of class %0d started though packet %0d of class %0d was complete by cycle %0d, and the choice came no earlier than cycle %0d",
             MstOm,
             MstPort,
             now,
             id,
             cls,
             mst_wait_q[c][0],
             c,
             mst_info[mst_wait_q[c][0]].ready + MstJoinCycles,
             earliest
             ));
  end
  for (int k = 0; k < mst_wait_q[cls].size(); k++) begin
    if (mst_wait_q[cls][k] == id) begin
      mst_wait_q[cls].delete(k);
      break;
    end
  end
endfunction

function automatic void mst_axis_fail(string what, longint now);
  mst_axis_errors++;
  mst_fail($sformatf("core %0d port %0d cycle %0d: %s", MstOm, MstPort, now, what));
endfunction

always @(posedge clk_i) begin
  if (mst_on && core_rst_no[MstOm]) begin
    mqv_axis_req_t req;
    bit            ready;
    req   = mst_out_req;
    ready = mst_out_rsp.tready;

    // A refused beat stays on the bus unchanged
    if (mst_prev_wait) begin
      if (!req.tvalid) mst_axis_fail("tvalid fell before the beat was taken", cycle_i);
      else begin
        if (req.tdata != mst_prev_req.tdata)
          mst_axis_fail("tdata changed while tready was low", cycle_i);
        if (req.tkeep != mst_prev_req.tkeep)
          mst_axis_fail("tkeep changed while tready was low", cycle_i);
        if (req.tlast != mst_prev_req.tlast)
          mst_axis_fail("tlast changed while tready was low", cycle_i);
        if (req.tid != mst_prev_req.tid || req.tdest != mst_prev_req.tdest ||
            req.tuser != mst_prev_req.tuser)
          mst_axis_fail("tid, tdest or tuser changed while tready was low", cycle_i);
      end
    end

    // Edges of tready on last beats
    if (req.tvalid) begin
      if (mst_beat == 0 && mst_first_valid < 0) mst_first_valid = cycle_i;
      if (!ready) mst_valid_unready++;
      if (req.tlast && mst_prev_ready && !ready) begin
        mst_fall_last++;
        if (mst_beat == 0) mst_fall_single++;
      end
      if (req.tlast && !mst_prev_ready && ready) begin
        mst_rise_last++;
        if (mst_beat == 0) mst_rise_single++;
      end
      if (mst_beat == 0 && mst_prev_last_hs) mst_back_to_back++;
    end

    // Handshake
    mst_prev_last_hs = 0;
    if (req.tvalid && ready) begin
      if (mst_beat == 0 && mst_ref_on) mst_start(req, cycle_i);
      if (int'(req.tdest) != MstOm * NumChans + MstPort)
        mst_axis_fail($sformatf("tdest %0d", req.tdest), cycle_i);
      if (mst_ref_on && mst_pkt_id != 0) begin
        mst_cells_done(mst_beat, cycle_i);
        if (req.tlast != (mst_beat == mst_pkt_beats - 1))
          mst_axis_fail($sformatf(
                        "tlast %0d on beat %0d of packet %0d of %0d bytes",
                        req.tlast,
                        mst_beat,
                        mst_pkt_id,
                        mst_info[mst_pkt_id].bytes
                        ), cycle_i);
        if (req.tlast && req.tkeep != keep_of(mst_info[mst_pkt_id].bytes - BeatBytes * mst_beat))
          mst_axis_fail($sformatf(
                        "tkeep %016h on the last beat of packet %0d of %0d bytes",
                        req.tkeep,
                        mst_pkt_id,
                        mst_info[mst_pkt_id].bytes
                        ), cycle_i);
      end
      if (!req.tlast && req.tkeep != '1)
        mst_axis_fail($sformatf("tkeep %016h on a beat before the last", req.tkeep), cycle_i);
      if (req.tlast) begin
        mst_beat         = 0;
        mst_first_valid  = -1;
        mst_prev_last_hs = 1;
      end else mst_beat++;
    end

    mst_prev_wait  = req.tvalid && !ready;
    mst_prev_req   = req;
    mst_prev_ready = ready;
  end
end

// ============================================================================
// Helpers
// ============================================================================

task automatic mst_start_monitor(bit reference);
  mst_reset();
  mst_ref_on = reference;
  mst_on     = 1;
endtask

// Every packet that became ready has left, and the tallies of the run
task automatic mst_finish_monitor();
  longint left;
  mst_on = 0;
  left   = 0;
  for (int c = 0; c < NumCls; c++) left += mst_wait_q[c].size();
  $display(
      "  measured: core %0d port %0d: %0d packets started, %0d choices with a higher class waiting complete, %0d strict-priority inversions, %0d out of flow order, %0d not complete",
      MstOm, MstPort, mst_starts, mst_contested, mst_inversions, mst_misorder, mst_unready);
  $display(
      "  measured: tready fell on %0d last beats (%0d single-beat packets), rose on %0d (%0d), %0d cycles with a beat refused, %0d packets right after a last beat, %0d handshake errors",
      mst_fall_last, mst_fall_single, mst_rise_last, mst_rise_single, mst_valid_unready,
      mst_back_to_back, mst_axis_errors);
  if (mst_ref_on) begin
    check_eq(left, 0, $sformatf("core %0d port %0d: complete packets never sent", MstOm, MstPort));
    check_eq(mst_inversions, 0, $sformatf(
             "core %0d port %0d: packets started ahead of a complete packet of a lower class number",
             MstOm,
             MstPort
             ));
    check_eq(mst_misorder, 0, $sformatf(
             "core %0d port %0d: packets out of flow order", MstOm, MstPort));
    check_eq(mst_unready, 0, $sformatf(
             "core %0d port %0d: packets started before complete", MstOm, MstPort));
  end
  check_eq(mst_axis_errors, 0, $sformatf(
           "core %0d port %0d: AXI4-Stream handshake errors", MstOm, MstPort));
endtask

// Lengths with many single-beat packets
function automatic int mst_length();
  int pick;
  pick = $urandom_range(99, 0);
  if (pick < 60) return $urandom_range(BeatBytes, 1);
  if (pick < 85) return $urandom_range(1500, BeatBytes + 1);
  return $urandom_range(MaxPktBytes, 1501);
endfunction

function automatic int mst_source();
  return (MstOm + 1 + $urandom_range(NumCores - 2, 0)) % NumCores;
endfunction

// ============================================================================
// Strict priority under random backpressure
// ============================================================================

// The seven other cores offer packets of every class and of 1 to 9,600
// bytes, most of one beat, for port 2 of OM 4, about 0.2 a slot. The port's
// tready is drawn each cycle at a percentage redrawn every 100 slots from
// 30 to 100, so complete packets of several classes wait at the master.
task automatic test_egr_prio_mix();
  real budget;
  set_sinks(100, 100);
  commit_all();
  first_slot = slot_i;
  mst_start_monitor(1);
  budget = 0.0;
  for (int n = 0; n < MstPrioSlots; n++) begin
    next_slot();
    if (n % MstPrioPeriod == 0)
      sink_ready_pct[MstOm][MstPort] = $urandom_range(100, MstPrioReadyLow);
    budget += MstPrioOffer;
    while (budget >= 1.0) begin
      budget -= 1.0;
      void'(sb_offer(
          mst_source(),
          $urandom_range(
              NumChans - 1, 0
          ),
          MstOm,
          MstPort,
          $urandom_range(
              NumCls - 1, 0
          ),
          mst_length()
      ));
    end
  end
  sink_ready_pct[MstOm][MstPort] = 100;
  drain(20_000, 2_000);
  mst_finish_monitor();
  crd_expect_built();
  finish_checks(0);
endtask

// ============================================================================
// tready edges on last beats
// ============================================================================

// tready of the port under test for the next cycle, set between edges from
// the beat on the bus. Modes change every 64 cycles: random at 50%, toggling
// every cycle, and one that raises tready under a refused last beat and
// drops it under the beat after a last beat or before one.
task automatic mst_drive_ready(int cycles);
  int mode;
  bit ready;
  bit next_last;
  mode = 0;
  for (int n = 0; n < cycles; n++) begin
    @(negedge clk_i);
    if (n % MstEdgeMode == 0) mode = $urandom_range(2, 0);
    ready = mst_out_rsp.tready;
    next_last = mst_out_req.tvalid && ready && !mst_out_req.tlast && mst_pkt_id != 0 &&
        mst_beat == mst_pkt_beats - 2;
    case (mode)
      0: sink_ready_pct[MstOm][MstPort] = $urandom_range(1, 0) ? 100 : 0;
      1: sink_ready_pct[MstOm][MstPort] = ready ? 0 : 100;
      default: begin
        if (mst_out_req.tvalid && mst_out_req.tlast && !ready) sink_ready_pct[MstOm][MstPort] = 100;
        else if (mst_out_req.tvalid && ready && (mst_out_req.tlast || next_last))
          sink_ready_pct[MstOm][MstPort] = $urandom_range(3, 0) != 0 ? 0 : 100;
        else sink_ready_pct[MstOm][MstPort] = $urandom_range(3, 0) != 0 ? 100 : 0;
      end
    endcase
  end
endtask

// Packets of one to three beats, with a few longer ones, from the seven
// other cores for port 2 of OM 4 at 1.2 a slot while tready is driven as
// above. The master's handshake is checked beat by beat.
task automatic test_egr_tready_edge();
  real budget;
  set_sinks(100, 100);
  commit_all();
  first_slot = slot_i;
  mst_start_monitor(1);
  budget = 0.0;
  fork
    mst_drive_ready((MstEdgeSlots + 400) * CyclesPerSlot);
    for (int n = 0; n < MstEdgeSlots; n++) begin
      int pick;
      int bytes;
      next_slot();
      budget += MstEdgeOffer;
      while (budget >= 1.0) begin
        budget -= 1.0;
        pick = $urandom_range(99, 0);
        bytes = pick < 50 ? $urandom_range(BeatBytes, 1) : pick < 90 ?
            $urandom_range(3 * BeatBytes, BeatBytes + 1) : $urandom_range(2000, 3 * BeatBytes + 1);
        void'(sb_offer(
            mst_source(),
            $urandom_range(
                NumChans - 1, 0
            ),
            MstOm,
            MstPort,
            $urandom_range(
                NumCls - 1, 0
            ),
            bytes
        ));
      end
    end
  join
  sink_ready_pct[MstOm][MstPort] = 100;
  drain(20_000, 2_000);
  mst_finish_monitor();
  check(
      mst_fall_last >= MstEdgeMinHits && mst_rise_last >= MstEdgeMinHits &&
        mst_fall_single >= MstEdgeMinHits && mst_rise_single >= MstEdgeMinHits,
      $sformatf(
      "core %0d port %0d: tready edges on last beats %0d, %0d, on single beats %0d, %0d, need %0d each",
      MstOm,
      MstPort,
      mst_fall_last,
      mst_rise_last,
      mst_fall_single,
      mst_rise_single,
      MstEdgeMinHits
      ));
  crd_expect_built();
  finish_checks(0);
endtask

// ============================================================================
// 64-byte packets on every port of one OM
// ============================================================================

// The seven other cores offer 64-byte packets for each of the eight ports
// of OM 4, 1.55 a slot per port (148.8 Mpps, 100 GbE with preamble and gap),
// for 2,000 slots, every port always ready. Each port must deliver 1.55 a
// slot over slots 800 to 2,000. A port that keeps up can trail the offer by
// the few packets that latency jitter moves across the ends of the window,
// so eight packets are allowed.
task automatic test_egr_short_all();
  real    budget     [NumChans];
  longint first      [NumChans];
  longint cells_from;
  real    rate;
  real    need;
  set_sinks(100, 100);
  commit_all();
  first_slot = slot_i;
  mst_start_monitor(0);
  for (int p = 0; p < ports_n; p++) begin
    budget[p] = 0.0;
    first[p]  = 0;
  end
  cells_from = 0;
  for (int n = 0; n < MstAllSlots; n++) begin
    next_slot();
    if (n == MstAllFrom) begin
      for (int p = 0; p < ports_n; p++) first[p] = deliv_cnt[MstOm][p];
      cells_from = mst_rx_cells;
    end
    for (int p = 0; p < ports_n; p++) begin
      budget[p] += MstAllOffer;
      while (budget[p] >= 1.0) begin
        budget[p] -= 1.0;
        void'(sb_offer(
            mst_source(),
            $urandom_range(
                NumChans - 1, 0
            ),
            MstOm,
            p,
            $urandom_range(
                NumCls - 1, 0
            ),
            EgrShortBytes
        ));
      end
    end
  end
  $display(
      "  measured: core %0d received %0.3f DATA cells a slot over slots %0d to %0d, %0.2f offered",
      MstOm, real'(mst_rx_cells - cells_from) / real'(MstAllSlots - MstAllFrom), MstAllFrom,
      MstAllSlots, MstAllOffer * NumChans);
  need = MstAllNeed - real'(MstAllJitter) / real'(MstAllSlots - MstAllFrom);
  for (int p = 0; p < ports_n; p++) begin
    rate = real'(deliv_cnt[MstOm][p] - first[p]) / real'(MstAllSlots - MstAllFrom);
    $display(
        "  measured: core %0d port %0d delivered %0.3f packets of %0d bytes a slot (%0.1f Mpps)",
        MstOm, p, rate, EgrShortBytes, rate * 96.0);
    check(rate >= need, $sformatf(
          "core %0d port %0d: %0.3f packets of %0d bytes a slot with all eight ports offered %0.2f, need %0.2f (148.8 Mpps)",
          MstOm,
          p,
          rate,
          EgrShortBytes,
          MstAllOffer,
          MstAllNeed
          ));
  end
  mst_on = 0;
  drain(20_000, 2_000);
  check_eq(sb_outstanding(), 0, $sformatf("core %0d: packets offered and not delivered", MstOm));
  crd_expect_built();
  finish_checks(0);
endtask

// ============================================================================
// Selection
// ============================================================================

task automatic mst_select(string name);
  case (name)
    "egr_prio_mix":    test_egr_prio_mix();
    "egr_tready_edge": test_egr_tready_edge();
    "egr_short_all":   test_egr_short_all();
    default:           fail($sformatf("no test named %s", name));
  endcase
endtask
