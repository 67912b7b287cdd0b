// ============================================================================
// mqv_model_selftest.sv : hand-computed dispatch cases for the model
// ============================================================================

module mqv_model_selftest;
  import mqv_model_pkg::*;

  localparam int WatchdogSlots = 1_000_000;

  int passed = 0;
  int failed = 0;

  // Departures seen so far, keyed by packet id and cell
  int dep_slot[longint];
  int dep_link[longint];
  int dep_count;

  function automatic longint key(longint id, int cell_index);
    return id * 64 + longint'(cell_index);
  endfunction

  function automatic void check(string name, bit ok, string detail = "");
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s %s", name, detail);
    end
  endfunction

  function automatic real ratio(longint numerator, longint denominator);
    return real'(numerator) / real'(denominator);
  endfunction

  function automatic pkt_t make_pkt(longint id, int src, int chan, int om, int port, int cls,
                                    int bytes, int arrival);
    pkt_t p;
    p.id           = id;
    p.src          = src;
    p.chan         = chan;
    p.om           = om;
    p.port         = port;
    p.cls          = cls;
    p.bytes        = bytes;
    p.arrival_slot = arrival;
    return p;
  endfunction

  // Step from first to last slot and collect departures
  function automatic void run(mqv_ref_model m, int first, int last);
    dep_t d;
    if (last - first > WatchdogSlots) $fatal(1, "watchdog: %0d slots requested", last - first);
    for (int s = first; s <= last; s++) begin
      m.step(s);
      while (m.pop_departure(
          d
      )) begin
        if (d.slot != s + PickLead) $display("FAIL departure predicted off the pick lead");
        dep_slot[key(d.id, d.cell_index)] = d.slot;
        dep_link[key(d.id, d.cell_index)] = d.link;
        dep_count++;
      end
    end
  endfunction

  function automatic void expect_dep(string name, longint id, int cell_index, int slot, int link);
    string detail;
    if (!dep_slot.exists(key(id, cell_index))) begin
      check(name, 0, $sformatf("id %0d cell_index %0d never departed", id, cell_index));
      return;
    end
    detail = $sformatf(
        "id %0d cell_index %0d slot %0d link %0d, expected slot %0d link %0d",
        id,
        cell_index,
        dep_slot[key(
            id, cell_index
        )],
        dep_link[key(
            id, cell_index
        )],
        slot,
        link
    );
    check(name, dep_slot[key(id, cell_index)] == slot && dep_link[key(id, cell_index)] == link,
          detail);
  endfunction

  function automatic void clear_deps();
    dep_slot.delete();
    dep_link.delete();
    dep_count = 0;
  endfunction

  // ==========================================================================
  // Dispatch cases
  // ==========================================================================

  task automatic case_lone_cell();
    mqv_ref_model m;
    m = new(8);
    clear_deps();
    m.packet_arrival(make_pkt(1, 2, 0, 5, 3, 1, 240, 10));
    run(m, 0, 12);
    check("lone cell not visible before arrival + 3", dep_count == 0);
    run(m, 13, 13);
    check("lone cell picked at arrival + 3", dep_count == 1);
    run(m, 14, 30);
    expect_dep("lone cell delay 7 on link (g - i) mod 8", 1, 0, 17, 3);
    check("model delay of the lone cell", m.mean_delay() == 7.0);
  endtask

  task automatic case_strict_priority();
    mqv_ref_model m;
    m = new(8);
    clear_deps();

    // Class 0 cell overtakes the rest of a class 3 packet
    m.packet_arrival(make_pkt(10, 0, 0, 1, 0, 3, 720, 30));
    m.packet_arrival(make_pkt(11, 0, 1, 1, 1, 0, 240, 31));
    run(m, 0, 45);
    expect_dep("class 3 first cell alone", 10, 0, 37, 1);
    expect_dep("class 0 preempts between cells", 11, 0, 38, 1);
    expect_dep("class 3 resumes", 10, 1, 39, 1);
    expect_dep("class 3 last cell", 10, 2, 40, 1);

    // Same join slot, lower class number first
    m.packet_arrival(make_pkt(12, 0, 2, 1, 2, 2, 240, 50));
    m.packet_arrival(make_pkt(13, 0, 3, 1, 2, 1, 240, 50));
    run(m, 46, 70);
    expect_dep("class 1 before class 2", 13, 0, 57, 1);
    expect_dep("class 2 after class 1", 12, 0, 58, 1);
  endtask

  task automatic case_drr_unequal();
    mqv_ref_model m;
    int           order    [18];
    int           seen     [ 3];
    longint       first_id;
    m = new(8);
    clear_deps();
    m.set_quantum(0, 0, 480);
    m.set_quantum(0, 1, 240);
    m.set_quantum(0, 2, 720);
    first_id = 20;
    for (int port = 0; port < 3; port++) begin
      m.packet_arrival(make_pkt(first_id + longint'(port), 0, port, 0, port, 0, 1440, 100));
    end
    run(m, 0, 130);

    // Ports picked in slots 103 to 120, worked by hand from the DRR steps
    order = '{1, 2, 2, 2, 0, 0, 1, 2, 2, 2, 0, 0, 1, 0, 0, 1, 1, 1};
    seen  = '{0, 0, 0};
    for (int i = 0; i < 18; i++) begin
      expect_dep($sformatf("DRR 480/240/720 slot %0d", 103 + i), first_id + longint'(order[i]),
                 seen[order[i]], 107 + i, 0);
      seen[order[i]]++;
    end
  endtask

  task automatic case_multi_cell();
    mqv_ref_model m;
    m = new(8);
    clear_deps();
    m.packet_arrival(make_pkt(30, 3, 4, 6, 2, 2, 721, 200));
    m.packet_arrival(make_pkt(31, 3, 5, 1, 7, 3, 240, 200));
    run(m, 190, 220);
    for (int c = 0; c < 4; c++) begin
      expect_dep($sformatf("four-cell packet cell %0d back to back", c), 30, c, 207 + c, 3);
    end
    expect_dep("other group picks in parallel", 31, 0, 207, 6);
  endtask

  // The deficit is cleared when the pick empties the VOQ, even though a cell
  // of the same VOQ joins in the next slot.
  task automatic case_drain_clears_deficit();
    mqv_ref_model m;
    m = new(8);
    clear_deps();
    m.set_quantum(0, 0, 480);
    m.packet_arrival(make_pkt(40, 0, 0, 2, 0, 0, 240, 300));
    m.packet_arrival(make_pkt(41, 0, 1, 2, 1, 0, 240, 301));
    m.packet_arrival(make_pkt(42, 0, 2, 2, 0, 0, 240, 301));
    run(m, 290, 320);
    expect_dep("drained port picked alone", 40, 0, 307, 2);
    expect_dep("next port after the drain", 41, 0, 308, 2);
    expect_dep("refilled port waits its turn", 42, 0, 309, 2);
  endtask

  // Literal steps: a quantum under one cell still earns one cell a turn
  task automatic case_small_quantum();
    mqv_ref_model m;
    int           ones;
    m = new(8);
    clear_deps();
    m.set_quantum(0, 0, 120);
    m.packet_arrival(make_pkt(50, 0, 0, 4, 0, 0, 9600, 400));
    m.packet_arrival(make_pkt(51, 0, 1, 4, 1, 0, 9600, 400));
    m.packet_arrival(make_pkt(52, 0, 0, 4, 0, 0, 9600, 400));
    m.packet_arrival(make_pkt(53, 0, 1, 4, 1, 0, 9600, 400));
    m.packet_arrival(make_pkt(54, 0, 0, 4, 0, 0, 9600, 400));
    m.packet_arrival(make_pkt(55, 0, 1, 4, 1, 0, 9600, 400));
    m.packet_arrival(make_pkt(56, 0, 0, 4, 0, 0, 9600, 400));
    m.packet_arrival(make_pkt(57, 0, 1, 4, 1, 0, 9600, 400));
    run(m, 390, 720);
    ones = 0;
    for (int c = 0; c < 40; c++)
      if (dep_slot.exists(key(51, c)) && dep_slot[key(51, c)] < 487) ones++;
    expect_dep("quantum 120: port 1 first", 51, 0, 407, 4);
    expect_dep("quantum 120: port 0 second", 50, 0, 408, 4);
    expect_dep("quantum 120: alternation holds", 50, 39, 486, 4);
    check("quantum 120: equal shares over 80 slots", ones == 40, $sformatf("port 1 got %0d", ones));
    check("deficit saturates at -16384", m.deficit[m.drr_index(0, 4, 0)*NumPorts+0] == DeficitMin,
          $sformatf("deficit %0d", m.deficit[m.drr_index(0, 4, 0)*NumPorts+0]));
  endtask

  task automatic case_join_order_and_reset();
    mqv_ref_model m;
    pkt_t         a;
    pkt_t         b;
    m = new(8);
    clear_deps();
    a = make_pkt(60, 5, 0, 7, 7, 0, 240, 500);
    b = make_pkt(61, 5, 1, 7, 7, 0, 240, 500);
    check("same VOQ and slot share a join key", mqv_ref_model::join_key(a
          ) == mqv_ref_model::join_key(b));
    b.arrival_slot = 501;
    check("different slot, different join key", mqv_ref_model::join_key(a
          ) != mqv_ref_model::join_key(b));

    // Arrival reported out of slot order is still joined in slot order
    m.packet_arrival(b);
    m.packet_arrival(a);
    run(m, 495, 515);
    expect_dep("earlier arrival first", 60, 0, 507, 2);
    expect_dep("later arrival second", 61, 0, 508, 2);

    // Reset of one core loses its cells and restores its quanta
    m.set_quantum(6, 0, 960);
    m.packet_arrival(make_pkt(62, 6, 0, 0, 0, 0, 2400, 520));
    m.packet_arrival(make_pkt(63, 1, 0, 0, 0, 0, 240, 520));
    run(m, 516, 523);
    m.reset_core(6);
    run(m, 524, 540);
    check("reset core holds nothing", m.cells_held(6) == 0);
    check("reset core quantum back to 240", m.quantum[6][0] == DefaultQuantum);
    check("reset core sends no more cells", !dep_slot.exists(key(62, 1)));
    expect_dep("other core unaffected", 63, 0, 527, 7);
    check("no late arrivals flagged", m.late_arrivals == 0);
  endtask

  // ==========================================================================
  // Traffic cases
  // ==========================================================================

  task automatic case_traffic();
    mqv_traffic t;
    mqv_traffic u;
    pkt_t       p;
    pkt_t       q;
    longint     count;
    longint     own;
    longint     bursts;
    int         prev_dest;
    longint     bytes;
    real        rate;
    bit         same;
    longint     slots;

    slots = 40000;

    // Bernoulli uniform at 0.5
    t     = new(7, PatUniform, 0.5, 3, 2, 240, 240);
    count = 0;
    for (int s = 0; s < int'(slots); s++) if (t.next(s, p)) count++;
    rate = ratio(count, slots);
    check("uniform rate 0.5 x 0.5425 cells a slot", rate > 0.2658 && rate < 0.2767, $sformatf(
          "rate %f", rate));

    // Bursty at 0.5, bursts of ten packets
    t         = new(7, PatBursty, 0.5, 3, 2, 240, 240);
    count     = 0;
    bursts    = 0;
    prev_dest = -1;
    for (int s = 0; s < int'(slots); s++) begin
      if (t.next(s, p)) begin
        count++;
        if (p.om * 64 + p.port * 4 + p.cls != prev_dest) bursts++;
        prev_dest = p.om * 64 + p.port * 4 + p.cls;
      end
    end
    rate = ratio(count, slots);
    check("bursty rate 0.5 x 0.5425 cells a slot", rate > 0.2550 && rate < 0.2875, $sformatf(
          "rate %f", rate));
    check("bursty mean burst 10 packets", ratio(count, bursts) > 9.0 && ratio(count, bursts) < 11.0,
          $sformatf("mean burst %f", ratio(count, bursts)));

    // Trans-diagonal, half to the same-numbered port of the same-numbered OM
    t     = new(7, PatTransDiag, 0.9, 3, 2, 240, 240);
    count = 0;
    own   = 0;
    for (int s = 0; s < int'(slots); s++) begin
      if (t.next(s, p)) begin
        count++;
        if (p.om == 3 && p.port == 2) own++;
      end
    end
    check("trans-diagonal own share 0.5", ratio(own, count) > 0.48 && ratio(own, count) < 0.52,
          $sformatf("share %f", ratio(own, count)));

    // Mixed sizes hold the byte rate
    t     = new(9, PatUniform, 0.8, 0, 0, 64, 1500);
    bytes = 0;
    for (int s = 0; s < int'(slots); s++) if (t.next(s, p)) bytes += longint'(p.bytes);
    rate = ratio(bytes, slots) / HostBytesPerSlot;
    check("64 to 1500 bytes at 0.8 of line rate", rate > 0.77 && rate < 0.83, $sformatf(
          "load %f", rate));

    // Documents' normalisation
    t = new(9, PatUniform, 0.9, 0, 0, 240, 240);
    t.set_line_rate(CellBytesPerSlot);
    count = 0;
    for (int s = 0; s < int'(slots); s++) if (t.next(s, p)) count++;
    rate = ratio(count, slots);
    check("one cell a slot normalisation at 0.9", rate > 0.89 && rate < 0.91, $sformatf(
          "rate %f", rate));

    // Fixed seed repeats
    t    = new(11, PatBursty, 0.7, 1, 1, 64, 9600);
    u    = new(11, PatBursty, 0.7, 1, 1, 64, 9600);
    same = 1;
    for (int s = 0; s < 5000; s++) begin
      if (t.next(s, p) != u.next(s, q)) same = 0;
      else if (p.id != q.id || p.om != q.om || p.port != q.port || p.bytes != q.bytes) same = 0;
    end
    check("same seed, same packets", same);

    check("last beat of 240 bytes in the start slot", last_beat_slot(10, 240) == 10);
    check("last beat of 257 bytes one slot later", last_beat_slot(10, 257) == 11);
    check("last beat of 1024 bytes three slots later", last_beat_slot(10, 1024) == 13);
  endtask

  // Discharge cases of mqv_dis_selftest_pkg
  task automatic case_discharge();
    mqv_dis_selftest_pkg::mqv_dis_selftest cases;
    cases = new();
    cases.run_all();
    passed += cases.passed;
    failed += cases.failed;
  endtask

  initial begin
    case_lone_cell();
    case_strict_priority();
    case_drr_unequal();
    case_multi_cell();
    case_drain_clears_deficit();
    case_small_quantum();
    case_join_order_and_reset();
    case_traffic();
    case_discharge();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "model self-test failed");
    $finish;
  end

endmodule
