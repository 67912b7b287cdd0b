// ============================================================================
// tb_mqv_segmenter.sv : segmenter realignment, drops and reset
// ============================================================================

`timescale 1ns / 1ps

module tb_mqv_segmenter;
  import mqv_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int MaxPkts = 16384;
  localparam int MemBytes = 8 * 1024 * 1024;
  localparam int CellLimit = 40;
  localparam int WatchdogCycles = 20_000_000;
  localparam int StallLimit = 20_000;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_ni = 1'b1;

  always #1.302 clk = ~clk;

  // Run flag of the host ingress, set at the first edge after the release
  logic run = 1'b0;

  always @(posedge clk or negedge rst_ni) begin
    run <= rst_ni;
  end

  slot_t               slot_q = '0;
  mqv_axis_req_t       axis_req;
  mqv_axis_rsp_t       axis_rsp;
  mqv_voq_t            lookup_voq;
  logic                admit;
  logic                cell_valid;
  logic                cell_ready;
  mqv_icell_t          out_cell;
  logic                end_req;
  logic                end_hold;
  logic                end_grant;
  logic                end_valid;
  logic                end_ready;
  mqv_pkt_end_t        pkt_end;
  mqv_voq_t            open_voq;
  logic          [5:0] open_cells;
  logic                commit_valid;
  mqv_voq_t            commit_voq;
  logic          [5:0] commit_cells;
  logic                ev_pkt_in;
  logic                ev_drop_admit;
  logic                ev_drop_tkeep;
  logic                ev_drop_oversize;

  mqv_segmenter u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_ni),
      .run_i             (run),
      .slot_i            (slot_q),
      .axis_req_i        (axis_req),
      .axis_rsp_o        (axis_rsp),
      .lookup_voq_o      (lookup_voq),
      .admit_i           (admit),
      .cell_valid_o      (cell_valid),
      .cell_ready_i      (cell_ready),
      .cell_o            (out_cell),
      .end_req_o         (end_req),
      .end_hold_o        (end_hold),
      .end_grant_i       (end_grant),
      .end_valid_o       (end_valid),
      .end_ready_i       (end_ready),
      .end_o             (pkt_end),
      .open_voq_o        (open_voq),
      .open_cells_o      (open_cells),
      .commit_valid_o    (commit_valid),
      .commit_voq_o      (commit_voq),
      .commit_cells_o    (commit_cells),
      .ev_pkt_in_o       (ev_pkt_in),
      .ev_drop_admit_o   (ev_drop_admit),
      .ev_drop_tkeep_o   (ev_drop_tkeep),
      .ev_drop_oversize_o(ev_drop_oversize)
  );

  // ==========================================================================
  // Scoreboard state
  // ==========================================================================

  int               passed = 0;
  int               failed = 0;
  longint           cycle = 0;

  int               pkt_len          [ MaxPkts];
  mqv_voq_t         pkt_voq          [ MaxPkts];
  int               pkt_err_beat     [ MaxPkts];
  int               pkt_base         [ MaxPkts];
  logic             pkt_admit        [ MaxPkts];
  int               pkt_slot         [ MaxPkts];
  longint           pkt_last_cell    [ MaxPkts];
  int               pkt_cells_seen   [ MaxPkts];
  logic     [  7:0] mem              [MemBytes];
  int               num_pkts = 0;
  int               mem_ptr = 0;

  logic     [255:0] admit_table = '1;

  typedef struct {
    int pkt;
    int idx;
  } cell_ref_t;

  cell_ref_t exp_cells             [$];
  int        exp_ends              [$];

  int        exp_pkt_in = 0;
  int        exp_drop_admit = 0;
  int        exp_drop_tkeep = 0;
  int        exp_drop_oversize = 0;
  int        got_pkt_in = 0;
  int        got_drop_admit = 0;
  int        got_drop_tkeep = 0;
  int        got_drop_oversize = 0;

  int        offset_seen           [4];
  int        two_cell_beats = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("FAIL at cycle %0d: %s", cycle, what);
      end
    end
  endtask

  // ==========================================================================
  // Reference model
  // ==========================================================================

  function automatic int beats_of(input int p);
    return (pkt_len[p] + 63) / 64;
  endfunction

  // Cells the segmenter must hand over for a packet
  function automatic int cells_made(input int p);
    if (!pkt_admit[p]) begin
      return 0;
    end
    if (pkt_err_beat[p] >= 0) begin
      return (64 * pkt_err_beat[p]) / 240;
    end
    if (pkt_len[p] > 9600) begin
      return (64 * 150) / 240;
    end
    return (pkt_len[p] + 239) / 240;
  endfunction

  function automatic bit pkt_commits(input int p);
    return pkt_admit[p] && pkt_err_beat[p] < 0 && pkt_len[p] <= 9600;
  endfunction

  function automatic bit pkt_has_end(input int p);
    return pkt_commits(p) || (cells_made(p) > 0);
  endfunction

  function automatic logic [PayloadBits-1:0] cell_bytes(input int p, input int c);
    logic [PayloadBits-1:0] data;
    data = '0;
    for (int b = 0; b < 240; b++) begin
      if (240 * c + b < pkt_len[p]) begin
        data[8*b+:8] = mem[pkt_base[p]+240*c+b];
      end
    end
    return data;
  endfunction

  function automatic int cell_len(input int p, input int c);
    int rest;
    rest = pkt_len[p] - 240 * c;
    return rest > 240 ? 240 : rest;
  endfunction

  // Expectations are queued when the first beat of a packet is accepted
  task automatic expect_packet(input int p);
    int n;
    n = cells_made(p);
    for (int c = 0; c < n; c++) begin
      exp_cells.push_back('{pkt: p, idx: c});
    end
    if (pkt_has_end(p)) begin
      exp_ends.push_back(p);
    end
    if (!pkt_admit[p]) begin
      exp_drop_admit++;
    end else if (pkt_err_beat[p] >= 0) begin
      exp_drop_tkeep++;
    end else if (pkt_len[p] > 9600) begin
      exp_drop_oversize++;
    end else begin
      exp_pkt_in++;
    end
    pkt_cells_seen[p] = 0;
    pkt_last_cell[p]  = -1;
  endtask

  // ==========================================================================
  // Packet generation
  // ==========================================================================

  function automatic void add_packet(input int len, input int err_beat, input mqv_voq_t voq);
    int p;
    p = num_pkts;
    if (p >= MaxPkts || mem_ptr + len > MemBytes) begin
      $fatal(1, "packet store full");
    end
    pkt_len[p]      = len;
    pkt_voq[p]      = voq;
    pkt_err_beat[p] = err_beat;
    pkt_base[p]     = mem_ptr;
    pkt_admit[p]    = admit_table[voq];
    for (int b = 0; b < len; b++) begin
      mem[mem_ptr+b] = 8'($urandom);
    end
    mem_ptr += len;
    num_pkts += 1;
  endfunction

  function automatic mqv_voq_t random_voq();
    return mqv_voq_t'($urandom);
  endfunction

  // Random error beat: none, a hole in a middle beat, or a bad last beat
  function automatic int random_error(input int len, input int percent);
    int nb;
    nb = (len + 63) / 64;
    if (int'($urandom % 100) >= percent) begin
      return -1;
    end
    if (nb > 1 && ($urandom % 2) == 0) begin
      return int'($urandom % (nb - 1));
    end
    return nb - 1;
  endfunction

  // ==========================================================================
  // Host driver
  // ==========================================================================

  int drv_pkt = 0;
  int drv_beat = 0;
  bit drv_busy = 1'b0;
  int gap_percent = 0;
  bit count_stalls = 1'b0;
  int stalls = 0;
  bit reset_hold = 1'b0;
  int first_after_reset = -1;
  longint release_cycle = 0;
  int held_taken = 0;

  task automatic present_beat(input int p, input int b);
    logic [BeatBits-1:0] data;
    logic [        63:0] keep;
    int                  nb;
    int                  nlast;
    nb    = beats_of(p);
    nlast = pkt_len[p] - 64 * (nb - 1);
    for (int i = 0; i < 64; i++) begin
      if (64 * b + i < pkt_len[p]) begin
        data[8*i+:8] = mem[pkt_base[p]+64*b+i];
        keep[i]      = 1'b1;
      end else begin
        data[8*i+:8] = 8'($urandom);
        keep[i]      = 1'b0;
      end
    end
    if (pkt_err_beat[p] == b) begin
      if (b < nb - 1) begin
        keep[$urandom%64] = 1'b0;
      end else if (($urandom % 3) == 0) begin
        keep = '0;
      end else if (nlast >= 2) begin
        keep[$urandom%(nlast-1)] = 1'b0;
      end else begin
        keep[5] = 1'b1;
      end
    end
    axis_req.tvalid <= 1'b1;
    axis_req.tdata  <= data;
    axis_req.tkeep  <= keep;
    axis_req.tlast  <= (b == nb - 1);
    axis_req.tdest  <= (b == 0) ? {pkt_voq[p].om, pkt_voq[p].port} : 6'($urandom);
    axis_req.tuser  <= (b == 0) ? pkt_voq[p].cls : 2'($urandom);
    axis_req.tid    <= 3'($urandom);
  endtask

  initial begin
    axis_req = '0;
  end

  always @(posedge clk) begin
    cycle  <= cycle + 1;
    slot_q <= slot_q + 1'b1;
    if (!rst_ni) begin
      // A packet cut by reset is abandoned and the next one waits at the port
      if (!reset_hold) begin
        reset_hold <= 1'b1;
        if (drv_busy && drv_beat != 0) begin
          drv_pkt  = drv_pkt + 1;
          drv_beat = 0;
        end
        if (drv_pkt < num_pkts) begin
          drv_busy = 1'b1;
          present_beat(drv_pkt, 0);
          first_after_reset <= drv_pkt;
        end else begin
          drv_busy = 1'b0;
          axis_req.tvalid <= 1'b0;
        end
      end
    end else begin
      reset_hold <= 1'b0;
      if (axis_req.tvalid && axis_rsp.tready) begin
        if (drv_beat == 0) begin
          expect_packet(drv_pkt);
          if (drv_pkt == first_after_reset) begin
            check(cycle - release_cycle <= 2, "first beat after reset not taken at once");
            check(cycle == release_cycle + 1, $sformatf(
                  "beat held through reset taken %0d edges late", cycle - release_cycle - 1));
            held_taken++;
            first_after_reset <= -1;
          end
        end
        if (axis_req.tlast) begin
          pkt_slot[drv_pkt] = int'(slot_q[6:0]);
          drv_pkt = drv_pkt + 1;
          drv_beat = 0;
          drv_busy = 1'b0;
        end else begin
          drv_beat = drv_beat + 1;
        end
      end
      if (count_stalls && axis_req.tvalid && !axis_rsp.tready) begin
        stalls <= stalls + 1;
      end
      if (!(axis_req.tvalid && !axis_rsp.tready)) begin
        if (drv_pkt < num_pkts && int'($urandom % 100) >= gap_percent) begin
          drv_busy = 1'b1;
          present_beat(drv_pkt, drv_beat);
        end else begin
          axis_req.tvalid <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Receiver with backpressure
  // ==========================================================================

  int   cell_ready_percent = 100;
  int   end_ready_percent = 100;
  int   grant_percent = 100;
  logic cell_ready_raw = 1'b0;
  logic grant_enable = 1'b0;

  always @(negedge clk) begin
    cell_ready_raw <= int'($urandom % 100) < cell_ready_percent;
    end_ready      <= int'($urandom % 100) < end_ready_percent;
    grant_enable   <= int'($urandom % 100) < grant_percent;
  end

  // The receiver never takes a cell while an end ahead of it is refused
  assign cell_ready = cell_ready_raw && !(end_valid && !end_ready);
  assign end_grant  = end_req && grant_enable;
  assign admit      = admit_table[lookup_voq];

  // ==========================================================================
  // Checkers
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_ni) begin
      check(!axis_rsp.tready && !cell_valid && !end_valid, "outputs active in reset");
      exp_cells.delete();
      exp_ends.delete();
      exp_pkt_in        = 0;
      exp_drop_admit    = 0;
      exp_drop_tkeep    = 0;
      exp_drop_oversize = 0;
      got_pkt_in        = 0;
      got_drop_admit    = 0;
      got_drop_tkeep    = 0;
      got_drop_oversize = 0;
    end else begin
      got_pkt_in += int'(ev_pkt_in);
      got_drop_admit += int'(ev_drop_admit);
      got_drop_tkeep += int'(ev_drop_tkeep);
      got_drop_oversize += int'(ev_drop_oversize);

      if (end_valid && end_ready) begin
        if (exp_ends.size() == 0) begin
          check(1'b0, "unexpected end");
        end else begin
          automatic int p = exp_ends.pop_front();
          check(pkt_end.commit == pkt_commits(p), $sformatf("end commit of packet %0d", p));
          check(pkt_end.voq == pkt_voq[p], $sformatf("end voq of packet %0d", p));
          if (pkt_commits(p)) begin
            check(int'(pkt_end.slot) == pkt_slot[p], $sformatf("end slot of packet %0d", p));
          end
          check(pkt_cells_seen[p] == cells_made(p) && pkt_last_cell[p] < cycle, $sformatf(
                "end of packet %0d ahead of its cells", p));
          if (commit_valid) begin
            check(pkt_end.commit && commit_voq == pkt_voq[p] && int'(commit_cells) == cells_made(p),
                  $sformatf("commit record of packet %0d", p));
          end else begin
            check(!pkt_end.commit, $sformatf("missing commit record of packet %0d", p));
          end
        end
      end else begin
        check(!commit_valid, "commit record without an end");
      end

      if (cell_valid && cell_ready) begin
        if (exp_cells.size() == 0) begin
          check(1'b0, "unexpected cell");
        end else begin
          automatic cell_ref_t ref_cell = exp_cells.pop_front();
          automatic int p = ref_cell.pkt;
          automatic int c = ref_cell.idx;
          automatic bit last_cell = pkt_commits(p) && (c == cells_made(p) - 1);
          check(out_cell.data == cell_bytes(p, c), $sformatf("data of packet %0d cell %0d", p, c));
          check(int'(out_cell.len) == cell_len(p, c), $sformatf("len of packet %0d cell %0d", p, c
                ));
          check(out_cell.sop == (c == 0), $sformatf("sop of packet %0d cell %0d", p, c));
          check(out_cell.eop == last_cell, $sformatf("eop of packet %0d cell %0d", p, c));
          if (c == 0) begin
            check(exp_ends.size() == 0 || exp_ends[0] >= p, $sformatf(
                  "packet %0d started before the end ahead of it", p));
          end
          pkt_cells_seen[p]++;
          pkt_last_cell[p] = cycle;
          offset_seen[c%4]++;
          if (last_cell && c > 0 && ((pkt_len[p] - 1) / 64) == ((240 * c - 1) / 64)) begin
            two_cell_beats++;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  task automatic wait_drain(input string phase);
    longint start;
    start = cycle;
    while (drv_pkt < num_pkts || axis_req.tvalid || exp_cells.size() != 0 || exp_ends.size() != 0) begin
      @(posedge clk);
      if (cycle - start > 4_000_000) begin
        check(1'b0, {phase, ": traffic did not drain"});
        return;
      end
    end
    repeat (8) @(posedge clk);
    check(got_pkt_in == exp_pkt_in, $sformatf(
          "%s: pkt_in %0d, expected %0d", phase, got_pkt_in, exp_pkt_in));
    check(got_drop_admit == exp_drop_admit, $sformatf(
          "%s: drop_admit %0d, expected %0d", phase, got_drop_admit, exp_drop_admit));
    check(got_drop_tkeep == exp_drop_tkeep, $sformatf(
          "%s: drop_tkeep %0d, expected %0d", phase, got_drop_tkeep, exp_drop_tkeep));
    check(got_drop_oversize == exp_drop_oversize, $sformatf(
          "%s: drop_oversize %0d, expected %0d", phase, got_drop_oversize, exp_drop_oversize));
    $display("%s: %0d packets done at cycle %0d, %0d passed, %0d failed", phase, num_pkts, cycle,
             passed, failed);
  endtask

  task automatic set_load(input int cell_pct, input int end_pct, input int grant_pct,
                          input int gap_pct);
    cell_ready_percent = cell_pct;
    end_ready_percent  = end_pct;
    grant_percent      = grant_pct;
    gap_percent        = gap_pct;
  endtask

  task automatic pulse_reset(input int cycles);
    @(negedge clk);
    rst_ni = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_ni = 1'b1;
    release_cycle = cycle;
  endtask

  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 32'd20261220;
    end
    void'($urandom(seed));
    #0.1 rst_ni = 1'b0;
    set_load(100, 100, 100, 0);
    repeat (5) @(posedge clk);
    @(negedge clk) rst_ni = 1'b1;
    repeat (3) @(posedge clk);

    // Every length at full rate, all admitted, no backpressure
    for (int len = 1; len <= 1000; len++) begin
      add_packet(len, -1, random_voq());
    end
    add_packet(9600, -1, random_voq());
    add_packet(9601, -1, random_voq());
    add_packet(1, -1, random_voq());
    stalls       = 0;
    count_stalls = 1'b1;
    wait_drain("full rate");
    count_stalls = 1'b0;
    check(stalls == 0, $sformatf("full rate: tready fell %0d times", stalls));

    // Drops at full rate must not lower tready
    for (int v = 0; v < 256; v++) begin
      admit_table[v] = ($urandom % 100) < 80;
    end
    for (int n = 0; n < 1500; n++) begin
      automatic int len = 1 + int'($urandom % 1000);
      add_packet(len, random_error(len, 10), random_voq());
    end
    stalls       = 0;
    count_stalls = 1'b1;
    wait_drain("full rate with drops");
    count_stalls = 1'b0;
    check(stalls == 0, $sformatf("full rate with drops: tready fell %0d times", stalls));

    // Every length again under backpressure
    set_load(55, 60, 70, 20);
    for (int len = 1000; len >= 1; len--) begin
      add_packet(len, random_error(len, 8), random_voq());
    end
    for (int n = 0; n < 1000; n++) begin
      automatic int len = 1 + int'($urandom % 1000);
      add_packet(len, random_error(len, 8), random_voq());
    end
    wait_drain("backpressure");

    // Largest packets and the oversize boundary
    set_load(40, 50, 50, 10);
    admit_table = '1;
    add_packet(9600, -1, random_voq());
    add_packet(9601, -1, random_voq());
    add_packet(9599, -1, random_voq());
    add_packet(9361, -1, random_voq());
    add_packet(9360, -1, random_voq());
    add_packet(9664, -1, random_voq());
    add_packet(9600, 149, random_voq());
    add_packet(9601, 150, random_voq());
    add_packet(12000, -1, random_voq());
    add_packet(64, -1, random_voq());
    wait_drain("large packets");

    // Reset in mid-traffic, with a beat waiting at the port when it ends
    for (int v = 0; v < 256; v++) begin
      admit_table[v] = ($urandom % 100) < 85;
    end
    set_load(60, 70, 70, 15);
    for (int r = 0; r < 4; r++) begin
      for (int n = 0; n < 300; n++) begin
        automatic int len = 1 + int'($urandom % 2000);
        add_packet(len, random_error(len, 5), random_voq());
      end
      repeat (200 + int'($urandom % 3000)) @(posedge clk);
      pulse_reset(2 + int'($urandom % 4));
      check(first_after_reset >= 0 || drv_pkt >= num_pkts, "no access waiting after reset");
      wait_drain($sformatf("reset %0d", r));
    end

    // Same reset with the host idle and full rate afterwards
    set_load(100, 100, 100, 0);
    pulse_reset(3);
    for (int len = 1; len <= 300; len++) begin
      add_packet(len, -1, random_voq());
    end
    wait_drain("after idle reset");

    for (int k = 0; k < 4; k++) begin
      check(offset_seen[k] > 0, $sformatf("no cell at offset class %0d", k));
    end
    check(two_cell_beats > 0, "no last beat that completed two cells");
    check(held_taken >= 4, $sformatf("only %0d beats held through reset", held_taken));
    $display("cells by start offset 0/48/32/16: %0d %0d %0d %0d, two-cell last beats %0d",
             offset_seen[0], offset_seen[1], offset_seen[2], offset_seen[3], two_cell_beats);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "segmenter test failed");
    end
    $finish;
  end

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("watchdog expired");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

  longint last_progress = 0;
  always @(posedge clk) begin
    if ((axis_req.tvalid && axis_rsp.tready) || (cell_valid && cell_ready) || (end_valid && end_ready)
        || !rst_ni || (exp_cells.size() == 0 && exp_ends.size() == 0 && !axis_req.tvalid)) begin
      last_progress <= cycle;
    end else if (cycle - last_progress > StallLimit) begin
      $display("no progress for %0d cycles", StallLimit);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "stalled");
    end
  end

endmodule
