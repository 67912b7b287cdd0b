// ============================================================================
// tb_mqv_ibm.sv : ingress buffer manager unit testbench
// ============================================================================

module tb_mqv_ibm;
  import mqv_pkg::*;

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam mqv_cfg_t Cfg = MqvDefaultCfg;
  localparam int NumChans = Cfg.NumPorts;
  localparam int NumGroups = Cfg.NumCores;
  localparam int NumLanes = Cfg.NumLinks;
  localparam int NumBanks = Cfg.IbufBanks;
  localparam int BankCells = Cfg.IbufCells / Cfg.IbufBanks;
  localparam int IdxBits = $clog2(BankCells);
  localparam int GroupVoqs = NumVoqs / NumGroups;
  localparam int CreditedBits = $clog2(Cfg.IbufCells + 1);
  localparam int MaxCycles = 400_000;
  // Write wait of a packet's last cell beyond BANK_WAKE, interface section 15.6
  localparam int BurstWaitCycles = 16;

  // Admission in the host ingress, same limits as the reset thresholds
  localparam int VoqLimit = 1024;
  localparam int BufLimit = 7872 - 8 * Cfg.MaxPktCells;

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic                         clk;
  logic                         rst_n;
  logic         [ NumChans-1:0] cell_valid;
  logic         [ NumChans-1:0] cell_ready;
  mqv_icell_t   [ NumChans-1:0] icell;
  logic         [ NumChans-1:0] end_valid;
  logic         [ NumChans-1:0] end_ready;
  mqv_pkt_end_t [ NumChans-1:0] pkt_end;
  logic         [          1:0] enq_valid;
  mqv_enq_ev_t  [          1:0] enq;
  logic         [NumGroups-1:0] deq_valid;
  logic         [NumGroups-1:0] deq_ready;
  logic         [          6:0] deq_queued;
  mqv_deq_req_t [NumGroups-1:0] deq;
  logic         [NumGroups-1:0] group_eligible;
  logic         [ CreditedBits-1:0] credited;
  logic         [ NumLanes-1:0] tx_valid;
  logic         [ NumLanes-1:0] tx_ready;
  mqv_tx_cell_t [ NumLanes-1:0] tx_cell;
  logic         [ NumBanks-1:0] bank_en;
  mqv_pwr_cfg_t                 pwr_cfg;
  logic                         slot_start;
  logic         [ NumBanks-1:0] bank_hold;
  logic         [ LoadBits-1:0] load;
  logic         [          2:0] bank_set;
  logic                         bank_wait;

  mqv_ibm #(
      .Cfg(Cfg)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cfg_i       (MqvRtCfgReset),
      .pwr_cfg_i   (pwr_cfg),
      .slot_start_i(slot_start),
      .bank_hold_i (bank_hold),
      .cell_valid_i(cell_valid),
      .cell_ready_o(cell_ready),
      .cell_i      (icell),
      .end_valid_i (end_valid),
      .end_ready_o (end_ready),
      .end_i       (pkt_end),
      .enq_valid_o (enq_valid),
      .enq_o       (enq),
      .deq_valid_i (deq_valid),
      .deq_ready_o (deq_ready),
      .deq_i       (deq),
      .deq_queued_o(deq_queued),
      .group_eligible_i(group_eligible),
      .credited_i  (credited),
      .tx_valid_o  (tx_valid),
      .tx_ready_i  (tx_ready),
      .tx_o        (tx_cell),
      .bank_en_o   (bank_en),
      .load_o      (load),
      .bank_set_o  (bank_set),
      .bank_wait_o (bank_wait)
  );

  assign tx_ready = '1;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Checks
  // ==========================================================================

  int passed;
  int failed;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("FAIL %0t: %s", $time, what);
      end
    end
  endfunction

  // ==========================================================================
  // Cell contents
  // ==========================================================================

  function automatic logic [31:0] mix(input logic [31:0] a, input logic [31:0] b);
    logic [31:0] x;
    x = a * 32'h9E37_79B1 ^ (b * 32'h85EB_CA77 + 32'h27D4_EB2F);
    x = x ^ (x >> 15);
    x = x * 32'h2C1B_3C6D;
    x = x ^ (x >> 12);
    return x;
  endfunction

  function automatic payload_t cell_data(input int unsigned id);
    payload_t data;
    for (int w = 0; w < PayloadBits / 32; w++) begin
      data[w*32+:32] = mix(id, w);
    end
    return data;
  endfunction

  // ==========================================================================
  // Model state
  // ==========================================================================

  typedef struct {
    int unsigned first_id;
    int          cells;
    int          last_len;
    mqv_voq_t    voq;
    bit          commit;
    target_t     slot;
    longint      app_cyc;
  } pkt_t;

  typedef struct {
    mqv_voq_t voq;
    link_id_t link;
    bit       discharge;
    target_t  target;
    longint   acc_cyc;
    bit       timed;
  } req_t;

  longint cyc;
  int unsigned next_id;

  // Host channel drivers
  pkt_t ch_cur[NumChans];
  bit ch_busy[NumChans];
  int ch_idx[NumChans];
  pkt_t ch_end_q[NumChans][$];
  bit ch_end_shown[NumChans];
  pkt_t ch_commit_q[NumChans][$];
  longint ch_due[NumChans];
  longint ch_take[NumChans][$];

  // VOQ model
  pkt_t voq_q[NumVoqs][$];
  int voq_pos[NumVoqs];
  int voq_avail[NumVoqs];
  int voq_pending[NumVoqs];
  int buf_cells;

  // Dequeue drivers
  req_t grp_q[NumGroups][$];
  bit dq_valid[NumGroups];
  req_t dq_req[NumGroups];
  longint dq_last_slot[NumGroups];
  int dq_phase[NumGroups];
  int burst_link[NumGroups];

  // Test knobs
  bit wr_on;
  int wr_voq_mode;  // 0 any VOQ, 1 small set, 2 one VOQ
  mqv_voq_t wr_voq_one;
  int wr_abort_pct;
  int wr_gap_pct;
  int wr_max_cells;
  int wr_min_cells;
  int wr_left[NumChans];  // packets still to start per channel, -1 without limit
  bit bank_forced;
  int wr_pace;  // cycles between cells of a packet, 0 back to back
  bit wr_overlap;
  int rd_mode;  // 0 none, 1 one per group per slot, 2 one per cycle
  int rd_pct;
  bit rd_phase3;
  logic [NumGroups-1:0] rd_groups;
  mqv_voq_t rd_voq_one;
  bit rd_one_voq;
  bit timed;
  bit rd_pref_on;
  logic [NumGroups-1:0] rd_burst;
  int rd_pref[NumGroups];

  // A group can pick while reads of it run and it holds cells
  always_comb begin
    for (int g = 0; g < NumGroups; g++) begin
      group_eligible[g] = 1'b0;
      for (int v = g * GroupVoqs; v < (g + 1) * GroupVoqs; v++) begin
        if (dut.u_voq.count_q[v] != 0) group_eligible[g] = (rd_mode != 0) && rd_groups[g];
      end
    end
  end

  // The cells that the groups may pick stand for the credited cells, so the
  // groups held back by rd_groups or rd_mode wait as for a credit
  always_comb begin
    int total;
    total = 0;
    for (int g = 0; g < NumGroups; g++) begin
      for (int v = g * GroupVoqs; v < (g + 1) * GroupVoqs; v++) begin
        if (rd_mode != 0 && rd_groups[g]) total += voq_avail[v];
      end
    end
    credited = CreditedBits'(total);
  end

  // Statistics
  int deq_full_slots;
  int deq_slot_count;
  longint deq_slot_cur;
  int late_cells;
  longint last_wait_max;
  longint cell_wait_max;
  longint held_cycles;
  longint wait_events;
  int tx_cells;
  int enq_events;
  int aborts;
  int refused;
  longint first_deq_cyc;
  longint last_tx_cyc;

  // ==========================================================================
  // Model helpers
  // ==========================================================================

  function automatic int free_cells();
    int total;
    total = 0;
    for (int b = 0; b < NumBanks; b++) begin
      total += BankCells - int'(dut.u_free.fill_q[b]) + int'(dut.u_free.list_cnt_q[b]);
    end
    return total;
  endfunction

  function automatic mqv_voq_t voq_of(input int v);
    mqv_voq_t voq;
    voq = mqv_voq_t'(v[7:0]);
    return voq;
  endfunction

  function automatic void model_clear();
    for (int c = 0; c < NumChans; c++) begin
      ch_busy[c] = 0;
      ch_end_q[c].delete();
      ch_end_shown[c] = 0;
      ch_commit_q[c].delete();
    end
    for (int v = 0; v < NumVoqs; v++) begin
      voq_q[v].delete();
      voq_pos[v]     = 0;
      voq_avail[v]   = 0;
      voq_pending[v] = 0;
    end
    for (int g = 0; g < NumGroups; g++) begin
      grp_q[g].delete();
      dq_valid[g]     = 0;
      dq_last_slot[g] = -1;
    end
    buf_cells = 0;
  endfunction

  function automatic mqv_voq_t pick_write_voq(input int c);
    int v;
    case (wr_voq_mode)
      1: v = (($urandom % 8) * GroupVoqs) + (($urandom % 2) * 9) + c % 2;
      2: return wr_voq_one;
      default: v = $urandom % NumVoqs;
    endcase
    return voq_of(v);
  endfunction

  // A new packet is admitted like the host ingress does it
  function automatic bit new_packet(input int c, input int exact);
    pkt_t pkt;
    int   roll;
    pkt.voq = pick_write_voq(c);
    roll    = $urandom % 100;
    if (roll < 45) begin
      pkt.cells = 1;
    end else if (roll < 80) begin
      pkt.cells = 2 + $urandom % 4;
    end else begin
      pkt.cells = 1 + $urandom % wr_max_cells;
    end
    if (pkt.cells > wr_max_cells) begin
      pkt.cells = wr_max_cells;
    end
    if (pkt.cells < wr_min_cells) begin
      pkt.cells = wr_min_cells + $urandom % (wr_max_cells - wr_min_cells + 1);
    end
    if (exact != 0) begin
      pkt.cells = exact;
    end
    if (voq_pending[voq_index(pkt.voq)] >= VoqLimit || buf_cells >= BufLimit) begin
      return 0;
    end
    pkt.first_id = next_id;
    next_id += pkt.cells;
    pkt.last_len = 1 + $urandom % PayloadBytes;
    pkt.commit   = ($urandom % 100) >= wr_abort_pct;
    pkt.slot     = target_t'($urandom);
    pkt.app_cyc  = 0;
    voq_pending[voq_index(pkt.voq)] += pkt.cells;
    buf_cells += pkt.cells;
    ch_cur[c]  = pkt;
    ch_busy[c] = 1;
    ch_idx[c]  = 0;
    ch_due[c]  = cyc + wr_pace;
    ch_take[c].delete();
    return 1;
  endfunction

  function automatic mqv_icell_t make_cell(input pkt_t pkt, input int idx);
    mqv_icell_t icell;
    icell.data = cell_data(pkt.first_id + idx);
    icell.len  = cell_len_t'((idx == pkt.cells - 1) ? pkt.last_len : PayloadBytes);
    icell.sop  = (idx == 0);
    icell.eop  = (idx == pkt.cells - 1);
    return icell;
  endfunction

  // Deadline of a request accepted in cycle acc: phase 3 of slot p + 2
  function automatic longint deadline(input longint acc);
    return 4 * (acc / 4 + 2) + 3;
  endfunction

  function automatic bit pick_read_voq(input int g, output mqv_voq_t voq);
    int start;
    if (rd_pref_on && voq_avail[rd_pref[g]] > 0) begin
      voq = voq_of(rd_pref[g]);
      return 1;
    end
    if (rd_one_voq) begin
      if (int'(rd_voq_one.om) == g && voq_avail[voq_index(rd_voq_one)] > 0) begin
        voq = rd_voq_one;
        return 1;
      end
      return 0;
    end
    start = $urandom % GroupVoqs;
    for (int i = 0; i < GroupVoqs; i++) begin
      int v;
      v = g * GroupVoqs + (start + i) % GroupVoqs;
      if (voq_avail[v] > 0) begin
        voq = voq_of(v);
        return 1;
      end
    end
    return 0;
  endfunction

  // ==========================================================================
  // Cycle model
  // ==========================================================================

  always @(posedge clk) begin
    bit [NumGroups-1:0] group_out;

    if (!rst_n) begin
      check(cell_ready == '0 && end_ready == '0 && deq_ready == '0, "ready while in reset");
    end else begin
      // Cell writes and packet ends
      for (int c = 0; c < NumChans; c++) begin
        if (cell_valid[c] && cell_ready[c]) begin
          ch_idx[c]++;
          ch_take[c].push_back(cyc);
          if (cyc - ch_due[c] > cell_wait_max) cell_wait_max = cyc - ch_due[c];
          if (ch_idx[c] == ch_cur[c].cells) begin
            ch_end_q[c].push_back(ch_cur[c]);
            ch_busy[c] = 0;
            if (cyc - ch_due[c] > last_wait_max) last_wait_max = cyc - ch_due[c];
          end else begin
            // A paced channel makes a cell every wr_pace cycles into a
            // three-cell buffer, like the segmenter, and stalls when it is full
            ch_due[c] = ch_due[c] + wr_pace;
            if (wr_pace != 0 && ch_idx[c] >= 3 && ch_take[c][ch_idx[c]-3] + 1 > ch_due[c]) begin
              ch_due[c] = ch_take[c][ch_idx[c]-3] + 1;
            end
          end
        end
        if (end_valid[c] && end_ready[c]) begin
          pkt_t pkt;
          pkt = ch_end_q[c].pop_front();
          ch_end_shown[c] = 0;
          if (pkt.commit) begin
            ch_commit_q[c].push_back(pkt);
          end else begin
            voq_pending[voq_index(pkt.voq)] -= pkt.cells;
            buf_cells -= pkt.cells;
            aborts++;
          end
        end
      end

      // Enqueue events, lane 0 first
      for (int k = 0; k < 2; k++) begin
        if (enq_valid[k]) begin
          int   c;
          int   v;
          pkt_t pkt;
          c = int'(enq[k].chan);
          enq_events++;
          if (ch_commit_q[c].size() == 0) begin
            check(0, $sformatf("enq event with no packet on channel %0d", c));
          end else begin
            pkt = ch_commit_q[c].pop_front();
            v   = voq_index(pkt.voq);
            check(
                enq[k].voq == pkt.voq && int'(enq[k].cells) == pkt.cells && enq[k].slot == pkt.slot,
                $sformatf(
                "enq event chan %0d voq %h cells %0d slot %0d, expected %h %0d %0d",
                c,
                enq[k].voq,
                enq[k].cells,
                enq[k].slot,
                pkt.voq,
                pkt.cells,
                pkt.slot
                ));
            pkt.app_cyc = cyc;
            voq_q[v].push_back(pkt);
            voq_avail[v] += pkt.cells;
          end
        end
      end

      // Dequeue requests
      for (int g = 0; g < NumGroups; g++) begin
        if (deq_valid[g] && deq_ready[g]) begin
          req_t req;
          req         = dq_req[g];
          req.acc_cyc = cyc;
          grp_q[g].push_back(req);
          dq_valid[g] = 0;
          if (cyc / 4 != deq_slot_cur) begin
            if (deq_slot_count == NumGroups) begin
              deq_full_slots++;
            end
            deq_slot_cur   = cyc / 4;
            deq_slot_count = 0;
          end
          deq_slot_count++;
        end
      end

      // Cells on the TX lanes
      group_out = '0;
      for (int l = 0; l < NumLanes; l++) begin
        if (tx_valid[l]) begin
          int   g;
          int   v;
          req_t req;
          g = int'(tx_cell[l].voq.om);
          check(!group_out[g], $sformatf("two cells of group %0d in one cycle", g));
          group_out[g] = 1;
          tx_cells++;
          last_tx_cyc = cyc;
          if (grp_q[g].size() == 0) begin
            check(0, $sformatf("cell on lane %0d with no request of group %0d", l, g));
          end else begin
            req = grp_q[g].pop_front();
            v   = voq_index(req.voq);
            check(
                tx_cell[l].voq == req.voq && int'(req.link) == l &&
                      tx_cell[l].discharge == req.discharge && tx_cell[l].target == req.target,
                $sformatf(
                "lane %0d voq %h, request order gives voq %h link %0d",
                l,
                tx_cell[l].voq,
                req.voq,
                req.link
                ));
            if (req.timed) begin
              check(
                  cyc <= deadline(req.acc_cyc), $sformatf(
                  "cell of voq %h accepted in cycle %0d delivered in %0d", req.voq, req.acc_cyc, cyc
                  ));
            end
            if (cyc > deadline(req.acc_cyc)) begin
              late_cells++;
            end
            if (voq_q[v].size() == 0) begin
              check(0, $sformatf("cell of empty model voq %h", req.voq));
            end else begin
              pkt_t pkt;
              int   idx;
              // Packets of one cycle's appends to one VOQ join in either order
              if (voq_pos[v] == 0 && voq_q[v].size() > 1 &&
                  voq_q[v][0].app_cyc == voq_q[v][1].app_cyc &&
                  tx_cell[l].data == cell_data(
                      voq_q[v][1].first_id
                  )) begin
                pkt         = voq_q[v][0];
                voq_q[v][0] = voq_q[v][1];
                voq_q[v][1] = pkt;
              end
              pkt = voq_q[v][0];
              idx = voq_pos[v];
              check(tx_cell[l].data == cell_data(pkt.first_id + idx
                    ) && int'(tx_cell[l].len) ==
                        ((idx == pkt.cells - 1) ? pkt.last_len : PayloadBytes) &&
                        tx_cell[l].sop == (idx == 0) && tx_cell[l].eop == (idx == pkt.cells - 1),
                    $sformatf(
                    "cell %0d of packet %0d of voq %h: data, len %0d, sop, eop wrong",
                    idx,
                    pkt.first_id,
                    req.voq,
                    tx_cell[l].len
                    ));
              voq_pos[v]++;
              if (voq_pos[v] == pkt.cells) begin
                void'(voq_q[v].pop_front());
                voq_pos[v] = 0;
                voq_pending[v] -= pkt.cells;
                buf_cells -= pkt.cells;
              end
            end
          end
        end
      end
    end

    // Next cycle's drive
    cyc++;
    for (int c = 0; c < NumChans; c++) begin
      bit may_start;
      // The next packet's first cell may be shown beside the previous end
      may_start = (ch_end_q[c].size() == 0) ||
          (wr_overlap && ch_end_q[c].size() == 1 && ch_end_shown[c]);
      if (!ch_busy[c] && wr_on && may_start && wr_left[c] != 0 &&
          ($urandom % 100) >= wr_gap_pct) begin
        if (new_packet(c, 0)) begin
          if (wr_left[c] > 0) wr_left[c]--;
        end else begin
          refused++;
        end
      end
      if (ch_end_q[c].size() != 0 && !ch_end_shown[c] && ($urandom % 100) >= wr_gap_pct) begin
        ch_end_shown[c] = 1;
      end
    end

    for (int g = 0; g < NumGroups; g++) begin
      longint   slot;
      mqv_voq_t voq;
      slot = cyc / 4;
      if (cyc % 4 == 0) begin
        dq_phase[g] = rd_phase3 ? 3 : $urandom % 4;
      end
      if (!dq_valid[g] && rd_groups[g]) begin
        if (rd_mode == 1 && !rd_burst[g] && dq_last_slot[g] != slot && cyc % 4 == dq_phase[g] &&
            ($urandom % 100) < rd_pct) begin
          if (pick_read_voq(g, voq)) begin
            dq_valid[g] = 1;
            dq_req[g] = '{
                voq: voq,
                link: link_id_t'(g),
                discharge: 0,
                target: target_t'($urandom),
                acc_cyc: 0,
                timed: timed
            };
            dq_last_slot[g] = slot;
            voq_avail[voq_index(voq)]--;
          end
        end else if ((rd_mode == 2 || rd_burst[g]) && rd_mode != 0 && pick_read_voq(g, voq)) begin
          dq_valid[g] = 1;
          dq_req[g] = '{
              voq: voq,
              link: link_id_t'(burst_link[g]),
              discharge: 1,
              target: target_t'($urandom),
              acc_cyc: 0,
              timed: timed
          };
          burst_link[g] = (burst_link[g] + 1) % NumLanes;
          voq_avail[voq_index(voq)]--;
        end
      end
    end

    drive();

    if (cyc > MaxCycles) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog: test ran past %0d cycles", MaxCycles);
    end
  end

  // Drive values change just after the edge
  task automatic drive();
    slot_start <= (cyc % 4 == 0);
    for (int c = 0; c < NumChans; c++) begin
      cell_valid[c] <= ch_busy[c] && cyc >= ch_due[c];
      icell[c]      <= (ch_busy[c] && cyc >= ch_due[c]) ? make_cell(ch_cur[c], ch_idx[c]) : '0;
      end_valid[c]  <= ch_end_q[c].size() != 0 && ch_end_shown[c];
      if (ch_end_q[c].size() != 0) begin
        pkt_end[c] <= '{
            commit: ch_end_q[c][0].commit,
            voq: ch_end_q[c][0].voq,
            slot: ch_end_q[c][0].slot
        };
      end else begin
        pkt_end[c] <= '0;
      end
    end
    for (int g = 0; g < NumGroups; g++) begin
      deq_valid[g] <= dq_valid[g];
      if (dq_valid[g]) begin
        deq[g] <= '{
            voq: dq_req[g].voq,
            link: dq_req[g].link,
            discharge: dq_req[g].discharge,
            target: dq_req[g].target
        };
      end else begin
        deq[g] <= '0;
      end
    end
  endtask

  // ==========================================================================
  // Test steps
  // ==========================================================================

  task automatic idle_knobs();
    wr_on        = 0;
    wr_voq_mode  = 0;
    wr_abort_pct = 10;
    wr_gap_pct   = 30;
    wr_max_cells = Cfg.MaxPktCells;
    wr_min_cells = 1;
    foreach (wr_left[c]) wr_left[c] = -1;
    wr_pace      = 0;
    wr_overlap   = 1;
    rd_mode      = 0;
    rd_pct       = 100;
    rd_phase3    = 0;
    rd_groups    = '1;
    rd_one_voq   = 0;
    rd_pref_on   = 0;
    rd_burst     = '0;
    timed        = 1;
  endtask

  function automatic bit writers_idle();
    for (int c = 0; c < NumChans; c++) begin
      if (ch_busy[c] || ch_end_q[c].size() != 0 || ch_commit_q[c].size() != 0) begin
        return 0;
      end
    end
    return 1;
  endfunction

  function automatic int cells_waiting();
    int total;
    total = 0;
    for (int v = 0; v < NumVoqs; v++) begin
      total += voq_avail[v];
    end
    for (int g = 0; g < NumGroups; g++) begin
      total += grp_q[g].size() + int'(dq_valid[g]);
    end
    return total;
  endfunction

  // Stop writing, read everything out, and check that every cell is free
  task automatic drain_all(input string name);
    int wait_cycles;
    @(negedge clk);
    wr_on       = 0;
    rd_mode     = 1;
    rd_one_voq  = 0;
    rd_groups   = '1;
    wait_cycles = 0;
    while ((!writers_idle() || cells_waiting() != 0) && wait_cycles < 60_000) begin
      @(negedge clk);
      wait_cycles++;
    end
    repeat (200) @(negedge clk);
    check(writers_idle() && cells_waiting() == 0, $sformatf("%s: drain did not finish", name));
    check(free_cells() == Cfg.IbufCells, $sformatf(
          "%s: %0d cells free after the drain", name, free_cells()));
    for (int v = 0; v < NumVoqs; v++) begin
      if (dut.u_voq.count_q[v] != '0 || voq_q[v].size() != 0) begin
        check(0, $sformatf("%s: voq %0d holds cells after the drain", name, v));
      end
    end
    rd_mode = 0;
    $display("%s: done at cycle %0d, %0d cells out, %0d late, %0d aborts, %0d full dequeue slots",
             name, cyc, tx_cells, late_cells, aborts, deq_full_slots);
  endtask

  // Eight dequeues in most slots while the buffer is loaded
  task automatic run_random(input string name, input int cycles, input int voq_mode,
                            input bit phase3);
    int full_before;
    @(negedge clk);
    wr_voq_mode = voq_mode;
    wr_on       = 1;
    rd_mode     = 1;
    rd_phase3   = phase3;
    full_before = deq_full_slots;
    repeat (cycles) @(negedge clk);
    check(deq_full_slots - full_before > cycles / 8, $sformatf(
          "%s: only %0d slots with eight dequeues", name, deq_full_slots - full_before));
    drain_all(name);
  endtask

  // One VOQ past 128, 256 and 1000 cells, then drained
  task automatic run_deep_voq();
    int v;
    int marks[3] = '{128, 256, 1000};
    int m;
    @(negedge clk);
    wr_voq_one   = mqv_voq_t'(8'hb5);
    v            = voq_index(wr_voq_one);
    wr_voq_mode  = 2;
    wr_abort_pct = 5;
    wr_on        = 1;
    m            = 0;
    while (m < 3 && cyc < MaxCycles) begin
      @(negedge clk);
      if (voq_avail[v] > marks[m]) begin
        check(int'(dut.u_voq.count_q[v]) == voq_avail[v], $sformatf(
              "deep voq holds %0d cells, model %0d", dut.u_voq.count_q[v], voq_avail[v]));
        $display("deep voq: %0d cells at cycle %0d", voq_avail[v], cyc);
        m++;
      end
    end
    wr_on = 0;
    while (!writers_idle()) @(negedge clk);
    @(negedge clk);
    check(int'(dut.u_voq.count_q[v]) == voq_avail[v] && voq_avail[v] > 1000, $sformatf(
          "deep voq stopped at %0d cells, model %0d", dut.u_voq.count_q[v], voq_avail[v]));

    // Drain at one request per cycle, then at one per slot
    rd_voq_one = wr_voq_one;
    rd_one_voq = 1;
    rd_groups  = '0;
    rd_groups[wr_voq_one.om] = 1;
    rd_mode    = 2;
    while (voq_avail[v] > 400) @(negedge clk);
    rd_mode = 1;
    while (voq_avail[v] > 0) @(negedge clk);
    repeat (20) @(negedge clk);
    check(dut.u_voq.count_q[v] == '0 && voq_q[v].size() == 0, "deep voq not empty after drain");
    idle_knobs();
    drain_all("deep voq");
  endtask

  // Writes pinned to one bank so that eight reads meet there
  task automatic fill_one_bank(input int bank, input int voqs[], input int cells);
    @(negedge clk);
    bank_forced = 1;
    force dut.bank_active = NumBanks'(1) << bank;
    for (int i = 0; i < voqs.size(); i++) begin
      int c;
      c = i % NumChans;
      while (ch_busy[c] || ch_end_q[c].size() != 0) @(negedge clk);
      wr_voq_one   = voq_of(voqs[i]);
      wr_voq_mode  = 2;
      wr_abort_pct = 0;
      check(new_packet(c, cells), "one bank: packet admitted");
      @(negedge clk);
    end
    while (!writers_idle()) @(negedge clk);
    repeat (4) @(negedge clk);
    release dut.bank_active;
    bank_forced = 0;
    for (int i = 0; i < voqs.size(); i++) begin
      check(int'(dut.u_voq.head_q[voqs[i]][IdxBits+:3]) == bank, $sformatf(
            "voq %0d head not in bank %0d", voqs[i], bank));
    end
  endtask

  task automatic run_one_bank();
    int   voqs  [] ;
    int   one   [] ;
    longint first;

    // Eight groups ask at phase 3 of one slot for cells all in bank 5
    idle_knobs();
    voqs = new[NumGroups];
    for (int g = 0; g < NumGroups; g++) begin
      voqs[g] = g * GroupVoqs + 4 * g % GroupVoqs + 1;
    end
    fill_one_bank(5, voqs, 1);
    while (cyc % 4 != 1) @(negedge clk);
    rd_mode   = 1;
    rd_phase3 = 1;
    rd_pct    = 100;
    first     = tx_cells;
    repeat (16) @(negedge clk);
    rd_mode = 0;
    check(tx_cells - first == NumGroups, $sformatf(
          "one bank, eight groups: %0d cells out", tx_cells - first));
    check(deq_full_slots > 0 || deq_slot_count == NumGroups, "eight requests in one slot");

    // One group, eight cells of one VOQ in bank 2, one request per cycle
    one    = new[1];
    one[0] = 3 * GroupVoqs + 17;
    fill_one_bank(2, one, 8);
    while (cyc % 4 != 3) @(negedge clk);
    rd_voq_one    = voq_of(one[0]);
    rd_one_voq    = 1;
    rd_groups     = '0;
    rd_groups[3]  = 1;
    rd_mode       = 2;
    first_deq_cyc = cyc + 1;
    first         = tx_cells;
    repeat (12) @(negedge clk);
    rd_mode = 0;
    check(tx_cells - first == 8, $sformatf("one bank, one VOQ: %0d cells out", tx_cells - first));
    check(last_tx_cyc - first_deq_cyc <= 8, $sformatf(
          "eight cells of one bank took %0d cycles", last_tx_cyc - first_deq_cyc));

    // Same again with all channels writing beside the reads
    fill_one_bank(6, voqs, 1);
    for (int g = 0; g < NumGroups; g++) begin
      rd_pref[g] = voqs[g];
    end
    rd_pref_on   = 1;
    wr_voq_mode  = 0;
    wr_abort_pct = 10;
    wr_gap_pct   = 0;
    wr_on        = 1;
    repeat (40) @(negedge clk);
    rd_one_voq = 0;
    rd_groups  = '1;
    rd_phase3  = 1;
    rd_mode    = 1;
    repeat (200) @(negedge clk);
    idle_knobs();
    drain_all("one bank");
  endtask

  // One group asks every cycle on all lanes while the others ask once per
  // slot on their own lanes, so requests meet on a lane. Deadlines are not
  // checked because a lane can only take one cell per cycle.
  task automatic run_mixed();
    longint first;
    @(negedge clk);
    wr_voq_mode = 0;
    wr_on       = 1;
    repeat (2000) @(negedge clk);
    timed       = 0;
    rd_burst    = '0;
    rd_burst[6] = 1;
    rd_mode     = 1;
    first       = tx_cells;
    repeat (4000) @(negedge clk);
    check(tx_cells - first > 4000, $sformatf("mixed: %0d cells out", tx_cells - first));
    rd_burst = '0;
    drain_all("mixed");
    idle_knobs();
  endtask

  // Reset in mid-traffic, with a cell shown through the reset
  task automatic run_reset();
    int hs_cycle;
    longint release_cyc;
    @(negedge clk);
    wr_voq_mode = 0;
    wr_gap_pct  = 0;
    wr_on       = 1;
    rd_mode     = 1;
    repeat (3000) @(negedge clk);
    check(free_cells() < Cfg.IbufCells - 100, "reset test: buffer busy before the reset");
    #2 rst_n = 1'b0;
    wr_on   = 0;
    rd_mode = 0;
    model_clear();
    repeat (4) @(negedge clk);

    // One-cell packet on channel 3, shown from inside the reset
    wr_voq_mode  = 2;
    wr_voq_one   = mqv_voq_t'(8'h6a);
    wr_abort_pct = 0;
    void'(new_packet(3, 1));
    repeat (3) @(negedge clk);
    check(ch_idx[3] == 0, "cell taken while in reset");
    #3 rst_n = 1'b1;
    release_cyc = cyc;
    hs_cycle = -1;
    for (int i = 0; i < 4; i++) begin
      @(posedge clk);
      #1;
      if (hs_cycle < 0 && !ch_busy[3]) begin
        hs_cycle = i;
      end
    end
    check(hs_cycle == 1, $sformatf(
          "first cell after reset taken in cycle %0d after release", hs_cycle));
    wr_abort_pct = 10;
    wr_gap_pct   = 30;
    while (!writers_idle()) @(negedge clk);
    rd_mode = 1;
    while (cells_waiting() != 0) @(negedge clk);
    repeat (10) @(negedge clk);
    check(free_cells() == Cfg.IbufCells, "reset test: buffer not empty after the first packet");
    check(release_cyc > 0, "reset test ran");
    run_random("after reset", 6000, 0, 0);
  endtask

  // ==========================================================================
  // Active set reference
  // ==========================================================================

  // The growth and shrink rule rewritten from the specification, fed with
  // the bank occupancy and the cell RAM accesses of the DUT
  int     ref_size;
  int     ref_held;
  int     ref_slot_acc;
  int     ref_hist     [       4];
  int     ref_shrink;
  int     ref_demand;
  int     ref_used     [NumBanks];
  int     wake_writes  [NumBanks];
  int     ref_mismatch;
  int     waking_cycles[NumBanks];
  int     set_max;
  int     set_min;
  longint en_cycles;
  longint en_total;
  longint load_writes;

  function automatic int size_floor();
    if (int'(pwr_cfg.bank_min) > NumBanks) return NumBanks;
    if (pwr_cfg.bank_min != 0) return int'(pwr_cfg.bank_min);
    return 1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_size     = NumBanks;
      ref_held     = 0;
      ref_slot_acc = 0;
      ref_shrink   = 0;
      ref_demand   = 0;
      foreach (ref_hist[k]) ref_hist[k] = 0;
      foreach (ref_used[b]) ref_used[b] = 0;
      foreach (wake_writes[b]) wake_writes[b] = 0;
      foreach (waking_cycles[b]) waking_cycles[b] = 0;
    end else begin
      int held_now;
      int acc_now;
      int rate;
      int fill;
      int demand_now;
      int grown;
      int fill_held;
      int open_set;
      int open_less;
      int awake_now;

      if (int'(dut.u_pwr.size_q) != ref_size) begin
        ref_mismatch++;
        check(0, $sformatf(
              "cycle %0d: active set %0d, reference %0d", cyc, dut.u_pwr.size_q, ref_size));
      end

      // Writes go only to awake banks of the set
      for (int b = 0; b < NumBanks; b++) begin
        if (dut.wr_v[b] && (b >= int'(dut.u_pwr.size_q) || dut.u_pwr.state_q[b] != 2'd0)) begin
          check(0, $sformatf("write to bank %0d outside the awake set", b));
        end
      end

      acc_now  = $countones(dut.cell_en);
      held_now = 0;
      for (int b = 0; b < ref_size; b++) held_now += int'(dut.bank_used[b]);
      rate = 0;
      foreach (ref_hist[k]) rate += ref_hist[k];
      fill = int'(pwr_cfg.bank_fill);

      // Channels with a cell offered or a packet open, groups that can pick
      demand_now = $countones(group_eligible);
      for (int c = 0; c < NumChans; c++) begin
        if (cell_valid[c] || dut.u_wr.chain_cells_q[c] != 0) demand_now++;
      end

      if (!pwr_cfg.bank_sleep) begin
        ref_size   = NumBanks;
        ref_shrink = 0;
      end else if (slot_start) begin
        // The fill counts no more cells than are credited
        fill_held = (int'(credited) < ref_held) ? int'(credited) : ref_held;
        // Banks of the set with at least 64 free cells
        open_set  = 0;
        open_less = 0;
        for (int b = 0; b < ref_size; b++) begin
          if (ref_used[b] <= BankCells - 64) begin
            open_set++;
            if (b < ref_size - 1) open_less++;
          end
        end
        grown = ref_size;
        if (fill_held >= ref_size * fill || rate > 8 * ref_size) grown = ref_size + 1;
        if (ref_size - open_set + (ref_demand + 1) / 2 > grown)
          grown = ref_size - open_set + (ref_demand + 1) / 2;
        if (size_floor() > grown) grown = size_floor();
        if (grown > NumBanks) grown = NumBanks;
        if (grown > ref_size) begin
          ref_size   = grown;
          ref_shrink = 0;
        end else if (ref_size > size_floor() && fill_held < (ref_size - 1) * fill - fill / 2 &&
                     rate <= 4 * (ref_size - 1) && ref_demand <= 2 * open_less) begin
          ref_shrink++;
          if (ref_shrink >= ((pwr_cfg.bank_hold == 0) ? 1 : int'(pwr_cfg.bank_hold))) begin
            ref_size--;
            ref_shrink = 0;
          end
        end else begin
          ref_shrink = 0;
        end
      end

      if (slot_start) begin
        for (int k = 3; k > 0; k--) ref_hist[k] = ref_hist[k-1];
        ref_hist[0]  = ref_slot_acc;
        ref_slot_acc = acc_now;
      end else begin
        ref_slot_acc += acc_now;
      end
      ref_held   = held_now;
      ref_demand = demand_now;
      for (int b = 0; b < NumBanks; b++) ref_used[b] = int'(dut.bank_used[b]);

      // A bank wakes in exactly BANK_WAKE cycles and sleeps only empty
      for (int b = 0; b < NumBanks; b++) begin
        if (dut.u_pwr.state_q[b] == 2'd2) begin
          waking_cycles[b]++;
        end else if (waking_cycles[b] != 0) begin
          check(waking_cycles[b] == int'(pwr_cfg.bank_wake), $sformatf(
                "bank %0d woke in %0d cycles, BANK_WAKE %0d", b, waking_cycles[b], pwr_cfg.bank_wake
                ));
          waking_cycles[b] = 0;
        end
        if (!bank_en[b] && dut.bank_used[b] != 0) begin
          check(0, $sformatf("bank %0d asleep with cells", b));
        end
      end

      // A cell offered and not written while a bank of the set wakes
      for (int b = 0; b < NumBanks; b++) begin
        if (b < int'(dut.u_pwr.size_q) && dut.u_pwr.state_q[b] == 2'd2 &&
            (cell_valid & ~cell_ready) != '0) begin
          held_cycles++;
          break;
        end
      end

      // While at most a quarter of the set is awake, an awake bank takes at
      // most two slots of writes
      awake_now = 0;
      for (int b = 0; b < int'(dut.u_pwr.size_q); b++) begin
        if (dut.u_pwr.state_q[b] == 2'd0) awake_now++;
      end
      for (int b = 0; b < NumBanks; b++) begin
        if (4 * awake_now > int'(dut.u_pwr.size_q)) begin
          wake_writes[b] = 0;
        end else if (dut.wr_v[b] && !bank_forced) begin
          wake_writes[b]++;
          check(wake_writes[b] <= 8, $sformatf(
                "bank %0d took %0d writes while %0d of %0d banks were awake", b, wake_writes[b],
                awake_now, dut.u_pwr.size_q));
        end
      end

      if (bank_wait) wait_events++;
      if (int'(dut.u_pwr.size_q) > set_max) set_max = int'(dut.u_pwr.size_q);
      if (int'(dut.u_pwr.size_q) < set_min) set_min = int'(dut.u_pwr.size_q);
      en_cycles += $countones(bank_en);
      en_total += NumBanks;
      load_writes += $countones(dut.wr_v);
    end
  end

  task automatic stats_clear();
    set_max     = 0;
    set_min     = NumBanks;
    en_cycles   = 0;
    en_total    = 0;
    load_writes = 0;
  endtask

  // Bank sleep: an idle buffer falls to one bank, light traffic keeps a
  // small set, heavy traffic wakes all banks, and every deadline holds
  task automatic run_bank_sleep();
    longint first;
    int     one   [];
    int     cells;

    idle_knobs();
    @(negedge clk);
    pwr_cfg            = MqvPwrCfgReset;
    pwr_cfg.bank_sleep = 1'b1;
    repeat (4 * (int'(pwr_cfg.bank_hold) + 2) * NumBanks) @(negedge clk);
    check(dut.u_pwr.size_q == 1 && bank_en == 8'h01 && bank_set == 3'd0, $sformatf(
          "idle buffer: set %0d, banks awake %b", dut.u_pwr.size_q, bank_en));

    // A held bank stays awake out of the set
    bank_hold = 8'h80;
    repeat (int'(pwr_cfg.bank_wake) + 4) @(negedge clk);
    check(bank_en == 8'h81, $sformatf("held bank 7: banks awake %b", bank_en));
    bank_hold = '0;
    repeat (4) @(negedge clk);
    check(bank_en == 8'h01, $sformatf("bank 7 released: banks awake %b", bank_en));

    // Eight cells of one VOQ held to bank 0 still leave within eight cycles
    one    = new[1];
    one[0] = 5 * GroupVoqs + 9;
    fill_one_bank(0, one, 8);
    check(dut.u_pwr.size_q == 1, "eight cells in bank 0 keep the idle set");
    while (cyc % 4 != 3) @(negedge clk);
    rd_voq_one    = voq_of(one[0]);
    rd_one_voq    = 1;
    rd_groups     = '0;
    rd_groups[5]  = 1;
    rd_mode       = 2;
    first_deq_cyc = cyc + 1;
    first         = tx_cells;
    repeat (12) @(negedge clk);
    rd_mode = 0;
    check(tx_cells - first == 8, $sformatf("one active bank: %0d cells out", tx_cells - first));
    check(last_tx_cyc - first_deq_cyc <= 8, $sformatf(
          "eight cells of the one active bank took %0d cycles", last_tx_cyc - first_deq_cyc));
    idle_knobs();

    // Cells of four groups that cannot pick ask for no bank, and the set
    // grows to two once the groups may pick
    one = new[4];
    foreach (one[k]) one[k] = (2 * k + 1) * GroupVoqs + 3;
    fill_one_bank(0, one, 1);
    repeat (4 * (int'(pwr_cfg.bank_hold) + 4)) @(negedge clk);
    check(dut.u_pwr.size_q == 1, "cells of four groups without a pick keep the idle set");
    rd_pct  = 0;
    rd_mode = 1;
    repeat (8) @(negedge clk);
    check(dut.u_pwr.size_q == 2, $sformatf(
          "four groups that may pick: set %0d, expected 2", dut.u_pwr.size_q));
    idle_knobs();
    drain_all("held cells of four groups");

    // Forty cells that wait for credits keep the idle set, and grow it by
    // fill once they are credited
    one = new[4];
    foreach (one[k]) one[k] = (2 * k) * GroupVoqs + 6;
    fill_one_bank(0, one, 10);
    repeat (4 * (int'(pwr_cfg.bank_hold) + 4)) @(negedge clk);
    check(dut.u_pwr.size_q == 1 && bank_en == 8'h01, $sformatf(
          "forty cells without credit: set %0d, banks awake %b", dut.u_pwr.size_q, bank_en));
    rd_pct  = 0;
    rd_mode = 1;
    repeat (4 * 6) @(negedge clk);
    check(dut.u_pwr.size_q == 4, $sformatf(
          "forty credited cells: set %0d, expected 4", dut.u_pwr.size_q));
    idle_knobs();
    drain_all("held cells without credit");

    // Light traffic
    stats_clear();
    @(negedge clk);
    wr_gap_pct    = 98;
    wr_max_cells  = 8;
    wr_pace       = 4;
    wr_on         = 1;
    rd_mode       = 1;
    last_wait_max = 0;
    repeat (20_000) @(negedge clk);
    drain_all("light traffic with bank sleep");
    $display(
        "light traffic: set %0d to %0d, %0.1f%% of bank-cycles enabled, %0d writes, last cell wait %0d",
        set_min, set_max, 100.0 * real'(en_cycles) / real'(en_total), load_writes, last_wait_max);
    check(set_min == 1, "light traffic keeps the idle set at times");
    check(real'(en_cycles) < 0.5 * real'(en_total), "light traffic keeps most banks asleep");
    idle_knobs();

    // Heavy traffic wakes every bank and keeps eight dequeues per slot
    stats_clear();
    wr_abort_pct = 10;
    run_random("heavy traffic with bank sleep", 12_000, 0, 0);
    check(set_max == NumBanks, $sformatf("heavy traffic: set reached %0d", set_max));
    idle_knobs();

    // The drained buffer falls back to one bank
    repeat (4 * (int'(pwr_cfg.bank_hold) + 2) * NumBanks) @(negedge clk);
    check(dut.u_pwr.size_q == 1 && bank_en == 8'h01, $sformatf(
          "after heavy traffic: set %0d, banks awake %b", dut.u_pwr.size_q, bank_en));

    // A quick wake and BANK_MIN of 3
    @(negedge clk);
    pwr_cfg.bank_wake = 6'd3;
    pwr_cfg.bank_min  = 4'd5;
    repeat (16) @(negedge clk);
    check(dut.u_pwr.size_q == 5 && bank_en == 8'h1F, $sformatf(
          "BANK_MIN 5: set %0d, banks awake %b", dut.u_pwr.size_q, bank_en));
    run_random("bank sleep, five banks at least", 6_000, 1, 1);

    // Turning bank sleep off wakes every bank
    @(negedge clk);
    pwr_cfg.bank_sleep = 1'b0;
    repeat (int'(pwr_cfg.bank_wake) + 4) @(negedge clk);
    check(dut.u_pwr.size_q == NumBanks && bank_en == '1, $sformatf(
          "bank sleep off: set %0d, banks awake %b", dut.u_pwr.size_q, bank_en));
    check(ref_mismatch == 0, $sformatf(
          "%0d cycles with the active set off the reference", ref_mismatch));
    pwr_cfg = MqvPwrCfgReset;
    cells   = 0;
  endtask

  // Eight channels start packets of 1 to 12 cells in one cycle at the host
  // rate into the one-bank idle set. Cells wait at the channels while the
  // added banks wake, every channel stalls behind its three-cell buffer, and
  // no cell waits longer than the bound of the wake.
  task automatic run_burst_idle_set();
    longint start;
    longint grown_cyc;
    int     sizes     [4] = '{1, 2, 5, 12};

    idle_knobs();
    @(negedge clk);
    pwr_cfg            = MqvPwrCfgReset;
    pwr_cfg.bank_sleep = 1'b1;
    repeat (4 * (int'(pwr_cfg.bank_hold) + 2) * NumBanks) @(negedge clk);
    check(dut.u_pwr.size_q == 1 && bank_en == 8'h01, $sformatf(
          "burst: idle set %0d, banks awake %b", dut.u_pwr.size_q, bank_en));

    for (int round = 0; round < 2; round++) begin
      stats_clear();
      last_wait_max = 0;
      cell_wait_max = 0;
      held_cycles   = 0;
      wait_events   = 0;
      wr_pace       = 4;
      wr_abort_pct  = 0;
      wr_voq_mode   = 2;
      // The second round reads bank 0 in the same slots
      if (round == 1) begin
        rd_mode = 1;
        rd_pct  = 100;
      end
      while (cyc % 4 != 2) @(negedge clk);
      start = cyc;
      for (int c = 0; c < NumChans; c++) begin
        wr_voq_one = voq_of((c * GroupVoqs + 5 * c + 3 + round) % NumVoqs);
        check(new_packet(c, sizes[(c+round)%4]), "burst: packet admitted");
      end
      wr_voq_mode = 0;

      grown_cyc   = 0;
      while (!writers_idle() && cyc < start + 400) begin
        @(negedge clk);
        if (grown_cyc == 0 && dut.u_pwr.size_q > 1) grown_cyc = cyc;
      end
      check(writers_idle(), "burst: packets not written");
      check(set_max >= 4, $sformatf("burst: set grew to %0d, eight channels ask for 4", set_max));
      check(grown_cyc != 0 && grown_cyc - start <= 4 + int'(wr_pace) + 4, $sformatf(
            "burst: set grew %0d cycles after the burst", grown_cyc - start));
      check(held_cycles > 0, "burst: no cell waited for a waking bank");
      check(wait_events == held_cycles, $sformatf(
            "burst: bank wait event in %0d cycles, cells held in %0d", wait_events, held_cycles));
      check(last_wait_max <= int'(pwr_cfg.bank_wake) + BurstWaitCycles, $sformatf(
            "burst: a packet end waited %0d cycles for its last cell, bound %0d",
            last_wait_max,
            int'(pwr_cfg.bank_wake) + BurstWaitCycles
            ));
      $display(
          "burst %0d into the idle set: set grew in cycle %0d to %0d, cells held in %0d cycles, waited %0d at most, last cells %0d",
          round, grown_cyc - start, set_max, held_cycles, cell_wait_max, last_wait_max);
      idle_knobs();
      drain_all("burst into the idle set");
    end
    pwr_cfg = MqvPwrCfgReset;
  endtask

  // A set of two banks gathers the cells of one channel in bank 0 while no
  // read meets them there
  task automatic run_gather();
    idle_knobs();
    @(negedge clk);
    pwr_cfg            = MqvPwrCfgReset;
    pwr_cfg.bank_sleep = 1'b1;
    pwr_cfg.bank_min   = 4'd2;
    repeat (4 * (int'(pwr_cfg.bank_hold) + 2) * NumBanks) @(negedge clk);
    check(dut.u_pwr.size_q == 2 && bank_en == 8'h03, $sformatf(
          "gather: set %0d, banks awake %b", dut.u_pwr.size_q, bank_en));
    for (int k = 0; k < 6; k++) begin
      while (!writers_idle()) @(negedge clk);
      wr_voq_one   = voq_of(3 * GroupVoqs + k);
      wr_voq_mode  = 2;
      wr_abort_pct = 0;
      check(new_packet(0, 4), "gather: packet admitted");
      @(negedge clk);
    end
    wr_voq_mode = 0;
    while (!writers_idle()) @(negedge clk);
    repeat (4) @(negedge clk);
    check(dut.bank_used[0] == 24 && dut.bank_used[1] == 0, $sformatf(
          "gather: %0d cells in bank 0 and %0d in bank 1, expected 24 and 0",
          dut.bank_used[0], dut.bank_used[1]));
    idle_knobs();
    drain_all("gather");
    pwr_cfg = MqvPwrCfgReset;
  endtask

  // Bank sleep switched off with cells gathered under it, then more cells
  // written awake. Both groups are read out in full.
  task automatic run_sleep_switch();
    int slept_voq;
    int awake_voq;
    int waited;

    idle_knobs();
    @(negedge clk);
    pwr_cfg = MqvPwrCfgReset;
    @(negedge clk);
    pwr_cfg.bank_sleep = 1'b1;
    @(negedge clk);

    // Group 2 gathers cells under bank sleep, some of them aborted
    slept_voq    = 2 * GroupVoqs + 5;
    awake_voq    = 5 * GroupVoqs + 9;
    wr_voq_one   = voq_of(slept_voq);
    wr_voq_mode  = 2;
    wr_abort_pct = 25;
    wr_on        = 1;
    repeat (300) @(negedge clk);
    wr_on = 0;
    while (!writers_idle()) @(negedge clk);
    pwr_cfg.bank_sleep = 1'b0;
    repeat (4) @(negedge clk);
    check(voq_avail[slept_voq] > 20, $sformatf(
          "sleep switch: %0d cells written under bank sleep", voq_avail[slept_voq]));

    // Group 5 gathers cells with bank sleep off
    wr_voq_one   = voq_of(awake_voq);
    wr_abort_pct = 0;
    wr_on        = 1;
    repeat (200) @(negedge clk);
    wr_on = 0;
    while (!writers_idle()) @(negedge clk);

    // Group 2 is read out first
    rd_mode   = 1;
    rd_groups = 8'b0000_0100;
    waited    = 0;
    while ((voq_avail[slept_voq] != 0 || grp_q[2].size() != 0 || dq_valid[2]) && waited < 20_000)
    begin
      @(negedge clk);
      waited++;
    end
    repeat (8) @(negedge clk);
    check(voq_avail[slept_voq] == 0 && voq_avail[awake_voq] > 20, $sformatf(
          "sleep switch: %0d cells of group 2 left after %0d cycles, %0d of group 5 held",
          voq_avail[slept_voq], waited, voq_avail[awake_voq]));
    drain_all("sleep switch");
    idle_knobs();
  endtask

  // Longest run of cycles in which a channel offered a cell that was not taken
  longint stall_run[NumChans];
  longint stall_max;

  always @(posedge clk) begin
    for (int c = 0; c < NumChans; c++) begin
      if (rst_n && cell_valid[c] && !cell_ready[c]) begin
        stall_run[c]++;
      end else begin
        stall_run[c] = 0;
      end
      if (stall_run[c] > stall_max) stall_max = stall_run[c];
    end
  end

  // Every channel writes at the host rate for groups that never pick, so the
  // cells fill the set while the channel and fill measures stay flat. The
  // set must grow until admission refuses, and no channel may stall longer
  // than the wake of a bank.
  task automatic run_no_grant();
    longint start;
    int     last_refused;

    idle_knobs();
    @(negedge clk);
    pwr_cfg            = MqvPwrCfgReset;
    pwr_cfg.bank_sleep = 1'b1;
    pwr_cfg.bank_wake  = 6'd7;
    repeat (4 * (int'(pwr_cfg.bank_hold) + 2) * NumBanks) @(negedge clk);
    stats_clear();
    last_wait_max = 0;
    stall_max     = 0;
    refused       = 0;
    wr_abort_pct  = 0;
    wr_gap_pct    = 0;
    wr_pace       = 4;
    wr_on         = 1;
    start         = cyc;
    while (refused < 8 * NumChans && cyc < start + 12_000) @(negedge clk);
    last_refused = refused;
    wr_on        = 0;
    while (!writers_idle() && cyc < start + 14_000) @(negedge clk);
    $display(
        "no grants: %0d cells held after %0d cycles, set %0d, %0d refusals, channel stall %0d, last cell wait %0d",
        buf_cells, cyc - start, set_max, last_refused, stall_max, last_wait_max);
    check(writers_idle(), "no grants: accepted packets not written");
    check(last_refused >= 8 * NumChans, $sformatf(
          "no grants: admission refused %0d packets with %0d cells held", last_refused, buf_cells));
    check(last_wait_max <= int'(pwr_cfg.bank_wake) + BurstWaitCycles, $sformatf(
          "no grants: a packet end waited %0d cycles for its last cell, bound %0d",
          last_wait_max, int'(pwr_cfg.bank_wake) + BurstWaitCycles));
    check(stall_max <= int'(pwr_cfg.bank_wake) + BurstWaitCycles, $sformatf(
          "no grants: a channel offered one cell for %0d cycles", stall_max));
    check(set_max == NumBanks, $sformatf("no grants: set reached %0d", set_max));
    idle_knobs();
    drain_all("no grants");
    pwr_cfg = MqvPwrCfgReset;
  endtask

  // Rounds of 60 packets of 2 to 8 cells on every channel into the idle set
  // with a slow wake, read at phase 3 by every group. The cells written
  // while the added banks wake are read by all groups at once, and every
  // read must meet its deadline.
  task automatic run_burst_rounds();
    int late_before;

    idle_knobs();
    @(negedge clk);
    pwr_cfg            = MqvPwrCfgReset;
    pwr_cfg.bank_sleep = 1'b1;
    pwr_cfg.bank_min   = 4'd1;
    pwr_cfg.bank_fill  = 6'd22;
    pwr_cfg.bank_hold  = 8'd13;
    pwr_cfg.bank_wake  = 6'd41;
    late_before        = late_cells;
    for (int round = 0; round < 6; round++) begin
      repeat (4 * (int'(pwr_cfg.bank_hold) + 2) * NumBanks) @(negedge clk);
      check(dut.u_pwr.size_q == 1, $sformatf("burst round %0d: idle set %0d", round,
                                             dut.u_pwr.size_q));
      while (cyc % 4 != 1) @(negedge clk);
      foreach (wr_left[c]) wr_left[c] = 60;
      wr_abort_pct = 0;
      wr_gap_pct   = 0;
      wr_min_cells = 2;
      wr_max_cells = 8;
      wr_pace      = 4;
      wr_on        = 1;
      rd_mode      = 1;
      rd_phase3    = 1;
      rd_pct       = 100;
      while (wr_left.sum() != 0) @(negedge clk);
      drain_all($sformatf("burst round %0d", round));
      idle_knobs();
    end
    check(late_cells == late_before, $sformatf("burst rounds: %0d cells missed their slot",
                                               late_cells - late_before));
    pwr_cfg = MqvPwrCfgReset;
  endtask

  // Slot starts seen since reset, which the load periods of 256 slots count
  longint load_slots;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) load_slots <= 0;
    else if (slot_start) load_slots <= load_slots + 1;
  end

  // Load measured over 256 slots
  task automatic run_load();
    longint writes;
    idle_knobs();
    @(negedge clk);
    while (load_slots % 256 != 255 || cyc % 4 != 3) @(negedge clk);
    stats_clear();
    wr_gap_pct = 80;
    wr_on      = 1;
    rd_mode    = 1;
    repeat (4 * 256) @(negedge clk);
    writes = load_writes;
    repeat (8) @(negedge clk);
    check(int'(load) == ((writes > 2047) ? 2047 : writes), $sformatf(
          "load %0d, %0d cells written in the period", load, writes));
    drain_all("load");
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    passed       = 0;
    failed       = 0;
    cyc          = 0;
    next_id      = 1;
    deq_slot_cur = -1;
    for (int g = 0; g < NumGroups; g++) begin
      burst_link[g] = 0;
    end
    idle_knobs();
    model_clear();
    pwr_cfg      = MqvPwrCfgReset;
    bank_hold    = '0;
    ref_mismatch = 0;
    bank_forced  = 0;
    stats_clear();
    // A real falling edge, so the flops reset before the first clock edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Random traffic over all VOQs, then over a few VOQs that often run dry
    run_random("random", 20_000, 0, 0);
    wr_abort_pct = 20;
    wr_max_cells = 6;
    run_random("few voqs", 12_000, 1, 1);
    idle_knobs();

    run_deep_voq();
    run_one_bank();
    run_mixed();
    run_reset();
    run_bank_sleep();
    run_burst_idle_set();
    run_gather();
    run_sleep_switch();
    run_no_grant();
    run_burst_rounds();
    run_load();

    check(late_cells == 0, $sformatf("%0d cells missed their slot", late_cells));
    $display("%0d cells, %0d enqueue events, %0d aborts, %0d full dequeue slots", tx_cells,
             enq_events, aborts, deq_full_slots);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_mqv_ibm failed");
    end
    $finish;
  end

endmodule
