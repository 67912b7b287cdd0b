// ============================================================================
// mqv_tb_scoreboard.sv : packet-for-packet scoreboard and delay reference
// ============================================================================

package mqv_tb_sb_pkg;

  import mqv_pkg::*;
  import mqv_tb_pkg::*;
  import mqv_tb_crd_pkg::*;
  import mqv_model_pkg::pkt_t;
  import mqv_model_pkg::dep_t;
  import mqv_dis_model_pkg::mqv_dis_model;
  import mqv_tb_dis_pkg::dis_model_setup;
  import mqv_tb_dis_pkg::dis_model_slot;
  import mqv_tb_dis_pkg::dis_model_done;
  import mqv_tb_dis_pkg::dis_model_links;
  import mqv_tb_dis_pkg::dis_model_budget;

  // ==========================================================================
  // Packet records
  // ==========================================================================

  // Rules kept by the scoreboard:
  // - a packet is identified by the id in its first four bytes, or for a
  //   packet of one to three bytes by its bytes among the oldest of its flow;
  // - a delivery must be of a known, not yet delivered packet, with every byte,
  //   tid, tdest and tuser right, and later in its (channel, VOQ) stream than
  //   every delivery before it;
  // - a packet that was being sent, or was inside the chassis, when its source
  //   or destination core was reset is excluded: it may be delivered once,
  //   intact, or not at all. After a reset of one core alone, every later
  //   packet from or to that core is excluded too, because pair_seq restarts
  //   only at one end until RESTART is built.

  typedef enum int {
    PktQueued,
    PktSending,
    PktArrived,
    PktAborted
  } pkt_state_e;

  typedef struct {
    int unsigned id;
    int          src;
    int          chan;
    int          om;
    int          port;
    int          cls;
    int          bytes;
    err_e        err;
    int          seq;
    int          arrival_slot;
    pkt_state_e  state;
    int          cells;
    int          cells_tx;
    int          cells_hit;
    int          cells_maybe;
    bit          excluded;
  } pkt_rec_t;

  typedef struct {
    int          slot;
    int unsigned id;
    int          index;
    int          voq;
    int          arrival;
  } obs_cell_t;

  typedef struct {
    pkt_t        pkt;
    int unsigned id;
  } arrival_t;

  pkt_rec_t pkts[int unsigned];
  int unsigned next_id;

  // Streams, index [src][chan][voq]
  int stream_next[NumCores][NumChans][NumVoqs];
  int tx_last_seq[NumCores][NumChans][NumVoqs];
  int rx_last_seq[NumCores][NumChans][NumVoqs];

  // Packets of one to three bytes, per (src, voq), oldest first
  int unsigned tiny_tx[int][$];
  int unsigned tiny_rx[int][$];

  // Open packet per (core, voq) on the TX side
  int unsigned tx_open_id[NumCores][NumVoqs];
  int tx_open_next[NumCores][NumVoqs];

  // Cells found missing at TX while tx_gaps_ok is set
  longint tx_drop_found;

  // Cell sent per (src, dst, pair_seq)
  int unsigned pair_id[NumCores][NumCores][512];
  int pair_cell[NumCores][NumCores][512];
  longint pair_hits[NumCores][NumCores];

  // Per-core tallies, cleared by that core's reset
  longint ing_good[NumCores][NumChans];
  longint ing_keep_err[NumCores][NumChans];
  longint ing_over_err[NumCores][NumChans];
  longint deliv_cnt[NumCores][NumChans];
  longint deliv_bytes[NumCores][NumChans];

  // Good packets accepted at ingress, bytes per destination port and cells
  // per source VOQ, for the rate and depth figures of the credit tests
  longint dest_bytes[NumCores][NumChans];
  longint voq_in_cells[NumCores][NumVoqs];

  bit core_reset_seen[NumCores];

  // Run tallies
  longint n_offered;
  longint n_arrived;
  longint n_delivered;
  longint n_excluded_delivered;
  longint n_dup;
  longint n_order;
  longint n_corrupt;

  // Delay reference
  bit model_valid;
  arrival_t arrival_list[$];
  bit admitted[int unsigned];
  int arr_slot_of[int unsigned];
  int voq_of[int unsigned];
  obs_cell_t obs_q[NumCores][NumLinks][$];

  // Measurement window, packets by arrival slot
  int win_first;
  int win_end;
  longint win_offered_bytes;
  longint win_delivered_bytes;

  // Results of the last model comparison
  longint cmp_strict;
  longint cmp_tie;
  longint cmp_mismatch;
  longint cmp_obs;
  longint cmp_pred;
  real cmp_obs_mean;
  real cmp_model_mean;

  // Mean of the model that does not follow the read budget
  real cmp_free_mean;

  // Results of the last final accounting, per (core, port) of destination
  longint acc_no_tx[NumCores][NumChans];
  longint acc_full_hit[NumCores][NumChans];
  longint acc_partial[NumCores][NumChans];
  longint acc_collateral[NumCores][NumChans];
  longint acc_excluded;

  // ==========================================================================
  // Set-up
  // ==========================================================================

  function automatic int voq_flat(int om, int port, int cls);
    return om * 32 + port * 4 + cls;
  endfunction

  function automatic void sb_clear_core(int core);
    for (int c = 0; c < NumChans; c++) begin
      ing_good[core][c]     = 0;
      ing_keep_err[core][c] = 0;
      ing_over_err[core][c] = 0;
      deliv_cnt[core][c]    = 0;
      deliv_bytes[core][c]  = 0;
      dest_bytes[core][c]   = 0;
    end
    for (int v = 0; v < NumVoqs; v++) begin
      voq_in_cells[core][v] = 0;
      tx_open_id[core][v]   = 0;
      tx_open_next[core][v] = 0;
    end
  endfunction

  function automatic void sb_init();
    pkts.delete();
    tiny_tx.delete();
    tiny_rx.delete();
    arrival_list.delete();
    admitted.delete();
    arr_slot_of.delete();
    voq_of.delete();
    next_id              = 1;
    n_offered            = 0;
    n_arrived            = 0;
    n_delivered          = 0;
    n_excluded_delivered = 0;
    n_dup                = 0;
    tx_drop_found        = 0;
    n_order              = 0;
    n_corrupt            = 0;
    model_valid          = 1;
    win_first            = 0;
    win_end              = 32'h7fff_ffff;
    win_offered_bytes    = 0;
    win_delivered_bytes  = 0;
    acc_excluded         = 0;
    crd_init();
    for (int s = 0; s < NumCores; s++) begin
      core_reset_seen[s] = 0;
      sb_clear_core(s);
      for (int c = 0; c < NumChans; c++)
      for (int v = 0; v < NumVoqs; v++) begin
        stream_next[s][c][v] = 0;
        tx_last_seq[s][c][v] = -1;
        rx_last_seq[s][c][v] = -1;
      end
      for (int d = 0; d < NumCores; d++) begin
        pair_hits[s][d] = 0;
        for (int q = 0; q < 512; q++) pair_id[s][d][q] = 0;
      end
      for (int l = 0; l < NumLinks; l++) obs_q[s][l].delete();
    end
  endfunction

  // ==========================================================================
  // Host ingress
  // ==========================================================================

  function automatic int unsigned sb_offer(int src, int chan, int om, int port, int cls, int bytes,
                                           err_e err = ErrNone, int err_beat = 0);
    pkt_rec_t  rec;
    src_item_t item;
    int        voq;
    voq              = voq_flat(om, port, cls);
    rec.id           = next_id++;
    rec.src          = src;
    rec.chan         = chan;
    rec.om           = om;
    rec.port         = port;
    rec.cls          = cls;
    rec.bytes        = bytes;
    rec.err          = err;
    rec.seq          = stream_next[src][chan][voq]++;
    rec.arrival_slot = -1;
    rec.state        = PktQueued;
    rec.cells        = cells_of(bytes);
    rec.cells_tx     = 0;
    rec.cells_hit    = 0;
    rec.cells_maybe  = 0;
    rec.excluded     = core_reset_seen[src] || core_reset_seen[om];
    pkts[rec.id]     = rec;
    item.id          = rec.id;
    item.bytes       = bytes;
    item.err         = err;
    item.err_beat    = err_beat;
    item.om          = om;
    item.port        = port;
    item.cls         = cls;
    src_q[src][chan].push_back(item);
    n_offered++;
    return rec.id;
  endfunction

  function automatic void sb_first_beat(int unsigned id);
    if (pkts.exists(id)) pkts[id].state = PktSending;
  endfunction

  function automatic void sb_arrival(int unsigned id, int slot);
    arrival_t entry;
    int       key;
    if (!pkts.exists(id)) begin
      fail($sformatf("ingress: packet %0d ended but is not known", id));
      return;
    end
    pkts[id].state        = PktArrived;
    pkts[id].arrival_slot = slot;
    n_arrived++;
    if (pkts[id].err == ErrNone) ing_good[pkts[id].src][pkts[id].chan] += 1;
    else if (pkts[id].err == ErrOversize) ing_over_err[pkts[id].src][pkts[id].chan] += 1;
    else ing_keep_err[pkts[id].src][pkts[id].chan] += 1;
    if (pkts[id].err != ErrNone) return;
    dest_bytes[pkts[id].om][pkts[id].port] += pkts[id].bytes;
    voq_in_cells[pkts[id].src][voq_flat(pkts[id].om, pkts[id].port, pkts[id].cls)] +=
        pkts[id].cells;
    if (pkts[id].bytes < 4) begin
      key = pkts[id].src * NumVoqs + voq_flat(pkts[id].om, pkts[id].port, pkts[id].cls);
      tiny_tx[key].push_back(id);
      tiny_rx[key].push_back(id);
    end
    entry.id               = id;
    entry.pkt.id           = longint'(id);
    entry.pkt.src          = pkts[id].src;
    entry.pkt.chan         = pkts[id].chan;
    entry.pkt.om           = pkts[id].om;
    entry.pkt.port         = pkts[id].port;
    entry.pkt.cls          = pkts[id].cls;
    entry.pkt.bytes        = pkts[id].bytes;
    entry.pkt.arrival_slot = slot;
    arrival_list.push_back(entry);
    if (slot >= win_first && slot < win_end) win_offered_bytes += pkts[id].bytes;
  endfunction

  // A reset cut the packet after some of its beats were accepted
  function automatic void sb_abort(int unsigned id);
    if (!pkts.exists(id)) return;
    pkts[id].state    = PktAborted;
    pkts[id].excluded = 1;
  endfunction

  // ==========================================================================
  // Resets
  // ==========================================================================

  function automatic void drop_tiny(ref int unsigned q[int][$], input int core, input bit whole);
    foreach (q[key]) begin
      if (whole || key / NumVoqs == core || (key % NumVoqs) / 32 == core) q[key].delete();
    end
  endfunction

  // Reset of one core alone
  function automatic void sb_core_reset(int core);
    foreach (pkts[id]) begin
      if ((pkts[id].src == core || pkts[id].om == core) && pkts[id].state != PktQueued)
        pkts[id].excluded = 1;
    end
    core_reset_seen[core] = 1;
    model_valid           = 0;
    crd_core_reset(core);
    drop_tiny(tiny_tx, core, 0);
    drop_tiny(tiny_rx, core, 0);
    sb_clear_core(core);
  endfunction

  // Reset of the whole chassis, fabric elements included
  function automatic void sb_chassis_reset();
    foreach (pkts[id]) if (pkts[id].state != PktQueued) pkts[id].excluded = 1;
    model_valid = 0;
    crd_chassis_reset();
    drop_tiny(tiny_tx, 0, 1);
    drop_tiny(tiny_rx, 0, 1);
    for (int c = 0; c < NumCores; c++) sb_clear_core(c);
  endfunction

  // ==========================================================================
  // TX links
  // ==========================================================================

  function automatic int unsigned tiny_match(ref int unsigned q[int][$], input int key,
                                             input int len, input logic [31:0] first_bytes);
    int unsigned id;
    if (!q.exists(key)) return 0;
    for (int i = 0; i < q[key].size(); i++) begin
      id = q[key][i];
      if (pkts.exists(id) && pkts[id].bytes == len) begin
        bit same;
        same = 1;
        for (int b = 0; b < len; b++) if (pkt_byte(id, b) != first_bytes[8*b+:8]) same = 0;
        if (same) begin
          q[key].delete(i);
          return id;
        end
      end
    end
    return 0;
  endfunction

  function automatic string tx_where(int core, int link, int slot, int voq);
    return $sformatf("TX core %0d link %0d slot %0d voq %0d", core, link, slot, voq);
  endfunction

  // One DATA cell leaving core on link in slot; the monitor checks its header
  function automatic void sb_tx_cell(int core, int link, int slot, cell_bits_t bits);
    mqv_hdr_t           hdr;
    int                 voq;
    int unsigned        id;
    int                 index;
    int                 len;
    int                 expected_len;
    logic        [31:0] first_bytes;
    obs_cell_t          obs;
    string              where;

    // The place is formatted only for a failure, because this runs for every cell
    hdr = cell_hdr(bits);
    voq = voq_flat(int'(hdr.dst), int'(hdr.port), int'(hdr.cls));
    len = int'(hdr.len);
    for (int b = 0; b < 4; b++) first_bytes[8*b+:8] = cell_payload_byte(bits, b);

    // Identify. With holes allowed every cell of four or more bytes is named
    // by its tag, and the cells it skips are taken as dropped at TX.
    if (tx_gaps_ok && len >= TagBytes) begin
      id    = first_bytes;
      index = int'(cell_payload_byte(bits, TagBytes - 1));
      sb_tx_skip(core, voq, id, index);
    end else if (hdr.sop) begin
      if (tx_open_id[core][voq] != 0) begin
        where = tx_where(core, link, slot, voq);
        fail($sformatf(
             "%s: sop while packet %0d is open at cell %0d",
             where,
             tx_open_id[core][voq],
             tx_open_next[core][voq]
             ));
        tx_open_id[core][voq] = 0;
      end
      if (len >= 4) id = first_bytes;
      else id = tiny_match(tiny_tx, core * NumVoqs + voq, len, first_bytes);
      index = 0;
    end else begin
      id    = tx_open_id[core][voq];
      index = tx_open_next[core][voq];
    end
    if (id == 0 || !pkts.exists(id)) begin
      where = tx_where(core, link, slot, voq);
      fail($sformatf(
           "%s: cell of unknown packet (id %0d, sop %0d, len %0d)", where, id, hdr.sop, len));
      return;
    end

    // Owner, position and bytes
    if (pkts[id].src != core || voq_flat(
            pkts[id].om, pkts[id].port, pkts[id].cls
        ) != voq || pkts[id].err != ErrNone || pkts[id].state != PktArrived) begin
      where = tx_where(core, link, slot, voq);
      fail($sformatf(
           "%s: packet %0d does not belong here (src %0d voq %0d state %0d)",
           where,
           id,
           pkts[id].src,
           voq_flat(
               pkts[id].om, pkts[id].port, pkts[id].cls
           ),
           pkts[id].state
           ));
      return;
    end
    if (index != pkts[id].cells_tx) begin
      where = tx_where(core, link, slot, voq);
      fail($sformatf(
           "%s: packet %0d cell %0d sent after %0d cells", where, id, index, pkts[id].cells_tx));
    end
    expected_len = cell_len(pkts[id].bytes, index);
    if (len != expected_len || hdr.sop != (index == 0) || hdr.eop != (index == pkts[id].cells - 1)) begin
      where = tx_where(core, link, slot, voq);
      fail($sformatf(
           "%s: packet %0d cell %0d len %0d sop %0d eop %0d, expected %0d %0d %0d",
           where,
           id,
           index,
           len,
           hdr.sop,
           hdr.eop,
           expected_len,
           index == 0,
           index == pkts[id].cells - 1
           ));
    end else if (bits[8*HdrBytes+:PayloadBits] == seg_payload(id, index, len)) begin
      n_pass++;
    end else begin
      fail($sformatf("%s: packet %0d cell %0d payload", tx_where(core, link, slot, voq), id, index
           ));
    end

    // First-stage order per (channel, VOQ)
    if (index == 0) begin
      int chan;
      chan = pkts[id].chan;
      if (pkts[id].seq > tx_last_seq[core][chan][voq]) n_pass++;
      else
        fail($sformatf(
             "%s: packet %0d leaves after a later packet of channel %0d",
             tx_where(
                 core, link, slot, voq
             ),
             id,
             chan
             ));
      tx_last_seq[core][chan][voq] = pkts[id].seq;
      admitted[id]                 = 1;
      arr_slot_of[id]              = pkts[id].arrival_slot;
      voq_of[id]                   = voq;
    end

    // Advance
    pkts[id].cells_tx++;
    if (hdr.eop) tx_open_id[core][voq] = 0;
    else begin
      tx_open_id[core][voq]   = id;
      tx_open_next[core][voq] = index + 1;
    end
    sb_rst_tx_cell(core, link, int'(hdr.dst), slot, id);
    pair_id[core][hdr.dst][hdr.pair_seq]   = id;
    pair_cell[core][hdr.dst][hdr.pair_seq] = index;

    // Delay
    obs.slot                               = slot;
    obs.id                                 = id;
    obs.index                              = index;
    obs.voq                                = voq;
    obs.arrival                            = pkts[id].arrival_slot;
    if (model_valid) obs_q[core][link].push_back(obs);
  endfunction

  function automatic void tx_dropped(int unsigned id, int cells);
    if (pkts[id].cells_tx == 0) begin
      admitted[id]    = 1;
      arr_slot_of[id] = pkts[id].arrival_slot;
      voq_of[id]      = voq_flat(pkts[id].om, pkts[id].port, pkts[id].cls);
    end
    pkts[id].cells_tx += cells;
    pkts[id].cells_hit += cells;
    tx_drop_found += cells;
    crd_tx_drop(pkts[id].src, voq_flat(pkts[id].om, pkts[id].port, pkts[id].cls), cells);
  endfunction

  // Closes the open packet of a VOQ that cell index of packet id skips
  function automatic void sb_tx_skip(int core, int voq, int unsigned id, int index);
    int unsigned open;
    open = tx_open_id[core][voq];
    if (open != 0 && open != id && pkts.exists(open)) begin
      tx_dropped(open, pkts[open].cells - pkts[open].cells_tx);
      tx_open_id[core][voq] = 0;
    end
    if (pkts.exists(id) && index > pkts[id].cells_tx) tx_dropped(id, index - pkts[id].cells_tx);
  endfunction

  // After the drain, a packet still open at TX lost its tail there
  function automatic void sb_tx_tails();
    for (int c = 0; c < NumCores; c++)
    for (int v = 0; v < NumVoqs; v++) begin
      int unsigned open;
      open = tx_open_id[c][v];
      if (open != 0 && pkts.exists(open)) tx_dropped(open, pkts[open].cells - pkts[open].cells_tx);
      tx_open_id[c][v] = 0;
    end
  endfunction

  // ==========================================================================
  // Fabric faults
  // ==========================================================================

  // A DATA cell the fabric or a down RX link kept from the resequencer
  function automatic void sb_cell_hit(int src, int dst, int pair_seq, bit maybe);
    int unsigned id;
    id = pair_id[src][dst][pair_seq];
    pair_hits[src][dst]++;
    if (id == 0 || !pkts.exists(id)) return;
    if (maybe) pkts[id].cells_maybe++;
    else pkts[id].cells_hit++;
  endfunction

  // ==========================================================================
  // Host egress
  // ==========================================================================

  function automatic void sb_deliver(int core, int port, const ref beat_t beats[$],
                                     input logic [63:0] last_keep, input int tid, input int tdest,
                                     input int tuser, input int slot);
    int                 bytes;
    int unsigned        id;
    logic        [31:0] first_bytes;
    int                 voq;
    int                 chan;
    string              where;
    bit                 good;

    bytes       = BeatBytes * (beats.size() - 1) + popcount64(last_keep);
    first_bytes = beats[0][31:0];
    voq         = voq_flat(core, port, tuser);
    where       = $sformatf("egress core %0d port %0d slot %0d", core, port, slot);

    if (bytes >= 4) id = first_bytes;
    else id = tiny_match(tiny_rx, tid * NumVoqs + voq, bytes, first_bytes);

    if (id == 0 || !pkts.exists(id)) begin
      if (id != 0 && id < next_id) begin
        n_dup++;
        fail($sformatf("%s: packet %0d delivered again (or its first bytes are corrupt)", where, id
             ));
      end else begin
        n_corrupt++;
        fail($sformatf(
             "%s: packet of %0d bytes not known (tag %08h, tid %0d)", where, bytes, first_bytes, tid
             ));
      end
      return;
    end

    // Identity
    good = pkts[id].om == core && pkts[id].port == port && pkts[id].src == tid &&
        pkts[id].cls == tuser && tdest == (core * 8 + port) && pkts[id].bytes == bytes &&
        pkts[id].err == ErrNone;
    if (!good) begin
      n_corrupt++;
      fail($sformatf(
           "%s: packet %0d arrives as tid %0d tdest %0d tuser %0d bytes %0d, sent from %0d to %0d.%0d class %0d bytes %0d err %0d",
           where,
           id,
           tid,
           tdest,
           tuser,
           bytes,
           pkts[id].src,
           pkts[id].om,
           pkts[id].port,
           pkts[id].cls,
           pkts[id].bytes,
           pkts[id].err
           ));
    end else if (pkt_beats_match(id, bytes, beats, last_keep)) begin
      n_pass++;
    end else begin
      n_corrupt++;
      fail($sformatf("%s: packet %0d of %0d bytes has corrupt bytes", where, id, bytes));
    end

    // Order per (ingress channel, VOQ)
    chan = pkts[id].chan;
    if (pkts[id].seq <= rx_last_seq[pkts[id].src][chan][voq]) begin
      n_order++;
      fail($sformatf(
           "%s: packet %0d (seq %0d) delivered after seq %0d of its channel %0d.%0d",
           where,
           id,
           pkts[id].seq,
           rx_last_seq[pkts[id].src][chan][voq],
           pkts[id].src,
           chan
           ));
    end else begin
      rx_last_seq[pkts[id].src][chan][voq] = pkts[id].seq;
    end

    if (pkts[id].excluded) n_excluded_delivered++;
    n_delivered++;
    deliv_cnt[core][port]++;
    deliv_bytes[core][port] += bytes;
    if (pkts[id].arrival_slot >= win_first && pkts[id].arrival_slot < win_end)
      win_delivered_bytes += bytes;
    pkts.delete(id);
  endfunction

  // ==========================================================================
  // Progress and final accounting
  // ==========================================================================

  // Packets accepted whole at ingress and neither delivered nor excluded
  function automatic longint sb_outstanding();
    longint n;
    n = 0;
    foreach (pkts[id])
    if (!pkts[id].excluded && pkts[id].err == ErrNone && pkts[id].state != PktAborted) n++;
    return n;
  endfunction

  // Classify what is left. Faults allowed: losses must trace to hit cells.
  function automatic void sb_final_accounting(bit faults_allowed, bit integrity_only = 0);
    longint stuck_queued;
    longint stuck_ingress;
    longint unexplained;
    stuck_queued  = 0;
    stuck_ingress = 0;
    unexplained   = 0;
    acc_excluded  = 0;
    if (tx_gaps_ok) sb_tx_tails();
    for (int c = 0; c < NumCores; c++)
    for (int p = 0; p < NumChans; p++) begin
      acc_no_tx[c][p]      = 0;
      acc_full_hit[c][p]   = 0;
      acc_partial[c][p]    = 0;
      acc_collateral[c][p] = 0;
    end

    foreach (pkts[id]) begin
      pkt_rec_t rec;
      rec = pkts[id];
      if (rec.excluded) begin
        acc_excluded++;
        continue;
      end
      if (rec.state == PktQueued || rec.state == PktSending) begin
        stuck_queued++;
        if (!integrity_only && stuck_queued <= 5)
          fail($sformatf(
               "packet %0d from %0d.%0d never fully sent at ingress (state %0d)",
               id,
               rec.src,
               rec.chan,
               rec.state
               ));
        continue;
      end
      if (rec.err != ErrNone) continue;
      if (!admitted.exists(id)) begin
        acc_no_tx[rec.src][rec.chan]++;
        if (acc_no_tx[rec.src][rec.chan] <= 2)
          $display(
              "  packet %0d (%0d bytes) from %0d.%0d to %0d.%0d class %0d never left: taken as refused at admission",
              id,
              rec.bytes,
              rec.src,
              rec.chan,
              rec.om,
              rec.port,
              rec.cls
          );
        continue;
      end
      if (rec.cells_tx < rec.cells) begin
        stuck_ingress++;
        if (!integrity_only && stuck_ingress <= 5)
          fail($sformatf(
               "packet %0d from %0d.%0d to %0d.%0d: %0d of %0d cells left the core",
               id,
               rec.src,
               rec.chan,
               rec.om,
               rec.port,
               rec.cells_tx,
               rec.cells
               ));
        continue;
      end
      if (rec.cells_hit + rec.cells_maybe >= rec.cells) acc_full_hit[rec.om][rec.port]++;
      else if (rec.cells_hit + rec.cells_maybe > 0) acc_partial[rec.om][rec.port]++;
      else if (faults_allowed && pair_hits[rec.src][rec.om] >= 64)
        acc_collateral[rec.om][rec.port]++;
      else begin
        unexplained++;
        if (!integrity_only && unexplained <= 10)
          fail($sformatf(
               "packet %0d (%0d bytes) from %0d.%0d to %0d.%0d class %0d arrived in slot %0d, left the core, no cell lost, never delivered",
               id,
               rec.bytes,
               rec.src,
               rec.chan,
               rec.om,
               rec.port,
               rec.cls,
               rec.arrival_slot
               ));
      end
    end
    if (integrity_only) begin
      $display(
          "  not delivered and not excluded: %0d held at ingress, %0d lost with no cell lost (not checked after a lone core reset)",
          stuck_ingress, unexplained);
    end else begin
      check_eq(stuck_queued, 0, "packets never fully sent at ingress");
      check_eq(stuck_ingress, 0, "packets with cells held at ingress");
      check_eq(unexplained, 0, "packets lost with no cell lost");
    end
    if (!faults_allowed) begin
      longint hit;
      hit = 0;
      for (int c = 0; c < NumCores; c++)
      for (int p = 0; p < NumChans; p++) hit += acc_full_hit[c][p] + acc_partial[c][p];
      check_eq(hit, 0, "packets hit by faults in a fault-free run");
    end
    check_eq(n_dup, 0, "duplicated deliveries");
    check_eq(n_order, 0, "out-of-order deliveries");
    check_eq(n_corrupt, 0, "corrupt or unknown deliveries");
  endfunction

  // ==========================================================================
  // Reference model comparison
  // ==========================================================================

  // Admitted packets of the slot, the grants and appends of each core up to
  // its end, the TX links seen in it and the next slot, and the read budget's
  // decisions, into the model ahead of its step. The engine of a slot needs
  // the links of the next.
  function automatic void sb_model_feed(mqv_dis_model model, int slot, ref int next_arrival,
                                        ref int next_grant[NumCores], ref int next_append[NumCores]);
    dis_model_links(model, slot);
    dis_model_links(model, slot + 1);
    dis_model_budget(model, slot);
    while (next_arrival < arrival_list.size() && arrival_list[next_arrival].pkt.arrival_slot <= slot)
    begin
      if (admitted.exists(arrival_list[next_arrival].id))
        model.packet_arrival(arrival_list[next_arrival].pkt);
      next_arrival++;
    end
    for (int c = 0; c < NumCores; c++) begin
      while (next_grant[c] < grant_log[c].size() &&
             grant_log[c][next_grant[c]].cycle < longint'(slot + 1) * CyclesPerSlot) begin
        grant_ev_t ev;
        ev = grant_log[c][next_grant[c]];
        model.credit_grant(c, ev.voq / 32, (ev.voq / NumCls) % NumChans, ev.voq % NumCls, ev.cycle,
                           ev.amount);
        next_grant[c]++;
      end
      while (next_append[c] < append_log[c].size() &&
             append_log[c][next_append[c]].cycle < longint'(slot + 1) * CyclesPerSlot) begin
        grant_ev_t ev;
        ev = append_log[c][next_append[c]];
        model.credit_append(c, ev.voq / 32, (ev.voq / NumCls) % NumChans, ev.voq % NumCls,
                            ev.cycle, ev.amount);
        next_append[c]++;
      end
    end
  endfunction

  // Runs the model over every admitted packet, compares departures cell by
  // cell and the mean first-stage delay over the window. Packets of one core,
  // VOQ and arrival slot may trade places, so such a swap counts as a match.
  // Without follow_budget the model makes every pick that section 6 gives,
  // and only its mean is kept, in cmp_free_mean.
  function automatic void sb_model_compare(int quantum[NumCores][NumChans], int first_slot,
                                           int last_slot, bit credit_rules = 1,
                                           bit follow_budget = 1);
    mqv_dis_model model;
    dep_t         d;
    obs_cell_t    pred_q       [NumCores][NumLinks][$];
    obs_cell_t    pred;
    int           next_arrival;
    longint       obs_sum;
    longint       obs_count;
    longint       model_sum;
    longint       model_count;
    int           shown;
    int           next_grant   [NumCores];
    int           next_append  [NumCores];

    cmp_strict   = 0;
    cmp_tie      = 0;
    cmp_mismatch = 0;
    cmp_obs      = 0;
    cmp_pred     = 0;
    obs_sum      = 0;
    obs_count    = 0;
    model_sum    = 0;
    model_count  = 0;
    shown        = 0;

    model        = new(NumCores);
    for (int c = 0; c < NumCores; c++)
    for (int p = 0; p < NumChans; p++) model.set_quantum(c, p, quantum[c][p]);
    dis_model_setup(model);

    // Grants heard by each IM and the appends are inputs of the model once
    // credits run
    model.credit.enabled = crd_built && credit_rules;
    model.follow_budget  = follow_budget;
    for (int c = 0; c < NumCores; c++) begin
      next_grant[c]  = 0;
      next_append[c] = 0;
    end

    next_arrival = 0;
    for (int slot = first_slot; slot <= last_slot; slot++) begin
      sb_model_feed(model, slot, next_arrival, next_grant, next_append);
      model.step(slot);
      if (follow_budget) begin
        crd_trace_show(slot);
        dis_model_slot(model, slot);
      end
      while (model.pop_departure(
          d
      )) begin
        int unsigned id;
        id           = int'(d.id);
        pred.slot    = d.slot;
        pred.id      = id;
        pred.index   = d.cell_index;
        pred.voq     = voq_of.exists(id) ? voq_of[id] : -1;
        pred.arrival = arr_slot_of.exists(id) ? arr_slot_of[id] : -1;
        if (pred.arrival >= win_first && pred.arrival < win_end) begin
          model_sum += pred.slot - pred.arrival;
          model_count++;
        end
        if (follow_budget) pred_q[d.core][d.link].push_back(pred);
      end
    end
    if (!follow_budget) begin
      cmp_free_mean = (model_count == 0) ? 0.0 : real'(model_sum) / real'(model_count);
      return;
    end

    for (int c = 0; c < NumCores; c++) begin
      for (int l = 0; l < NumLinks; l++) begin
        int o;
        int p;
        o = 0;
        p = 0;
        cmp_obs += obs_q[c][l].size();
        cmp_pred += pred_q[c][l].size();
        foreach (obs_q[c][l][k]) begin
          if (obs_q[c][l][k].arrival >= win_first && obs_q[c][l][k].arrival < win_end) begin
            obs_sum += obs_q[c][l][k].slot - obs_q[c][l][k].arrival;
            obs_count++;
          end
        end
        while (o < obs_q[c][l].size() || p < pred_q[c][l].size()) begin
          string what;
          what = "";
          if (p >= pred_q[c][l].size() ||
              (o < obs_q[c][l].size() && obs_q[c][l][o].slot < pred_q[c][l][p].slot)) begin
            what = $sformatf(
                "core %0d link %0d slot %0d: packet %0d cell %0d left, model sent nothing",
                c,
                l,
                obs_q[c][l][o].slot,
                obs_q[c][l][o].id,
                obs_q[c][l][o].index
            );
            o++;
          end else if (o >= obs_q[c][l].size() || pred_q[c][l][p].slot < obs_q[c][l][o].slot) begin
            what = $sformatf(
                "core %0d link %0d slot %0d: model sends packet %0d cell %0d, core sent nothing",
                c,
                l,
                pred_q[c][l][p].slot,
                pred_q[c][l][p].id,
                pred_q[c][l][p].index
            );
            p++;
          end else begin
            if (obs_q[c][l][o].id == pred_q[c][l][p].id && obs_q[c][l][o].index == pred_q[c][l][p].index)
              cmp_strict++;
            // Packets of one VOQ with one arrival slot join in an order the
            // core chooses, so a cell of the same join group, of another
            // packet or of the same packet shifted by that order, is a tie
            else if (obs_q[c][l][o].voq == pred_q[c][l][p].voq &&
                     obs_q[c][l][o].arrival == pred_q[c][l][p].arrival)
              cmp_tie++;
            else
              what = $sformatf(
                  "core %0d link %0d slot %0d: packet %0d cell %0d (voq %0d, arrival %0d) left, model sends packet %0d cell %0d (voq %0d, arrival %0d)",
                  c,
                  l,
                  obs_q[c][l][o].slot,
                  obs_q[c][l][o].id,
                  obs_q[c][l][o].index,
                  obs_q[c][l][o].voq,
                  obs_q[c][l][o].arrival,
                  pred_q[c][l][p].id,
                  pred_q[c][l][p].index,
                  pred_q[c][l][p].voq,
                  pred_q[c][l][p].arrival
              );
            o++;
            p++;
          end
          if (what != "") begin
            cmp_mismatch++;
            if (shown < 20) begin
              shown++;
              $display("  delay mismatch %s", what);
            end
          end
        end
      end
    end

    dis_model_done(model);
    cmp_obs_mean   = (obs_count == 0) ? 0.0 : real'(obs_sum) / real'(obs_count);
    cmp_model_mean = (model_count == 0) ? 0.0 : real'(model_sum) / real'(model_count);
  endfunction

  // Lateness of every cell against the model, for runs with bank sleep on.
  // The model is run again, and the n-th cell of a join group (core, VOQ,
  // arrival slot) to leave is held against the model's n-th, because the
  // order inside a group is free. A cell without a model departure is over.
  function automatic void sb_late_cells(int quantum[NumCores][NumChans], int first_slot,
                                        int last_slot, int bound, output longint late,
                                        output longint over, output int worst);
    mqv_dis_model model;
    dep_t         d;
    int           pred         [longint][$];
    int           seen         [longint][$];
    int           next_arrival;
    int           shown;
    int           next_grant   [NumCores];
    int           next_append  [NumCores];

    late  = 0;
    over  = 0;
    worst = 0;
    shown = 0;
    model = new(NumCores);
    for (int c = 0; c < NumCores; c++)
    for (int p = 0; p < NumChans; p++) model.set_quantum(c, p, quantum[c][p]);
    dis_model_setup(model);

    // A VOQ is eligible only with a credit, so the model takes the same
    // grants and appends as in the departure comparison
    model.credit.enabled = crd_built;
    for (int c = 0; c < NumCores; c++) begin
      next_grant[c]  = 0;
      next_append[c] = 0;
    end

    next_arrival = 0;
    for (int slot = first_slot; slot <= last_slot; slot++) begin
      sb_model_feed(model, slot, next_arrival, next_grant, next_append);
      model.step(slot);
      while (model.pop_departure(
          d
      )) begin
        int unsigned id;
        longint      key;
        id = int'(d.id);
        key = {
          16'(d.core),
          16'(voq_of.exists(id) ? voq_of[id] : -1),
          32'(arr_slot_of.exists(id) ? arr_slot_of[id] : -1)
        };
        pred[key].push_back(d.slot);
      end
    end

    for (int c = 0; c < NumCores; c++) begin
      for (int l = 0; l < NumLinks; l++) begin
        foreach (obs_q[c][l][k]) begin
          longint key;
          key = {16'(c), 16'(obs_q[c][l][k].voq), 32'(obs_q[c][l][k].arrival)};
          seen[key].push_back(obs_q[c][l][k].slot);
        end
      end
    end

    foreach (seen[key]) begin
      seen[key].sort();
      if (pred.exists(key)) pred[key].sort();
      foreach (seen[key][n]) begin
        int by;
        if (!pred.exists(key) || n >= pred[key].size()) begin
          over++;
          continue;
        end
        by = seen[key][n] - pred[key][n];
        if (by > 0) late++;
        if (by > worst) worst = by;
        if (by > bound) begin
          over++;
          if (shown < 20) begin
            shown++;
            $display(
                "  late cell: core %0d voq %0d arrival %0d left in slot %0d, %0d slots after the model",
                key[63:48], 16'(key[47:32]), int'(key[31:0]), seen[key][n], by);
          end
        end
      end
    end
  endfunction

  function automatic real sb_match_pct();
    longint total;
    total = (cmp_obs > cmp_pred) ? cmp_obs : cmp_pred;
    return (total == 0) ? 100.0 : 100.0 * real'(cmp_strict + cmp_tie) / real'(total);
  endfunction

  // ==========================================================================
  // Losses on a restart
  // ==========================================================================

  // A packet that is not delivered after a restart falls in one of these
  // classes, in the order given: held inside the reset core, sent toward a
  // core before its first sync pulse, dropped whole at TX, refused at
  // admission, hit by the fabric model or a TX drop, or left to the
  // resequencer's counters of its pair.
  typedef enum int {
    RstHeld,
    RstEarly,
    RstWhole,
    RstRefused,
    RstHit,
    RstCounted,
    RstStuck,
    NumRstClasses
  } rst_class_e;

  typedef struct {
    longint from_cycle;
    longint to_cycle;
  } rst_window_t;

  bit          rst_on;
  bit          rst_held       [int unsigned];
  longint      rst_arrive_min [int unsigned];
  longint      rst_arrive_max [int unsigned];
  rst_window_t rst_blind      [NumCores][$];
  longint      rst_restart_tx [NumCores][NumLinks];
  longint      rst_pair_zero  [NumCores][NumCores];
  longint      rst_class_n    [NumRstClasses];
  longint      rst_pair_lost  [NumCores][NumCores];
  longint      rst_whole_cells;

  function automatic void sb_rst_init();
    rst_on = 1;
    rst_held.delete();
    rst_arrive_min.delete();
    rst_arrive_max.delete();
    for (int c = 0; c < NumCores; c++) begin
      rst_blind[c].delete();
      for (int l = 0; l < NumLinks; l++) rst_restart_tx[c][l] = 0;
      for (int d = 0; d < NumCores; d++) rst_pair_zero[c][d] = 0;
    end
  endfunction

  // Called after sb_core_reset. Packets with cells inside the core are left
  // to the testbench. The others, and packets offered later, are checked in
  // full, so they count as outstanding again.
  function automatic void sb_rst_core_reset(int core, longint cycle);
    rst_window_t window;
    if (!rst_on) return;
    foreach (pkts[id]) begin
      if (pkts[id].src != core && pkts[id].om != core) continue;
      if (pkts[id].src == core && pkts[id].state != PktQueued &&
          pkts[id].cells_tx < pkts[id].cells)
        rst_held[id] = 1;
      if (pkts[id].om == core && pkts[id].cells_tx > 0) rst_held[id] = 1;
      if (!rst_held.exists(id) && pkts[id].state != PktAborted) pkts[id].excluded = 0;
    end
    core_reset_seen[core] = 0;
    window.from_cycle = cycle;
    window.to_cycle   = 64'h7fff_ffff_ffff_ffff;
    rst_blind[core].push_back(window);
    for (int l = 0; l < NumLinks; l++) rst_restart_tx[core][l] = 0;
    for (int d = 0; d < NumCores; d++) rst_pair_zero[core][d] = 0;
  endfunction

  // First sync pulse of the core after its last reset
  function automatic void sb_rst_synced(int core, longint cycle);
    int last;
    last = rst_blind[core].size() - 1;
    if (last >= 0 && rst_blind[core][last].to_cycle > cycle)
      rst_blind[core][last].to_cycle = cycle;
  endfunction

  // Arrival of every DATA cell at its destination, from the fabric latency
  function automatic void sb_rst_tx_cell(int core, int link, int dst, int slot, int unsigned id);
    longint arrive;
    if (!rst_on) return;
    arrive = longint'(slot + fe_first_hop_slots) * CyclesPerSlot + fe_second_hop[link][dst] +
        CyclesPerSlot;
    if (!rst_arrive_min.exists(id) || arrive < rst_arrive_min[id]) rst_arrive_min[id] = arrive;
    if (!rst_arrive_max.exists(id) || arrive > rst_arrive_max[id]) rst_arrive_max[id] = arrive;
  endfunction

  function automatic void sb_rst_restart_cell(int core, int link);
    rst_restart_tx[core][link]++;
  endfunction

  function automatic void sb_rst_pair_zero(int core, int dst);
    rst_pair_zero[core][dst]++;
  endfunction

  function automatic bit rst_early(int unsigned id, int om);
    if (!rst_arrive_min.exists(id)) return 0;
    foreach (rst_blind[om][k])
    if (rst_arrive_max[id] >= rst_blind[om][k].from_cycle &&
        rst_arrive_min[id] <= rst_blind[om][k].to_cycle + 2 * CyclesPerSlot)
      return 1;
    return 0;
  endfunction

  // Every packet is delivered once and in order, or each one lost is
  // explained by a class of the table. Counted losses of pair (s, d) must
  // not exceed the cells that d counted lost or dropped from s plus the
  // packets that d dropped in reassembly. A restart drops the open packets
  // of the peer, so a packet whose tail still waited in its VOQ is lost
  // with no cell lost.
  function automatic void sb_rst_accounting(const ref longint rsq_lost[NumCores][NumCores],
                                            const ref longint quiet_drop[NumCores][NumCores],
                                            const ref longint crc_err[NumCores],
                                            const ref longint pkt_drops[NumCores],
                                            input longint admit_drops);
    longint whole_left[NumCores][NumVoqs];
    for (int k = 0; k < NumRstClasses; k++) rst_class_n[k] = 0;
    for (int s = 0; s < NumCores; s++)
    for (int d = 0; d < NumCores; d++) rst_pair_lost[s][d] = 0;

    // A pair restart drops the cells picked toward the peer that have not
    // left, and they take no sequence numbers. A packet dropped whole leaves
    // no hole in the tags, so it is found as picks of its VOQ that neither
    // left nor fell in a hole.
    rst_whole_cells = 0;
    for (int c = 0; c < NumCores; c++)
    for (int v = 0; v < NumVoqs; v++) begin
      whole_left[c][v] = im_picked[c][v] - im_sent[c][v] - im_dropped[c][v];
      if (whole_left[c][v] < 0) whole_left[c][v] = 0;
    end

    foreach (pkts[id]) begin
      pkt_rec_t   rec;
      rst_class_e what;
      rec = pkts[id];
      if (rec.err != ErrNone || rec.state == PktAborted) continue;
      if (rst_held.exists(id)) what = RstHeld;
      else if (rec.state == PktQueued || rec.state == PktSending) what = RstStuck;
      else if (rst_early(id, rec.om)) what = RstEarly;
      else if (!admitted.exists(id) &&
               whole_left[rec.src][voq_flat(rec.om, rec.port, rec.cls)] >= rec.cells) begin
        what = RstWhole;
        whole_left[rec.src][voq_flat(rec.om, rec.port, rec.cls)] -= rec.cells;
        rst_whole_cells += rec.cells;
      end else if (!admitted.exists(id)) what = RstRefused;
      else if (rec.cells_tx < rec.cells) what = RstStuck;
      else if (rec.cells_hit + rec.cells_maybe > 0) what = RstHit;
      else what = RstCounted;
      rst_class_n[what]++;
      if (what == RstCounted) rst_pair_lost[rec.src][rec.om]++;
      if (what == RstStuck && rst_class_n[what] <= 5)
        fail($sformatf(
             "restart: packet %0d from %0d.%0d to %0d.%0d (state %0d, %0d of %0d cells sent) never left its core",
             id, rec.src, rec.chan, rec.om, rec.port, rec.state, rec.cells_tx, rec.cells));
    end

    for (int s = 0; s < NumCores; s++) begin
      for (int d = 0; d < NumCores; d++) begin
        if (rst_pair_lost[s][d] == 0) continue;
        check(rst_pair_lost[s][d] <= rsq_lost[d][s] + quiet_drop[d][s] + crc_err[d] + pkt_drops[d],
              $sformatf(
              "restart: %0d packets from %0d to %0d lost with no fabric hit, core %0d counts RSQ_LOST %0d, RSQ_QUIET_DROP %0d, LNK_CRC_ERR %0d, EBM_DROP_GAP and EBM_DROP_TIMEOUT %0d",
              rst_pair_lost[s][d], s, d, d, rsq_lost[d][s], quiet_drop[d][s], crc_err[d],
              pkt_drops[d]));
      end
    end
    $display(
        "  restart losses: %0d packets held in a reset core, %0d sent before its first sync, %0d dropped whole at TX, %0d refused, %0d hit by the fabric or TX, %0d left to the counters, %0d never sent",
        rst_class_n[RstHeld], rst_class_n[RstEarly], rst_class_n[RstWhole],
        rst_class_n[RstRefused], rst_class_n[RstHit], rst_class_n[RstCounted],
        rst_class_n[RstStuck]);
    check(rst_class_n[RstRefused] <= admit_drops, $sformatf(
          "restart: %0d packets never left, ING_DROP_ADMIT counts %0d", rst_class_n[RstRefused],
          admit_drops));
    check_eq(rst_class_n[RstStuck], 0, "restart: packets that never left their core");
    check_eq(n_dup, 0, "duplicated deliveries");
    check_eq(n_order, 0, "out-of-order deliveries");
    check_eq(n_corrupt, 0, "corrupt or unknown deliveries");
  endfunction

endpackage
