// ============================================================================
// mqv_model_sweep.sv : model load sweep beside the documents' figures
// ============================================================================

// Integer indices use only their low bits
/* verilator lint_off UNUSEDSIGNAL */

module mqv_model_sweep;
  import mqv_model_pkg::*;
  import mqv_dis_model_pkg::*;

  // ==========================================================================
  // Experiment of the documents
  // ==========================================================================

  // verilog_format: off
  localparam int WarmSlots    = 15000;
  localparam int MeasureSlots = 35000;
  localparam int NumLoads     = 20;
  localparam int NumPatterns  = 3;
  localparam int NumTables    = 3;
  localparam int Cores        = 8;
  localparam int Channels     = 8;
  localparam int PacketBytes  = 240;
  localparam int BaseSeed     = 1;

  // Tables: the core's normalisation with discharge, then the documents'
  // normalisation with static dispatch only (SD) and with discharge
  localparam int CoreDis = 0;
  localparam int DocsSd  = 1;
  localparam int DocsDis = 2;

  // Sweep fabric: every link at the specification's 40-slot bound, reset
  // values of ARB_LEAD and the other discharge registers
  localparam int FabricCycles = 40 * SlotBeats;

  // Figures typed from Kleban and Weclewski, "Planowanie przeplywu pakietow
  // w polach Closa typu MSM z wykorzystaniem stalych schematow polaczen"
  // (packet dispatching in MSM Clos networks with static connection
  // patterns), section 4
  localparam real DocThroughput    = 1.00;    // uniform, every algorithm, fig. 4
  localparam real DocBlmLikeSdUpTo = 0.90;    // uniform, SD-BLM works as SD below this, text
  localparam real DocSdTransLoad   = 0.25;    // SD above 1000 slots from here, fig. 10
  localparam real DocSdTransDelay  = 1000.0;
  localparam real DocBlmTransFrom  = 0.30;    // SD-BLM near 50 slots above this load, fig. 10
  localparam real DocBlmTransDelay = 50.0;

  // A delay reads as near 50 within a factor of two, and as SD's within 10%
  localparam real NearFactor  = 2.0;
  localparam real SameDelay   = 0.10;
  localparam real RareShare   = 0.01;

  // Below this share of the offered load a point is saturated
  localparam real StableShare = 0.99;
  // verilog_format: on

  typedef struct {
    real offered;
    real throughput;
    real delay;
    real share;
    bit  saturated;
  } point_t;

  point_t results           [NumTables] [NumPatterns][NumLoads];
  int     disagreements;
  int     agreements;
  string  disagreement_lines[        $];
  int     warm_slots;
  int     measure_slots;

  function automatic real load_of(int index);
    return 0.05 * real'(index + 1);
  endfunction

  // ==========================================================================
  // One point: eight cores, 64 channels
  // ==========================================================================

  function automatic point_t run_point(bit docs, bit discharge, pattern_e pattern, real load,
                                       int low_bytes, int high_bytes);
    mqv_dis_model m;
    mqv_traffic   sources[Cores*Channels];
    pkt_t         p;
    point_t       result;
    real          unit;
    real          cells;

    m = new(Cores);
    m.keep_departures = 0;
    m.set_window(warm_slots, warm_slots + measure_slots);
    if (discharge) m.set_arbiter(0);
    for (int l = 0; l < Cores; l++) for (int c = 0; c < Cores; c++) m.set_latency(l, c, FabricCycles);
    for (int c = 0; c < Cores * Channels; c++) begin
      sources[c] = new(
          BaseSeed + 97 * int'(pattern),
          pattern,
          load,
          c / Channels,
          c % Channels,
          low_bytes,
          high_bytes
      );
      if (docs) sources[c].set_line_rate(CellBytesPerSlot);
    end

    for (int s = 0; s < warm_slots + measure_slots; s++) begin
      for (int c = 0; c < Cores * Channels; c++) begin
        if (sources[c].next_start <= s && sources[c].next(s, p)) begin
          p.arrival_slot = last_beat_slot(s, p.bytes);
          m.packet_arrival(p);
        end
      end
      m.step(s);
    end

    unit              = docs ? 1.0 : HostBytesPerSlot / CellPayload;
    cells             = real'(measure_slots) * Cores * Channels * unit;
    result.offered    = real'(m.offered()) / cells;
    result.throughput = real'(m.delivered()) / cells;
    result.delay      = m.mean_delay();
    result.share      = m.discharge_share();
    result.saturated  = result.throughput < StableShare * result.offered;
    return result;
  endfunction

  // ==========================================================================
  // Printing
  // ==========================================================================

  task automatic print_table(int table_index);
    string line;
    case (table_index)
      CoreDis:
      $display(
          "\n1 Core normalisation with discharge: load in 100 Gb/s per channel (0.5425 cells a slot)");
      DocsSd:
      $display("\n2 Documents' normalisation, static dispatch only (SD): load in cells a slot per port");
      default:
      $display("\n3 Documents' normalisation with discharge (against SD-BLM)");
    endcase
    $display("     | uniform                     | bursty                      | trans-diagonal");
    $display("load | offer  thru    delay   dis  | offer  thru    delay   dis  | offer  thru    delay   dis");
    for (int l = 0; l < NumLoads; l++) begin
      line = $sformatf("%4.2f |", load_of(l));
      for (int pt = 0; pt < NumPatterns; pt++) begin
        line = {
          line,
          $sformatf(
              " %5.3f %5.3f %7.1f%s %5.3f",
              results[table_index][pt][l].offered,
              results[table_index][pt][l].throughput,
              results[table_index][pt][l].delay,
              results[table_index][pt][l].saturated ? "*" : " ",
              results[table_index][pt][l].share
          ),
          (pt < NumPatterns - 1) ? " |" : ""
        };
      end
      $display("%s", line);
    end
  endtask

  function automatic void verdict(bit agree, string text);
    if (agree) begin
      agreements++;
    end else begin
      disagreements++;
      disagreement_lines.push_back(text);
    end
  endfunction

  function automatic string agrees(int mark);
    return (disagreements == mark) ? "agrees" : "disagrees";
  endfunction

  function automatic string point_text(point_t pt);
    return pt.saturated ? "saturated" : $sformatf("delay %0.1f", pt.delay);
  endfunction

  task automatic compare_documents();
    point_t uni;
    point_t sd;
    point_t bur;
    point_t tra;
    real    low_ratio;
    int     low_at;
    int     count;
    int     mark;
    int     at;
    int     first_sat;

    $display(
        "\n4 Beside the documents' figures (Kleban and Weclewski, section 4), documents' normalisation");
    $display(
        "figure                                      | documents        | model                       | verdict");

    // Uniform throughput, both modes
    mark      = disagreements;
    low_ratio = 1.0;
    low_at    = 0;
    for (int t = DocsSd; t <= DocsDis; t++) begin
      for (int l = 0; l < NumLoads; l++) begin
        uni = results[t][PatUniform][l];
        if (uni.throughput / uni.offered < low_ratio) begin
          low_ratio = uni.throughput / uni.offered;
          low_at    = l;
        end
        verdict(uni.throughput >= StableShare * DocThroughput * uni.offered, $sformatf(
                "uniform %4.2f %s: %5.3f delivered of %5.3f, documents 100%%", load_of(l),
                (t == DocsSd) ? "SD" : "discharge", uni.throughput, uni.offered));
      end
    end
    $display("uniform throughput, SD and SD-BLM (fig. 4)  | 100%%             | %-27s | %s",
             $sformatf("lowest %0.1f%% at %4.2f", 100.0 * low_ratio, load_of(low_at)), agrees(mark));

    // Uniform: discharge rare and delay as SD's below 0.9
    mark  = disagreements;
    count = 0;
    for (int l = 0; l < NumLoads; l++) begin
      if (load_of(l) > DocBlmLikeSdUpTo - 0.001) continue;
      uni = results[DocsDis][PatUniform][l];
      sd  = results[DocsSd][PatUniform][l];
      if (uni.share < RareShare && !uni.saturated && !sd.saturated &&
          uni.delay <= (1.0 + SameDelay) * sd.delay && uni.delay >= (1.0 - SameDelay) * sd.delay)
        count++;
      verdict(uni.share < RareShare && !uni.saturated && !sd.saturated &&
                uni.delay <= (1.0 + SameDelay) * sd.delay &&
                uni.delay >= (1.0 - SameDelay) * sd.delay, $sformatf(
              "uniform %4.2f: discharge share %0.4f, delay %0.1f against SD %0.1f, documents' SD-BLM works as SD",
              load_of(l), uni.share, uni.delay, sd.delay));
    end
    $display("uniform SD-BLM as SD below 0.9 (sec. 4)     | rare discharge   | %-27s | %s",
             $sformatf("%0d of 17 loads alike", count), agrees(mark));

    // Bursty delay above uniform
    mark  = disagreements;
    count = 0;
    for (int t = DocsSd; t <= DocsDis; t++) begin
      for (int l = 0; l < NumLoads; l++) begin
        uni = results[t][PatUniform][l];
        bur = results[t][PatBursty][l];
        if (bur.delay > uni.delay) count++;
        verdict(bur.delay > uni.delay, $sformatf(
                "bursty %4.2f %s: delay %0.1f not above uniform %0.1f", load_of(l),
                (t == DocsSd) ? "SD" : "discharge", bur.delay, uni.delay));
      end
    end
    $display("bursty b = 10 delay above uniform (fig. 7)  | every load       | %-27s | %s",
             $sformatf("%0d of %0d loads", count, 2 * NumLoads), agrees(mark));

    // SD on trans-diagonal
    mark = disagreements;
    at   = int'(DocSdTransLoad / 0.05 + 0.5) - 1;
    tra  = results[DocsSd][PatTransDiag][at];
    verdict(tra.saturated || tra.delay > DocSdTransDelay, $sformatf(
            "trans-diagonal %4.2f: SD %s, documents above 1000 slots", DocSdTransLoad,
            point_text(tra)));
    $display("trans-diagonal SD delay at 0.25 (fig. 10)   | above 1000 slots | %-27s | %s",
             point_text(tra), agrees(mark));

    mark      = disagreements;
    first_sat = NumLoads;
    for (int l = NumLoads - 1; l >= 0; l--) if (results[DocsSd][PatTransDiag][l].saturated) first_sat = l;
    tra = results[DocsSd][PatTransDiag][NumLoads-1];
    verdict(tra.saturated, $sformatf(
            "trans-diagonal 1.00: SD %5.3f delivered of %5.3f, documents below 100%%",
            tra.throughput, tra.offered));
    $display("trans-diagonal SD throughput (fig. 10)      | below 100%%       | %-27s | %s",
             $sformatf("saturated from %4.2f", load_of(first_sat)), agrees(mark));

    // SD-BLM on trans-diagonal
    mark  = disagreements;
    count = 0;
    for (int l = 0; l < NumLoads; l++) begin
      if (load_of(l) > DocBlmTransFrom + 0.001) begin
        tra = results[DocsDis][PatTransDiag][l];
        if (tra.saturated) count++;
        verdict(!tra.saturated && tra.delay < DocBlmTransDelay * NearFactor &&
                    tra.delay > DocBlmTransDelay / NearFactor, $sformatf(
                "trans-diagonal %4.2f: discharge %s, share %0.3f, documents' SD-BLM near 50 slots",
                load_of(l), point_text(tra), tra.share));
      end
    end
    $display("trans-diagonal SD-BLM above 0.3 (fig. 10)   | near 50 slots    | %-27s | %s",
             $sformatf("saturated at %0d of 14 loads", count), agrees(mark));

    mark  = disagreements;
    tra   = results[DocsDis][PatTransDiag][NumLoads-1];
    verdict(!tra.saturated, $sformatf(
            "trans-diagonal 1.00: discharge %5.3f delivered of %5.3f, documents' SD-BLM 100%%",
            tra.throughput, tra.offered));
    $display("trans-diagonal SD-BLM throughput (sec. 4)   | 100%%             | %-27s | %s",
             $sformatf("%0.1f%% at 1.00", 100.0 * tra.throughput / tra.offered), agrees(mark));

    // Differences of method, not counted
    $display("Model delays include the 7-slot lone-cell pipeline of the interface specification (6.2),");
    $display("where the documents' SD sends a selected cell in the next slot (their section 3), and");
    $display("the model's arbiter sees rows across a 40-slot fabric and orders 64 slots ahead, where");
    $display("the documents' arbiter is instantaneous. Spacing 2 lets one shift take at most one slot");
    $display("in three. The project's trans-diagonal sends 0.556 of a channel's cells to its own OM");
    $display("where the documents' sends 0.5, so static dispatch saturates at 0.225, not 0.25.");

    $display("\nDisagreements:");
    foreach (disagreement_lines[d]) $display("  %s", disagreement_lines[d]);
  endtask

  // Chassis target points: 64 to 1500-byte packets as in the testbench
  task automatic print_targets();
    point_t tra;
    real    loads[3];
    loads = '{0.3, 0.6, 0.9};
    $display("\n5 Chassis throughput target, trans-diagonal, 64 to 1500-byte packets, core normalisation");
    foreach (loads[k]) begin
      tra = run_point(0, 1, PatTransDiag, loads[k], 64, 1500);
      $display(
          "  load %4.2f: delivered %5.1f%% of offered, mean delay %0.1f slots, discharge share %0.3f, target 99%%",
          loads[k], 100.0 * tra.throughput / tra.offered, tra.delay, tra.share);
    end
  endtask

  // ==========================================================================
  // Sweep
  // ==========================================================================

  initial begin
    int scale;
    agreements    = 0;
    disagreements = 0;

    // +scale=N runs 1/N of the slots, for a quick look only
    if (!$value$plusargs("scale=%d", scale) || scale < 1) scale = 1;
    warm_slots    = WarmSlots / scale;
    measure_slots = MeasureSlots / scale;

    for (int pt = 0; pt < NumPatterns; pt++) begin
      for (int l = 0; l < NumLoads; l++) begin
        results[CoreDis][pt][l] = run_point(0, 1, pattern_e'(pt), load_of(l), PacketBytes, PacketBytes);
        results[DocsSd][pt][l]  = run_point(1, 0, pattern_e'(pt), load_of(l), PacketBytes, PacketBytes);
        results[DocsDis][pt][l] = run_point(1, 1, pattern_e'(pt), load_of(l), PacketBytes, PacketBytes);
      end
    end

    $display(
        "Model sweep: C(8,8,8), %0d-byte packets, random class, %0d warm-up and %0d measured slots",
        PacketBytes, warm_slots, measure_slots);
    $display("offer and thru in load units, delay is the mean first-stage delay in slots of the cells");
    $display("leaving in the measured slots, dis the share of slots that were discharge slots. * marks");
    $display("a point delivering under 99%% of its offered load, where queues grow without bound and");
    $display("the delay depends on the run length and on class. Discharge runs use ARB_LEAD 64 and");
    $display("the reset values of section 12.7 over a fabric of 40 slots on every link.");
    for (int t = 0; t < NumTables; t++) print_table(t);
    compare_documents();
    print_targets();
    $display("\n%0d agreements, %0d disagreements with the documents' figures", agreements,
             disagreements);
    $finish;
  end

endmodule
