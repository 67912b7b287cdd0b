// ============================================================================
// mqv_model_sweep.sv : model load sweep beside the documents' figures
// ============================================================================

// Integer indices use only their low bits
/* verilator lint_off UNUSEDSIGNAL */

module mqv_model_sweep;
  import mqv_model_pkg::*;

  // ==========================================================================
  // Experiment of the documents
  // ==========================================================================

  // verilog_format: off
  localparam int WarmSlots    = 15000;
  localparam int MeasureSlots = 35000;
  localparam int TotalSlots   = WarmSlots + MeasureSlots;
  localparam int NumLoads     = 20;
  localparam int NumPatterns  = 3;
  localparam int NumNorms     = 2;
  localparam int Cores        = 8;
  localparam int Channels     = 8;
  localparam int PacketBytes  = 240;
  localparam int BaseSeed     = 1;

  // Normalisation 0 is the core's, 1 the documents'
  localparam int NormCore = 0;
  localparam int NormDocs = 1;

  // Figures typed from Kleban and Weclewski, "Planowanie przeplywu pakietow
  // w polach Closa typu MSM z wykorzystaniem stalych schematow polaczen"
  // (packet dispatching in MSM Clos networks with static connection
  // patterns), section 4
  localparam real DocThroughput    = 1.00;    // uniform, every algorithm, fig. 4
  localparam real DocSdTransLoad   = 0.25;    // SD above 1000 slots from here, fig. 10
  localparam real DocSdTransDelay  = 1000.0;
  localparam real DocBlmTransFrom  = 0.30;    // SD-BLM near 50 slots above this load, fig. 10
  localparam real DocBlmTransDelay = 50.0;

  // A delay reads as near 50 within a factor of two
  localparam real NearFactor  = 2.0;

  // Below this share of the offered load a point is saturated
  localparam real StableShare = 0.99;
  // verilog_format: on

  typedef struct {
    real offered;
    real throughput;
    real delay;
    bit  saturated;
  } point_t;

  point_t results           [NumNorms] [NumPatterns][NumLoads];
  int     disagreements;
  int     agreements;
  string  disagreement_lines[       $];

  function automatic real load_of(int index);
    return 0.05 * real'(index + 1);
  endfunction

  // ==========================================================================
  // One point: eight cores, 64 channels, 50,000 slots
  // ==========================================================================

  function automatic point_t run_point(int norm, pattern_e pattern, real load);
    mqv_ref_model m;
    mqv_traffic   sources[Cores*Channels];
    pkt_t         p;
    point_t       result;
    real          unit;
    real          cells;

    m = new(Cores);
    m.keep_departures = 0;
    m.set_window(WarmSlots, TotalSlots);
    for (int c = 0; c < Cores * Channels; c++) begin
      sources[c] = new(
          BaseSeed + 97 * int'(pattern),
          pattern,
          load,
          c / Channels,
          c % Channels,
          PacketBytes,
          PacketBytes
      );
      if (norm == NormDocs) sources[c].set_line_rate(CellBytesPerSlot);
    end

    for (int s = 0; s < TotalSlots; s++) begin
      for (int c = 0; c < Cores * Channels; c++) begin
        if (sources[c].next_start <= s && sources[c].next(s, p)) begin
          p.arrival_slot = last_beat_slot(s, p.bytes);
          m.packet_arrival(p);
        end
      end
      m.step(s);
    end

    unit              = (norm == NormDocs) ? 1.0 : HostBytesPerSlot / CellPayload;
    cells             = real'(MeasureSlots) * Cores * Channels * unit;
    result.offered    = real'(m.offered()) / cells;
    result.throughput = real'(m.delivered()) / cells;
    result.delay      = m.mean_delay();
    result.saturated  = result.throughput < StableShare * result.offered;
    return result;
  endfunction

  // ==========================================================================
  // Printing
  // ==========================================================================

  task automatic print_table(int norm);
    string line;
    if (norm == NormCore)
      $display(
          "\n1 Core normalisation: load in 100 Gb/s per channel (0.5425 cells a slot), eight links"
      );
    else $display("\n2 Documents' normalisation: load in cells a slot per port, no speedup");
    $display("     | uniform               | bursty                | trans-diagonal");
    $display("load | offer  thru    delay  | offer  thru    delay  | offer  thru    delay");
    for (int l = 0; l < NumLoads; l++) begin
      line = $sformatf("%4.2f |", load_of(l));
      for (int pt = 0; pt < NumPatterns; pt++) begin
        line = {
          line,
          $sformatf(
              " %5.3f %5.3f %7.1f%s",
              results[norm][pt][l].offered,
              results[norm][pt][l].throughput,
              results[norm][pt][l].delay,
              results[norm][pt][l].saturated ? "*" : " "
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

  task automatic compare_documents();
    point_t uni;
    point_t bur;
    point_t tra;
    real    low_ratio;
    int     low_at;
    int     above;
    int     mark;
    int     at;
    int     first_sat;

    $display(
        "\n3 Beside the documents' figures (Kleban and Weclewski, section 4), documents' normalisation");
    $display(
        "figure                                     | documents        | model                       | verdict");

    // Uniform throughput
    mark    = disagreements;
    low_ratio = 1.0;
    low_at    = 0;
    for (int l = 0; l < NumLoads; l++) begin
      uni = results[NormDocs][PatUniform][l];
      if (uni.throughput / uni.offered < low_ratio) begin
        low_ratio = uni.throughput / uni.offered;
        low_at    = l;
      end
      verdict(uni.throughput >= StableShare * DocThroughput * uni.offered, $sformatf(
              "uniform %4.2f: %5.3f delivered of %5.3f, documents 100%%",
              load_of(
                  l
              ),
              uni.throughput,
              uni.offered
              ));
    end
    $display("uniform throughput, every load (fig. 4)    | 100%%             | %-27s | %s",
             $sformatf("lowest %0.1f%% at %4.2f", 100.0 * low_ratio, load_of(low_at)), agrees(mark
             ));

    // Bursty delay above uniform
    mark  = disagreements;
    above = 0;
    for (int l = 0; l < NumLoads; l++) begin
      uni = results[NormDocs][PatUniform][l];
      bur = results[NormDocs][PatBursty][l];
      if (bur.delay > uni.delay) above++;
      verdict(bur.delay > uni.delay, $sformatf(
              "bursty %4.2f: delay %0.1f not above uniform %0.1f", load_of(l), bur.delay, uni.delay
              ));
    end
    $display("bursty b = 10 delay above uniform (fig. 7) | every load       | %-27s | %s",
             $sformatf("%0d of %0d loads", above, NumLoads), agrees(mark));

    // SD on trans-diagonal
    mark = disagreements;
    at   = int'(DocSdTransLoad / 0.05 + 0.5) - 1;
    tra  = results[NormDocs][PatTransDiag][at];
    verdict(tra.saturated || tra.delay > DocSdTransDelay, $sformatf(
            "trans-diagonal %4.2f: SD delay %0.1f, documents above 1000 slots",
            DocSdTransLoad,
            tra.delay
            ));
    $display("trans-diagonal SD delay at 0.25 (fig. 10)  | above 1000 slots | %-27s | %s",
             tra.saturated ? "saturated" : $sformatf("%0.1f slots", tra.delay), agrees(mark));

    mark    = disagreements;
    first_sat = NumLoads;
    for (int l = NumLoads - 1; l >= 0; l--)
      if (results[NormDocs][PatTransDiag][l].saturated) first_sat = l;
    tra = results[NormDocs][PatTransDiag][NumLoads-1];
    verdict(tra.saturated, $sformatf(
            "trans-diagonal 1.00: %5.3f delivered of %5.3f, documents below 100%% for SD",
            tra.throughput,
            tra.offered
            ));
    $display("trans-diagonal SD throughput (fig. 10)     | below 100%%       | %-27s | %s",
             $sformatf("saturated from %4.2f", load_of(first_sat)), agrees(mark));

    // SD-BLM on trans-diagonal, no discharge in this release
    mark  = disagreements;
    above = 0;
    for (int l = 0; l < NumLoads; l++) begin
      if (load_of(l) > DocBlmTransFrom + 0.001) begin
        tra = results[NormDocs][PatTransDiag][l];
        if (tra.saturated) above++;
        verdict(
            !tra.saturated && tra.delay < DocBlmTransDelay * NearFactor &&
                    tra.delay > DocBlmTransDelay / NearFactor,
            $sformatf(
            "trans-diagonal %4.2f: %s, documents' SD-BLM near 50 slots",
            load_of(
                l
            ),
            tra.saturated ? "saturated" : $sformatf(
                "delay %0.1f", tra.delay
            )
            ));
      end
    end
    $display("trans-diagonal SD-BLM above 0.3 (fig. 10)  | near 50 slots    | %-27s | %s",
             $sformatf("saturated at %0d of 14 loads", above), agrees(mark));

    // Differences of method, not counted
    $display(
        "Model delays include the 7-slot lone-cell pipeline of the interface specification (6.2),");
    $display(
        "where the documents' SD sends a selected cell in the next slot (their section 3). The");
    $display("project's trans-diagonal sends 0.556 of a channel's cells to its own OM where the");
    $display(
        "documents' sends 0.5, so static dispatch saturates at 0.225 rather than 0.25. The model");
    $display("has no discharge slots in this release, so it runs as SD, not SD-BLM.");

    $display("\nDisagreements:");
    foreach (disagreement_lines[d]) $display("  %s", disagreement_lines[d]);
  endtask

  task automatic print_targets();
    point_t tra;
    $display(
        "\n4 Chassis throughput target, trans-diagonal, core normalisation, static dispatch only");
    for (int l = 5; l < NumLoads; l += 6) begin
      tra = results[NormCore][PatTransDiag][l];
      $display("  load %4.2f: delivered %5.1f%% of offered, mean delay %0.1f slots, target 99%%",
               load_of(l), 100.0 * tra.throughput / tra.offered, tra.delay);
    end
  endtask

  // ==========================================================================
  // Sweep
  // ==========================================================================

  initial begin
    agreements    = 0;
    disagreements = 0;
    for (int norm = 0; norm < NumNorms; norm++) begin
      for (int pt = 0; pt < NumPatterns; pt++) begin
        for (int l = 0; l < NumLoads; l++) begin
          results[norm][pt][l] = run_point(norm, pattern_e'(pt), load_of(l));
        end
      end
    end

    $display(
        "Model sweep: C(8,8,8), %0d-byte packets, random class, %0d warm-up and %0d measured slots",
        PacketBytes, WarmSlots, MeasureSlots);
    $display(
        "offer and thru in load units, delay is the mean first-stage delay in slots of the cells");
    $display(
        "leaving in the measured slots. * marks a point delivering under 99%% of its offered load,");
    $display(
        "where queues grow without bound and the delay depends on the run length and on class.");
    print_table(NormCore);
    print_table(NormDocs);
    compare_documents();
    print_targets();
    $display("\n%0d agreements, %0d disagreements with the documents' figures", agreements,
             disagreements);
    $finish;
  end

endmodule
