// ============================================================================
// mqv_dis_selftest_pkg.sv : hand-computed discharge cases for the model
// ============================================================================

// The package file holds its classes
/* verilator lint_off DECLFILENAME */

package mqv_dis_selftest_pkg;

  import mqv_model_pkg::*;
  import mqv_dis_model_pkg::*;

  // Every case below sends one 40-cell packet from each core at slot 100 and
  // uses a fabric of one slot unless it says otherwise. The arbiter is core
  // 0, L = 16. Worked by hand from interface section 12:
  // - rows of slot 103 leave in 106, arrive in 107 and are used from 109, so
  //   the first order is made in slot 109 for target 125;
  // - spacing 2 allows shift 0 again for 128, 131 and 134;
  // - the arbiter's own row turns off for slot 118 (W = 25, H = 3), so no
  //   target after 134 is ordered;
  // - static picks run in 103 to 118 (cells 0 to 15), staging takes cells 16
  //   to 23 in 119 for 125, 24 to 31 in 122 for 128, 32 to 39 in 125 for 131,
  //   and 134 is idle fill on every link.

  class mqv_dis_selftest;
    int passed;
    int failed;
    int dep_slot[longint];
    int dep_link[longint];

    function new();
      passed = 0;
      failed = 0;
    endfunction

    function void check(string name, bit ok, string detail = "");
      if (ok) begin
        passed++;
      end else begin
        failed++;
        $display("FAIL %s %s", name, detail);
      end
    endfunction

    static function longint key(longint id, int cell_index);
      return id * 64 + longint'(cell_index);
    endfunction

    static function pkt_t make_pkt(longint id, int src, int om, int port, int bytes, int arrival);
      pkt_t p;
      p              = '{default: 0};
      p.id           = id;
      p.src          = src;
      p.om           = om;
      p.port         = port;
      p.bytes        = bytes;
      p.arrival_slot = arrival;
      return p;
    endfunction

    function mqv_dis_model chassis(int lead);
      mqv_dis_model m;
      m = new(8);
      m.set_arbiter(0);
      m.set_lead(lead);
      for (int l = 0; l < 8; l++) for (int c = 0; c < 8; c++) m.set_latency(l, c, 4);
      return m;
    endfunction

    // Each core x sends 40 cells to OM (x + shift) mod 8, packet id 1000 x + shift
    function void diagonal_burst(mqv_dis_model m, int shift, int arrival);
      for (int x = 0; x < 8; x++)
        m.packet_arrival(make_pkt(1000 * x + shift, x, (x + shift) % 8, 0, 9600, arrival));
    endfunction

    function void run(mqv_dis_model m, int first, int last);
      dep_t d;
      for (int s = first; s <= last; s++) begin
        m.step(s);
        while (m.pop_departure(d)) begin
          dep_slot[key(d.id, d.cell_index)] = d.slot;
          dep_link[key(d.id, d.cell_index)] = d.link;
        end
      end
    endfunction

    function void expect_dep(string name, longint id, int cell_index, int slot, int link);
      if (!dep_slot.exists(key(id, cell_index))) begin
        check(name, 0, $sformatf("id %0d cell %0d never departed", id, cell_index));
        return;
      end
      check(name,
            dep_slot[key(id, cell_index)] == slot && dep_link[key(id, cell_index)] == link,
            $sformatf("id %0d cell %0d in slot %0d link %0d, expected slot %0d link %0d", id,
                      cell_index, dep_slot[key(id, cell_index)], dep_link[key(id, cell_index)],
                      slot, link));
    endfunction

    // ------------------------------------------------------------------------
    // Cases
    // ------------------------------------------------------------------------

    // With no arbiter the model is the static model, departure for departure
    function void case_static_equivalence();
      mqv_ref_model ref_model;
      mqv_dis_model m;
      mqv_traffic   src      [64];
      pkt_t         p;
      dep_t         d;
      dep_t         e;
      int           mismatches;
      int           count;
      int           ref_slot [longint];
      ref_model = new(8);
      m         = new(8);
      for (int c = 0; c < 64; c++) src[c] = new(5, PatBursty, 0.8, c / 8, c % 8, 64, 1500);
      for (int c = 0; c < 8; c++) begin
        for (int port = 0; port < 8; port++) begin
          ref_model.set_quantum(c, port, 240 + 97 * ((c + port) % 5));
          m.set_quantum(c, port, 240 + 97 * ((c + port) % 5));
        end
      end
      mismatches = 0;
      count      = 0;
      for (int s = 0; s < 3000; s++) begin
        for (int c = 0; c < 64; c++) begin
          if (src[c].next(s, p)) begin
            p.arrival_slot = last_beat_slot(s, p.bytes);
            ref_model.packet_arrival(p);
            m.packet_arrival(p);
          end
        end
        ref_model.step(s);
        m.step(s);
        while (ref_model.pop_departure(d)) begin
          count++;
          ref_slot[key(d.id, d.cell_index)] = d.slot * 8 + d.link;
        end
        while (m.pop_departure(e)) begin
          if (!ref_slot.exists(key(e.id, e.cell_index)) ||
              ref_slot[key(e.id, e.cell_index)] != e.slot * 8 + e.link)
            mismatches++;
          else ref_slot.delete(key(e.id, e.cell_index));
        end
      end
      // The dispatch model reports a departure four slots before it happens
      foreach (ref_slot[k]) if (ref_slot[k] / 8 < 3000) mismatches++;
      check("static equivalence with the dispatch model", mismatches == 0 && count > 10000,
            $sformatf("%0d of %0d departures differ", mismatches, count));
      check("no discharge without an arbiter", m.dis_slots[3] == 0 && m.arb_orders == 0);
    endfunction

    function void case_in_time();
      mqv_dis_model m;
      m = chassis(16);
      dep_slot.delete();
      dep_link.delete();
      diagonal_burst(m, 0, 100);
      run(m, 90, 260);
      check("orders for 125, 128, 131 and 134 only", m.arb_orders == 4 &&
            m.arb_decision(125) == 0 && m.arb_decision(128) == 0 && m.arb_decision(131) == 0 &&
            m.arb_decision(134) == 0 && m.arb_decision(126) < 0 && m.arb_decision(137) < 0,
            $sformatf("%0d orders", m.arb_orders));
      for (int x = 0; x < 8; x++) begin
        expect_dep($sformatf("core %0d last static cell", x), 1000 * x, 15, 122, 0);
        for (int k = 0; k < 8; k++) begin
          expect_dep($sformatf("core %0d staged for 125", x), 1000 * x, 16 + k, 125, k);
          expect_dep($sformatf("core %0d staged for 128", x), 1000 * x, 24 + k, 128, k);
          expect_dep($sformatf("core %0d staged for 131", x), 1000 * x, 32 + k, 131, k);
        end
        check($sformatf("core %0d four discharge slots, none late", x),
              m.dis_slots[x] == 4 && m.dis_late[x] == 0);
        check($sformatf("core %0d idle fill of 134 only", x), m.idle_fill_total(x) == 8,
              $sformatf("%0d", m.idle_fill_total(x)));
      end
      check("nothing left and no anomaly", m.cells_held() == 0 && m.contradictions == 0);
    endfunction

    // The static-path copy to core 5 takes seven slots, so every copy is
    // taken after its staging slot: core 5 fills its four discharge slots
    // with IDLE cells and picks statically around the held slots.
    function void case_late();
      mqv_dis_model m;
      int           expected[24];
      m = chassis(16);
      m.set_latency(5, 5, 28);
      dep_slot.delete();
      dep_link.delete();
      diagonal_burst(m, 0, 100);
      run(m, 90, 260);
      check("late copies leave the orders unchanged", m.arb_orders == 4 &&
            m.arb_decision(134) == 0);
      check("core 5: four late discharges", m.dis_slots[5] == 4 && m.dis_late[5] == 4,
            $sformatf("%0d slots, %0d late", m.dis_slots[5], m.dis_late[5]));
      check("core 5: 32 IDLE fill cells", m.idle_fill_total(5) == 32);
      check("core 4: in time", m.dis_late[4] == 0);
      expected = '{123, 124, 126, 127, 129, 130, 132, 133, 135, 136, 137, 138, 139, 140, 141, 142,
                   143, 144, 145, 146, 147, 148, 149, 150};
      for (int c = 16; c < 40; c++)
        expect_dep($sformatf("core 5 static around late discharges, cell %0d", c), 5000, c,
                   expected[c-16], 0);
    endfunction

    // Copies to core 6 arrive 40 slots after they leave, after their
    // target, and the window rule drops them instead of reading target + 128.
    function void case_window();
      mqv_dis_model m;
      m = chassis(16);
      m.set_latency(6, 6, 160);
      dep_slot.delete();
      dep_link.delete();
      diagonal_burst(m, 0, 100);
      run(m, 90, 400);
      check("core 6 never discharges", m.dis_slots[6] == 0, $sformatf("%0d", m.dis_slots[6]));
      for (int c = 0; c < 40; c++)
        expect_dep($sformatf("core 6 static cell %0d", c), 6000, c, 107 + c, 0);
    endfunction

    // Links 0 and 3 of core 3 disabled: group 3 never picks statically, and
    // staged pick k goes to the k-th enabled link (1, 2, 4, 5, 6, 7).
    function void case_tx_enable();
      mqv_dis_model m;
      int           links[6];
      m = chassis(16);
      m.set_tx_enable(3, 8'b1111_0110);
      dep_slot.delete();
      dep_link.delete();
      diagonal_burst(m, 0, 100);
      run(m, 90, 260);
      links = '{1, 2, 4, 5, 6, 7};
      for (int k = 0; k < 6; k++) begin
        expect_dep("core 3 pick to enabled link, 125", 3000, k, 125, links[k]);
        expect_dep("core 3 pick to enabled link, 134", 3000, 18 + k, 134, links[k]);
      end
      check("core 3 no idle fill on enabled links", m.idle_fill_total(3) == 0);
      check("core 3 cells left behind the disabled link", m.cells_held(3) == 16);
    endfunction

    // Links 2 and 5 of core 3 disabled by commits in slots 121 and 127, so
    // the links stop sending from 123 to 128. Cells 18 and 21, staged for
    // 125 on those links, are dropped. The picks of 122 and 125 see six
    // links, and 128 takes the last four cells on links 0 to 3.
    function void case_stage_drop();
      mqv_dis_model m;
      int           links[6];
      m = chassis(16);
      m.change_tx_enable(3, 121, 8'b1101_1011);
      m.change_tx_enable(3, 127, 8'hFF);
      dep_slot.delete();
      dep_link.delete();
      diagonal_burst(m, 0, 100);
      run(m, 90, 260);
      links = '{0, 1, 3, 4, 6, 7};
      for (int k = 0; k < 6; k++) begin
        expect_dep("core 3 staged for 125 on a sending link", 3000, (k < 2) ? 16 + k :
                   (k < 4) ? 17 + k : 18 + k, 125, links[k]);
        expect_dep("core 3 staged for 128 on six links", 3000, 24 + k, 128, links[k]);
        expect_dep("core 3 staged for 131 on six links", 3000, 30 + k, 131, links[k]);
      end
      for (int k = 0; k < 4; k++) expect_dep("core 3 staged for 134", 3000, 36 + k, 134, k);
      check("core 3 cells 18 and 21 never leave", !dep_slot.exists(key(3000, 18)) &&
            !dep_slot.exists(key(3000, 21)));
      check("core 3 stage drops on links 2 and 5 only", m.stage_drop[3][2] == 1 &&
            m.stage_drop[3][5] == 1 && m.stage_drop[3][0] == 0 && m.stage_drop[3][7] == 0);
      check("core 3 idle fill on links 2 and 5 in 131 and links 4 to 7 in 134",
            m.idle_fill_total(3) == 6 && m.idle_fill[3][2] == 1 && m.idle_fill[3][5] == 2,
            $sformatf("%0d %0d %0d %0d %0d %0d %0d %0d", m.idle_fill[3][0], m.idle_fill[3][1],
                      m.idle_fill[3][2], m.idle_fill[3][3], m.idle_fill[3][4], m.idle_fill[3][5],
                      m.idle_fill[3][6], m.idle_fill[3][7]));
      check("core 3 nothing left, no anomaly", m.cells_held(3) == 0 && m.contradictions == 0);
      check("core 4 untouched", m.idle_fill_total(4) == 8 && m.stage_drop[4][2] == 0);
    endfunction

    // Three full shifts: round robin, spacing 2 and at most three in a row
    function void case_round_robin();
      mqv_dis_model m;
      int           expected[8];
      m = chassis(16);
      diagonal_burst(m, 0, 100);
      diagonal_burst(m, 1, 100);
      diagonal_burst(m, 2, 100);
      run(m, 90, 116);
      expected = '{0, 1, 2, -1, 0, 1, 2, -1};
      for (int k = 0; k < 8; k++)
        check($sformatf("target %0d shift", 125 + k), m.arb_decision(125 + k) == expected[k],
              $sformatf("%0d, expected %0d", m.arb_decision(125 + k), expected[k]));
    endfunction

    // Quiet engine and a lead change
    function void case_quiet();
      mqv_dis_model m;
      m = chassis(16);
      m.set_quiet_until(200);
      dep_slot.delete();
      dep_link.delete();
      diagonal_burst(m, 0, 100);
      run(m, 90, 260);
      check("quiet engine orders nothing", m.arb_orders == 0);
      expect_dep("quiet engine: all static", 7000, 39, 146, 0);

      m = chassis(64);
      m.change_lead(105, 16);
      diagonal_burst(m, 0, 100);
      run(m, 90, 260);
      check("lead change from 64 to 16 is quiet for 68 slots", m.arb_orders == 0);
    endfunction

    // A shift-1 burst arriving in slot 114 fills shift 1 first in slot 123.
    // Slot 125, in which the first copy of that order would leave, is the
    // shift-0 discharge ordered in 109, so the order waits for slot 124 and
    // target 140.
    function void case_first_copy();
      mqv_dis_model m;
      m = chassis(16);
      diagonal_burst(m, 0, 100);
      diagonal_burst(m, 1, 114);
      run(m, 90, 140);
      check("no order in 123, whose first copy would leave in discharge slot 125",
            m.arb_decision(139) < 0, $sformatf("%0d", m.arb_decision(139)));
      check("shift 1 ordered in 124 for 140", m.arb_decision(140) == 1, $sformatf(
            "%0d", m.arb_decision(140)));
      check("shift 0 orders unchanged", m.arb_decision(125) == 0 && m.arb_decision(134) == 0);
    endfunction

    // Credits without an arbiter: five one-cell packets of core 1 for OM 2
    // join in slot 103. Grants of 2 (phase 3 of slot 104), 1 (phase 3 of
    // 106) and 5 (phase 0 of 111) count at the snapshots of 105, 107 and 112,
    // so the picks are made in 105, 106, 107, 112 and 113 (section 14.8).
    function void case_credit();
      mqv_dis_model m;
      m = new(8);
      for (int l = 0; l < 8; l++) for (int c = 0; c < 8; c++) m.set_latency(l, c, 4);
      m.credit.enabled = 1;
      for (int n = 0; n < 5; n++) begin
        m.packet_arrival(make_pkt(500 + n, 1, 2, 3, 240, 100));
        m.credit_append(1, 2, 3, 0, 4 * 101 + 2, 1);
      end
      m.credit_grant(1, 2, 3, 0, 4 * 104 + 3, 2);
      m.credit_grant(1, 2, 3, 0, 4 * 106 + 3, 1);
      m.credit_grant(1, 2, 3, 0, 4 * 111, 5);
      run(m, 95, 130);
      expect_dep("credit, first grant", 500, 0, 109, 1);
      expect_dep("credit, first grant", 501, 0, 110, 1);
      expect_dep("credit, grant in phase 3", 502, 0, 111, 1);
      expect_dep("credit, grant in phase 0 waits a slot", 503, 0, 116, 1);
      expect_dep("credit, grant in phase 0 waits a slot", 504, 0, 117, 1);
    endfunction

    // Link 3 of the arbiter is seen asleep in slots 110 and 111, so the
    // engine holds the full shift in 109 and 110 and orders it in 111 for
    // target 127 (section 15.2). Link 0 of core 2 is seen silent in 108,
    // where its static cell 1 is due.
    function void case_sleep_hold();
      mqv_dis_model m;
      m = chassis(16);
      dep_slot.delete();
      dep_link.delete();
      diagonal_burst(m, 0, 100);
      for (int s = 110; s <= 111; s++) m.observe_links(0, s, 8'hF7, 8'hF7);
      m.observe_links(2, 108, 8'hFE, 8'hFE);
      run(m, 90, 260);
      check("no order while an arbiter link sleeps, then 127",
            m.arb_decision(125) < 0 && m.arb_decision(126) < 0 && m.arb_decision(127) == 0,
            $sformatf("%0d %0d %0d", m.arb_decision(125), m.arb_decision(126),
                      m.arb_decision(127)));
      check("two engine slots held for the sleeping link", m.asleep_holds == 2, $sformatf(
            "%0d", m.asleep_holds));
      check("one cell due on a silent link", m.asleep_due == 1, $sformatf("%0d", m.asleep_due));
      expect_dep("core 2 cell 1 in its slot", 2000, 1, 108, 0);
    endfunction

    function void run_all();
      case_static_equivalence();
      case_in_time();
      case_late();
      case_window();
      case_tx_enable();
      case_stage_drop();
      case_round_robin();
      case_quiet();
      case_first_copy();
      case_credit();
      case_sleep_hold();
    endfunction
  endclass

endpackage
