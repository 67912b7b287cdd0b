// ============================================================================
// tb_mqv_ingress.sv : host ingress admission, drop counters and reset
// ============================================================================

`timescale 1ns / 1ps

module tb_mqv_ingress;
  import mqv_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int NumChannels = 8;
  localparam int NumGroups = 8;
  localparam int WatchdogCycles = 5_000_000;
  localparam int BankWakeCycles = 16;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_ni = 1'b1;

  always #1.302 clk = ~clk;

  mqv_rt_cfg_t                     cfg = MqvRtCfgReset;
  slot_t                           slot_q = '0;
  mqv_axis_req_t [NumChannels-1:0] axis_req;
  mqv_axis_rsp_t [NumChannels-1:0] axis_rsp;
  logic          [NumChannels-1:0] cell_valid;
  logic          [NumChannels-1:0] cell_ready;
  mqv_icell_t    [NumChannels-1:0] out_cell;
  logic          [NumChannels-1:0] end_valid;
  logic          [NumChannels-1:0] end_ready;
  mqv_pkt_end_t  [NumChannels-1:0] pkt_end;
  logic          [            1:0] enq_valid;
  mqv_enq_ev_t   [            1:0] enq;
  logic          [  NumGroups-1:0] deq_valid;
  mqv_deq_req_t  [  NumGroups-1:0] deq;
  mqv_ing_ev_t                     ev;

  mqv_host_ingress u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_ni),
      .clk_hold_i  ('0),
      .cfg_i       (cfg),
      .slot_i      (slot_q),
      .axis_req_i  (axis_req),
      .axis_rsp_o  (axis_rsp),
      .cell_valid_o(cell_valid),
      .cell_ready_i(cell_ready),
      .cell_o      (out_cell),
      .end_valid_o (end_valid),
      .end_ready_i (end_ready),
      .end_o       (pkt_end),
      .enq_valid_i (enq_valid),
      .enq_i       (enq),
      .deq_valid_i (deq_valid),
      .deq_i       (deq),
      .ev_o        (ev)
  );

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================

  int     passed = 0;
  int     failed = 0;
  longint cycle = 0;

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

  typedef struct {
    int       len;
    mqv_voq_t voq;
    int       err_beat;
    int       beat_gap;
  } pkt_t;

  typedef struct {
    int       len;
    mqv_voq_t voq;
    bit       commit;
    int       cells;
  } exp_t;

  pkt_t pkt_q[NumChannels][$];
  exp_t exp_q[NumChannels][$];

  // Cells in the buffer per VOQ as the specification counts them, and cells
  // appended and not yet dequeued
  int model_count[256];
  int model_stored[256];
  int model_total = 0;

  int exp_pkt_in[NumChannels];
  int exp_drop_admit[NumChannels];
  int exp_drop_tkeep[NumChannels];
  int exp_drop_oversize[NumChannels];
  int got_pkt_in[NumChannels];
  int got_drop_admit[NumChannels];
  int got_drop_tkeep[NumChannels];
  int got_drop_oversize[NumChannels];
  int admitted_total = 0;

  function automatic mqv_voq_t make_voq(input int om, input int port, input int cls);
    mqv_voq_t voq;
    voq.om   = core_id_t'(om);
    voq.port = port_id_t'(port);
    voq.cls  = cls_t'(cls);
    return voq;
  endfunction

  function automatic bit model_admits(input mqv_voq_t voq);
    return model_count[voq_index(voq)] < int'(cfg.voq_thresh[voq.cls]) &&
        model_total < int'(cfg.shared_thresh[voq.cls]);
  endfunction

  // Decide the outcome when the first beat is taken
  task automatic expect_packet(input int c, input pkt_t p);
    exp_t e;
    bit   admitted;
    int   made;
    admitted = model_admits(p.voq);
    e.len    = p.len;
    e.voq    = p.voq;
    e.commit = admitted && p.err_beat < 0 && p.len <= 9600;
    if (!admitted) begin
      made = 0;
      exp_drop_admit[c]++;
    end else if (p.err_beat >= 0) begin
      made = (64 * p.err_beat) / 240;
      exp_drop_tkeep[c]++;
    end else if (p.len > 9600) begin
      made = 40;
      exp_drop_oversize[c]++;
    end else begin
      made = (p.len + 239) / 240;
      exp_pkt_in[c]++;
    end
    admitted_total += int'(admitted);
    e.cells = made;
    if (e.commit || made > 0) begin
      exp_q[c].push_back(e);
    end
  endtask

  // ==========================================================================
  // Host drivers
  // ==========================================================================

  int stalls = 0;
  bit count_stalls = 1'b0;
  int stall_chan[NumChannels] = '{default: 0};
  int stall_run[NumChannels] = '{default: 0};
  int stall_run_max = 0;
  int drv_beat[NumChannels];
  int drv_wait[NumChannels];
  longint last_take[NumChannels];

  function automatic void present_beat(input int c, input pkt_t p, input int b);
    int nb;
    int nlast;
    logic [63:0] keep;
    nb    = (p.len + 63) / 64;
    nlast = p.len - 64 * (nb - 1);
    keep  = (b < nb - 1) ? '1 : ((nlast == 64) ? '1 : ((64'd1 << nlast) - 64'd1));
    if (p.err_beat == b) begin
      keep = (b < nb - 1) ? (keep & ~(64'd1 << ($urandom % 64))) : '0;
    end
    axis_req[c].tvalid <= 1'b1;
    axis_req[c].tdata  <= {16{$urandom}};
    axis_req[c].tkeep  <= keep;
    axis_req[c].tlast  <= (b == nb - 1);
    axis_req[c].tdest  <= {p.voq.om, p.voq.port};
    axis_req[c].tuser  <= p.voq.cls;
    axis_req[c].tid    <= 3'(c);
  endfunction

  initial begin
    axis_req = '0;
    for (int c = 0; c < NumChannels; c++) begin
      drv_beat[c]  = 0;
      drv_wait[c]  = 0;
      last_take[c] = 0;
    end
  end

  always @(posedge clk) begin
    cycle  <= cycle + 1;
    slot_q <= slot_q + 1'b1;
    for (int c = 0; c < NumChannels; c++) begin
      if (!rst_ni) begin
        // A packet cut by reset is abandoned, the next one waits at the port
        if (drv_beat[c] != 0) begin
          void'(pkt_q[c].pop_front());
          drv_beat[c] = 0;
        end
        if (pkt_q[c].size() != 0) begin
          present_beat(c, pkt_q[c][0], 0);
        end else begin
          axis_req[c].tvalid <= 1'b0;
        end
      end else begin
        if (axis_req[c].tvalid && axis_rsp[c].tready) begin
          last_take[c] = cycle;
          if (drv_beat[c] == 0) begin
            expect_packet(c, pkt_q[c][0]);
          end
          drv_wait[c] = pkt_q[c][0].beat_gap;
          if (axis_req[c].tlast) begin
            void'(pkt_q[c].pop_front());
            drv_beat[c] = 0;
          end else begin
            drv_beat[c]++;
          end
        end
        if (count_stalls && axis_req[c].tvalid && !axis_rsp[c].tready) begin
          stalls++;
          stall_chan[c]++;
          stall_run[c]++;
          if (stall_run[c] > stall_run_max) stall_run_max = stall_run[c];
        end else begin
          stall_run[c] = 0;
        end
        if (!(axis_req[c].tvalid && !axis_rsp[c].tready)) begin
          if (drv_wait[c] > 0) begin
            drv_wait[c]--;
            axis_req[c].tvalid <= 1'b0;
          end else if (pkt_q[c].size() != 0) begin
            present_beat(c, pkt_q[c][0], drv_beat[c]);
          end else begin
            axis_req[c].tvalid <= 1'b0;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Buffer manager model
  // ==========================================================================

  int cell_ready_percent = 100;
  int end_ready_percent = 100;
  bit auto_dequeue = 1'b0;
  logic [NumChannels-1:0] cell_ready_raw;
  logic [NumChannels-1:0] cell_hold = '0;

  typedef struct {
    mqv_enq_ev_t ev;
    longint      due;
  } append_t;

  append_t appends      [          $];
  int      written      [NumChannels];
  int      written_bytes[NumChannels];
  int      deq_request  [        256];

  // Like the IBM, a channel's next end waits until its last one is appended
  function automatic bit append_waiting(input int c);
    foreach (appends[i]) begin
      if (int'(appends[i].ev.chan) == c) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always @(negedge clk) begin
    for (int c = 0; c < NumChannels; c++) begin
      cell_ready_raw[c] <= int'($urandom % 100) < cell_ready_percent;
      end_ready[c]      <= int'($urandom % 100) < end_ready_percent && !append_waiting(c);
    end
  end

  // Never takes a cell while the end ahead of it is refused
  assign cell_ready = cell_ready_raw & ~(end_valid & ~end_ready) & ~cell_hold;

  always @(posedge clk) begin
    if (!rst_ni) begin
      appends.delete();
      enq_valid <= '0;
      deq_valid <= '0;
      for (int c = 0; c < NumChannels; c++) begin
        exp_q[c].delete();
        written[c]       = 0;
        written_bytes[c] = 0;
      end
      for (int v = 0; v < 256; v++) begin
        model_count[v]  = 0;
        model_stored[v] = 0;
        deq_request[v]  = 0;
      end
      model_total = 0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        got_pkt_in[c] += int'(ev.pkt_in[c]);
        got_drop_admit[c] += int'(ev.drop_admit[c]);
        got_drop_tkeep[c] += int'(ev.drop_tkeep[c]);
        got_drop_oversize[c] += int'(ev.drop_oversize[c]);

        if (end_valid[c] && end_ready[c]) begin
          if (exp_q[c].size() == 0) begin
            check(1'b0, $sformatf("unexpected end on channel %0d", c));
          end else begin
            automatic exp_t e = exp_q[c].pop_front();
            check(pkt_end[c].commit == e.commit && pkt_end[c].voq == e.voq, $sformatf(
                  "end on channel %0d", c));
            check(written[c] == e.cells, $sformatf("cell count on channel %0d", c));
            if (e.commit) begin
              check(written_bytes[c] == e.len, $sformatf("bytes on channel %0d", c));
              appends.push_back('{
                                ev: '{
                                    voq: e.voq,
                                    chan: port_id_t'(c),
                                    cells: 6'(e.cells),
                                    slot: pkt_end[c].slot
                                },
                                due: cycle + 1 + longint'($urandom % 4)});
            end else begin
              model_count[voq_index(e.voq)] -= written[c];
              model_total -= written[c];
            end
            written[c]       = 0;
            written_bytes[c] = 0;
          end
        end

        if (cell_valid[c] && cell_ready[c]) begin
          if (exp_q[c].size() == 0) begin
            check(1'b0, $sformatf("unexpected cell on channel %0d", c));
          end else begin
            written[c]++;
            written_bytes[c] += int'(out_cell[c].len);
            model_count[voq_index(exp_q[c][0].voq)]++;
            model_total++;
          end
        end
      end

      // Appends, two per cycle after a short random delay
      enq_valid <= '0;
      for (int l = 0; l < 2; l++) begin
        if (appends.size() != 0 && appends[0].due <= cycle) begin
          automatic append_t a = appends.pop_front();
          enq_valid[l] <= 1'b1;
          enq[l]       <= a.ev;
          model_stored[voq_index(a.ev.voq)] += int'(a.ev.cells);
        end
      end

      // Dequeues, one lane per group
      deq_valid <= '0;
      for (int g = 0; g < NumGroups; g++) begin
        automatic int start = int'($urandom % 32);
        for (int k = 0; k < 32; k++) begin
          automatic int v = g * 32 + (start + k) % 32;
          if (!deq_valid[g] && model_stored[v] > 0 && (auto_dequeue || deq_request[v] > 0)) begin
            if (deq_request[v] > 0) begin
              deq_request[v]--;
            end
            model_stored[v]--;
            model_count[v]--;
            model_total--;
            deq_valid[g]     <= 1'b1;
            deq[g].voq       <= mqv_voq_t'(v);
            deq[g].link      <= link_id_t'(g);
            deq[g].discharge <= 1'b0;
            break;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Arrival order log
  // ==========================================================================

  // Arrival cycle of each channel's last beat, and channels in the order
  // their committed ends of one VOQ are handed over
  mqv_voq_t order_voq;
  bit       order_on = 1'b0;
  longint   arrival         [NumChannels];
  int       handed_over     [          $];

  always @(posedge clk) begin
    if (rst_ni && order_on) begin
      for (int c = 0; c < NumChannels; c++) begin
        if (axis_req[c].tvalid && axis_rsp[c].tready && axis_req[c].tlast) begin
          arrival[c] = cycle;
        end
        if (end_valid[c] && end_ready[c] && pkt_end[c].commit && pkt_end[c].voq == order_voq) begin
          handed_over.push_back(c);
        end
      end
    end
  end

  // ==========================================================================
  // Sequence helpers
  // ==========================================================================

  task automatic send(input int c, input int len, input mqv_voq_t voq, input int err_beat = -1,
                      input int beat_gap = 0);
    pkt_q[c].push_back('{len: len, voq: voq, err_beat: err_beat, beat_gap: beat_gap});
  endtask

  task automatic wait_idle(input string phase);
    longint start;
    bit     busy;
    start = cycle;
    do begin
      @(posedge clk);
      busy = appends.size() != 0;
      for (int c = 0; c < NumChannels; c++) begin
        busy = busy || pkt_q[c].size() != 0 || exp_q[c].size() != 0 || axis_req[c].tvalid;
      end
      if (cycle - start > 1_000_000) begin
        check(1'b0, {phase, ": traffic did not drain"});
        return;
      end
    end while (busy);
    repeat (12) @(posedge clk);
  endtask

  task automatic check_counters(input string phase);
    for (int c = 0; c < NumChannels; c++) begin
      check(
          got_pkt_in[c] == exp_pkt_in[c] && got_drop_admit[c] == exp_drop_admit[c]
            && got_drop_tkeep[c] == exp_drop_tkeep[c] && got_drop_oversize[c] == exp_drop_oversize[c],
          $sformatf(
          "%s: channel %0d counters %0d/%0d/%0d/%0d, expected %0d/%0d/%0d/%0d",
          phase,
          c,
          got_pkt_in[c],
          got_drop_admit[c],
          got_drop_tkeep[c],
          got_drop_oversize[c],
          exp_pkt_in[c],
          exp_drop_admit[c],
          exp_drop_tkeep[c],
          exp_drop_oversize[c]
          ));
    end
  endtask

  function automatic int sum_of(input int values[NumChannels]);
    int s;
    s = 0;
    for (int c = 0; c < NumChannels; c++) begin
      s += values[c];
    end
    return s;
  endfunction

  task automatic clear_counters();
    for (int c = 0; c < NumChannels; c++) begin
      exp_pkt_in[c]        = 0;
      exp_drop_admit[c]    = 0;
      exp_drop_tkeep[c]    = 0;
      exp_drop_oversize[c] = 0;
      got_pkt_in[c]        = 0;
      got_drop_admit[c]    = 0;
      got_drop_tkeep[c]    = 0;
      got_drop_oversize[c] = 0;
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  mqv_voq_t    voq_a;
  mqv_voq_t    voq_b;
  mqv_voq_t    voq_c;
  int          admitted_before;

  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 32'd7872;
    end
    void'($urandom(seed));
    clear_counters();
    #0.1 rst_ni = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk) rst_ni = 1'b1;
    repeat (4) @(posedge clk);

    voq_a = make_voq(2, 5, 0);
    voq_b = make_voq(3, 1, 0);
    voq_c = make_voq(6, 6, 3);

    // VOQ threshold with single-cell packets
    cfg.voq_thresh[0] = 14'd10;
    for (int n = 0; n < 15; n++) begin
      send(0, 64, voq_a);
      wait_idle("voq threshold");
    end
    check_counters("voq threshold");
    check(exp_pkt_in[0] == 10 && exp_drop_admit[0] == 5, "voq threshold: ten of fifteen admitted");

    // VOQ threshold with three-cell packets
    for (int n = 0; n < 6; n++) begin
      send(3, 700, voq_b);
      wait_idle("voq threshold, long");
    end
    check_counters("voq threshold, long");
    check(exp_pkt_in[3] == 4 && exp_drop_admit[3] == 2,
          "voq threshold: four three-cell packets admitted");

    // Dequeues free room in the VOQ
    deq_request[voq_index(voq_a)] = 6;
    repeat (20) @(posedge clk);
    for (int n = 0; n < 8; n++) begin
      send(5, 64, voq_a);
      wait_idle("dequeue");
    end
    check_counters("dequeue");
    check(exp_pkt_in[5] == 6 && exp_drop_admit[5] == 2, "dequeue: six admitted after six dequeues");

    // Shared threshold of one class leaves the others alone
    cfg.shared_thresh[2] = 14'd40;
    cfg.voq_thresh[2]    = 14'd1000;
    for (int n = 0; n < 16; n++) begin
      send(6, 300, make_voq(n % 8, (n / 8) % 8, 2));
      wait_idle("shared threshold");
    end
    send(6, 64, make_voq(7, 7, 0));
    wait_idle("shared threshold");
    check_counters("shared threshold");
    check(exp_pkt_in[6] == 10 && exp_drop_admit[6] == 7,
          "shared threshold: nine class-2 packets and one class-0");

    // Cells still arriving on another channel count against the VOQ
    cfg.voq_thresh[3] = 14'd25;
    send(1, 9600, voq_c, -1, 40);
    admitted_before = exp_pkt_in[2];
    repeat (60) @(posedge clk);
    while (pkt_q[1].size() != 0) begin
      @(posedge clk);
      if (cycle - last_take[1] == 8 && pkt_q[2].size() == 0 && !axis_req[2].tvalid) begin
        send(2, 64, voq_c);
      end
    end
    for (int n = 0; n < 3; n++) begin
      send(2, 64, voq_c);
      wait_idle("pending cells");
    end
    wait_idle("pending cells");
    check_counters("pending cells");
    check(exp_pkt_in[1] == 1, "pending cells: long packet admitted");
    check(exp_pkt_in[2] > admitted_before && exp_drop_admit[2] > 0,
          "pending cells: probes admitted, then dropped");
    $display("pending cells: %0d probes admitted, %0d dropped", exp_pkt_in[2] - admitted_before,
             exp_drop_admit[2]);

    // tkeep and oversize drops on two channels at once
    clear_counters();
    auto_dequeue = 1'b1;
    for (int n = 0; n < 3; n++) begin
      send(4, 1000, make_voq(1, 2, 1), 5);
      send(4, 1000, make_voq(1, 2, 1), 15);
      send(4, 130, make_voq(1, 2, 1), 0);
      send(4, 9601, make_voq(1, 3, 1));
      send(4, 500, make_voq(1, 3, 1));
      send(7, 64, make_voq(4, 2, 1), 0);
      send(7, 12000, make_voq(4, 2, 1));
      send(7, 9600, make_voq(4, 2, 1));
      send(7, 2000, make_voq(4, 2, 1), 31);
    end
    wait_idle("drop counters");
    check_counters("drop counters");
    check(exp_drop_tkeep[4] == 9 && exp_drop_oversize[4] == 3 && exp_pkt_in[4] == 3,
          "drop counters: channel 4");
    check(exp_drop_tkeep[7] == 6 && exp_drop_oversize[7] == 3 && exp_pkt_in[7] == 3,
          "drop counters: channel 7");

    // All channels at once with backpressure and dequeues
    clear_counters();
    cfg                = MqvRtCfgReset;
    cell_ready_percent = 70;
    end_ready_percent  = 70;
    for (int c = 0; c < NumChannels; c++) begin
      for (int n = 0; n < 250; n++) begin
        automatic int len = 1 + int'($urandom % 1500);
        automatic int nb = (len + 63) / 64;
        send(c, len, mqv_voq_t'($urandom), (($urandom % 20) == 0) ? int'($urandom % nb) : -1);
      end
    end
    wait_idle("all channels");
    check_counters("all channels");
    check(sum_of(exp_drop_admit) == 0, "all channels: nothing refused");

    // Every channel at one beat per cycle, packets of four beats or more
    clear_counters();
    cell_ready_percent = 100;
    end_ready_percent  = 100;
    for (int c = 0; c < NumChannels; c++) begin
      for (int n = 0; n < 120; n++) begin
        send(c, 193 + int'($urandom % 1400), mqv_voq_t'($urandom));
      end
    end
    stalls       = 0;
    count_stalls = 1'b1;
    wait_idle("all channels at full rate");
    count_stalls = 1'b0;
    check_counters("all channels at full rate");
    check(stalls == 0, $sformatf("all channels at full rate: tready fell %0d times", stalls));
    $display("all channels at full rate: %0d packets in, tready fell %0d times", sum_of(got_pkt_in
             ), stalls);

    // A bank wakes while every channel runs at one beat per cycle: the
    // buffer takes no cell for BANK_WAKE cycles, tready falls on every
    // channel, and every packet still arrives whole and in order
    clear_counters();
    for (int c = 0; c < NumChannels; c++) begin
      for (int n = 0; n < 12; n++) begin
        send(c, 193 + int'($urandom % 1400), mqv_voq_t'($urandom));
      end
    end
    repeat (40) @(posedge clk);
    stalls        = 0;
    stall_run_max = 0;
    count_stalls  = 1'b1;
    @(negedge clk) cell_hold = '1;
    repeat (BankWakeCycles) @(negedge clk);
    cell_hold = '0;
    repeat (40) @(posedge clk);
    count_stalls = 1'b0;
    wait_idle("bank wake");
    check_counters("bank wake");
    check(sum_of(exp_drop_admit) == 0 && sum_of(got_pkt_in) == 12 * NumChannels,
          "bank wake: every packet taken");
    for (int c = 0; c < NumChannels; c++) begin
      check(stall_chan[c] > 0, $sformatf("bank wake: tready of channel %0d never fell", c));
    end
    check(stall_run_max <= BankWakeCycles, $sformatf(
          "bank wake: tready low for %0d cycles in a row, the buffer held %0d",
          stall_run_max,
          BankWakeCycles
          ));
    $display("bank wake: tready low in %0d channel-cycles, at most %0d in a row", stalls,
             stall_run_max);

    // An older packet whose cells are held back keeps its place in the VOQ
    // ahead of a younger one from another channel
    clear_counters();
    order_voq = make_voq(5, 3, 1);
    order_on  = 1'b1;
    @(negedge clk) cell_hold = 8'b0000_0001;
    send(0, 700, order_voq);
    while (pkt_q[0].size() != 0) begin
      @(posedge clk);
    end
    repeat (2) @(posedge clk);
    send(1, 64, order_voq);
    send(2, 64, make_voq(5, 4, 1));
    repeat (30) @(posedge clk);
    @(negedge clk) cell_hold = '0;
    wait_idle("held older packet");
    order_on = 1'b0;
    check_counters("held older packet");
    check(arrival[0] < arrival[1], "held older packet: channel 0 arrives first");
    check(handed_over.size() == 2 && handed_over[0] == 0 && handed_over[1] == 1, $sformatf(
          "held older packet: handed over in channel order %p, arrival order is 0, 1", handed_over
          ));

    // Reset in mid-traffic, then an empty buffer admits again
    // Counts stay far below the thresholds here, because near a threshold the
    // outcome depends on how old the counts are.
    cell_ready_percent = 80;
    end_ready_percent  = 80;
    auto_dequeue       = 1'b0;
    for (int c = 0; c < NumChannels; c++) begin
      for (int n = 0; n < 40; n++) begin
        if (n % 4 == 0) begin
          send(c, 1 + int'($urandom % 700), voq_a);
        end else begin
          send(c, 1 + int'($urandom % 3000), mqv_voq_t'($urandom));
        end
      end
    end
    repeat (700) @(posedge clk);
    check(model_count[voq_index(voq_a)] > 2, "reset: VOQ holds cells before the reset");
    @(negedge clk) rst_ni = 1'b0;
    repeat (3) @(negedge clk);
    for (int c = 0; c < NumChannels; c++) begin
      pkt_q[c].delete();
    end
    cfg.voq_thresh[0] = 14'd2;
    send(0, 64, voq_a);
    send(3, 200, make_voq(2, 3, 1));
    @(negedge clk) rst_ni = 1'b1;
    clear_counters();
    @(posedge clk);
    #0.1;
    check(pkt_q[0].size() == 1 && drv_beat[3] == 0,
          "after reset: no beat taken on the first edge, while the run flag is clear");
    @(posedge clk);
    #0.1;
    check(pkt_q[0].size() == 0 && drv_beat[3] == 1,
          "after reset: beats held through reset taken on the second edge");
    @(posedge clk);
    #0.1;
    check(pkt_q[0].size() == 0,
          "after reset: beat waiting at the port taken in the first ready cycle");
    wait_idle("after reset");
    for (int n = 0; n < 2; n++) begin
      send(0, 64, voq_a);
      wait_idle("after reset");
    end
    check_counters("after reset");
    check(exp_pkt_in[0] == 2 && exp_drop_admit[0] == 1, "after reset: counts start from zero");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "ingress test failed");
    end
    $finish;
  end

  // Reset must hold every tready low
  always @(posedge clk) begin
    if (!rst_ni) begin
      check(axis_rsp == '0 && cell_valid == '0 && end_valid == '0, "outputs active in reset");
    end
  end

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("watchdog expired");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
