// ============================================================================
// mqv_model_pkg.sv : slot-level reference model and traffic sources
// ============================================================================

// The package file holds its classes
/* verilator lint_off DECLFILENAME */
// Integer indices use only their low bits
/* verilator lint_off UNUSEDSIGNAL */

package mqv_model_pkg;

  // ==========================================================================
  // Figures of the interface specification
  // ==========================================================================

  // verilog_format: off
  localparam int MaxCores         = 8;
  localparam int NumPorts         = 8;
  localparam int NumClasses       = 4;
  localparam int CellPayload      = 240;
  localparam int BeatBytes        = 64;
  localparam int SlotBeats        = 4;
  localparam int JoinLag          = 3;
  localparam int PickLead         = 4;
  localparam int DefaultQuantum   = 240;
  localparam int DeficitMax       = 16383;
  localparam int DeficitMin       = -16384;
  localparam int MaxVoqs          = MaxCores * MaxCores * NumPorts * NumClasses;
  localparam int MaxDrr           = MaxCores * MaxCores * NumClasses;

  // 100 Gb/s over a 10.42 ns slot
  localparam real HostBytesPerSlot = 100.0e9 * SlotBeats / 384.0e6 / 8.0;

  // Documents' normalisation, one cell per slot per port
  localparam real CellBytesPerSlot = 240.0;

  localparam int MeanBurstPackets = 10;
  localparam int NeverSlot        = 32'h7fff_ffff;
  // verilog_format: on

  // ==========================================================================
  // Shared types
  // ==========================================================================

  typedef enum int {
    PatUniform,
    PatBursty,
    PatTransDiag
  } pattern_e;

  typedef struct {
    longint id;
    int     src;
    int     chan;
    int     om;
    int     port;
    int     cls;
    int     bytes;
    int     arrival_slot;
  } pkt_t;

  typedef struct {
    longint id;
    int     cell_index;
    int     core;
    int     link;
    int     slot;
  } dep_t;

  // One packet waiting in a VOQ, cells taken from the front
  typedef struct {
    longint id;
    int     cells;
    int     next_cell;
    int     arrival_slot;
  } voq_entry_t;

  function automatic int cells_of(int bytes);
    return (bytes + CellPayload - 1) / CellPayload;
  endfunction

  // Slot of the last beat for a packet whose first beat is at phase 0
  function automatic int last_beat_slot(int start_slot, int bytes);
    int beats;
    beats = (bytes + BeatBytes - 1) / BeatBytes;
    return start_slot + (beats - 1) / SlotBeats;
  endfunction

  // ==========================================================================
  // Traffic source, one per core and channel
  // ==========================================================================

  class mqv_traffic;
    pattern_e        pattern;
    real             offered_load;
    int              core_id;
    int              channel;
    int              low_bytes;
    int              high_bytes;
    int              cores;
    real             line_bytes;

    longint unsigned state;
    longint          seq;
    int              next_start;
    real             start_prob;
    real             log_miss;
    real             burst_end_prob;

    bit              in_burst;
    int              burst_om;
    int              burst_port;
    int              burst_cls;

    function new(int seed, pattern_e pat, real load, int core, int chan, int min_bytes,
                 int max_bytes);
      pattern        = pat;
      offered_load   = load;
      core_id        = core;
      channel        = chan;
      low_bytes      = min_bytes;
      high_bytes     = (max_bytes < min_bytes) ? min_bytes : max_bytes;
      cores          = MaxCores;
      line_bytes     = HostBytesPerSlot;
      seq            = 0;
      in_burst       = 0;
      burst_end_prob = 1.0 / MeanBurstPackets;

      // Distinct streams per channel from one seed
      state          = 64'(unsigned'(seed)) * 64'h9e37_79b9 + 64'(unsigned'(core * 64 + chan + 1));
      void'(draw());
      void'(draw());
      restart(0);
    endfunction

    // ------------------------------------------------------------------------
    // PRNG (splitmix64)
    // ------------------------------------------------------------------------

    function longint unsigned draw();
      longint unsigned z;
      state = state + 64'h9e37_79b9_7f4a_7c15;
      z     = state;
      z     = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
      z     = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
      return z ^ (z >> 31);
    endfunction

    function real uniform01();
      return real'(draw() >> 11) / 9007199254740992.0;
    endfunction

    function int below(int n);
      return int'((draw() >> 33) % 64'(unsigned'(n)));
    endfunction

    // Failures before the first success, success probability start_prob
    function int gap();
      real u;
      if (start_prob >= 1.0) return 0;
      if (start_prob <= 0.0) return NeverSlot;
      u = 1.0 - uniform01();
      return ($ln(u) / log_miss > 1.0e9) ? NeverSlot : int'($floor($ln(u) / log_miss));
    endfunction

    // ------------------------------------------------------------------------
    // Rate set-up
    // ------------------------------------------------------------------------

    // Mean slots a packet holds the channel, at 256 bytes a slot on AXI
    function real mean_hold();
      longint sum_hi;
      longint sum_lo;
      sum_hi = hold_sum(high_bytes);
      sum_lo = hold_sum(low_bytes - 1);
      return real'(sum_hi - sum_lo) / real'(high_bytes - low_bytes + 1);
    endfunction

    // Sum of ceil(b / 256) over b = 1 .. n
    static function longint hold_sum(int n);
      longint q;
      longint r;
      if (n <= 0) return 0;
      q = longint'(n) / (BeatBytes * SlotBeats);
      r = longint'(n) % (BeatBytes * SlotBeats);
      return (BeatBytes * SlotBeats) * q * (q + 1) / 2 + r * (q + 1);
    endfunction

    // Packet starts are Bernoulli on the slots the channel is free, with the
    // probability raised so the long-run byte rate equals the offered load times the line rate.
    function void restart(int slot);
      real rate;
      real hold;
      real spacing;
      rate = offered_load * line_bytes / ((real'(low_bytes) + real'(high_bytes)) / 2.0);
      hold = mean_hold();
      if (rate <= 0.0) begin
        start_prob = 0.0;
      end else if (pattern == PatBursty) begin
        spacing    = MeanBurstPackets * (1.0 / rate - hold);
        start_prob = (spacing <= 0.0) ? 1.0 : 1.0 / (1.0 + spacing);
      end else begin
        spacing    = 1.0 / rate - hold + 1.0;
        start_prob = (spacing <= 1.0) ? 1.0 : 1.0 / spacing;
      end
      log_miss   = (start_prob > 0.0 && start_prob < 1.0) ? $ln(1.0 - start_prob) : -1.0;
      in_burst   = 0;
      next_start = slot + gap();
    endfunction

    // Line rate in bytes per slot, HostBytesPerSlot unless changed here
    function void set_line_rate(real bytes_per_slot, int slot = 0);
      line_bytes = bytes_per_slot;
      restart(slot);
    endfunction

    function void set_num_cores(int count, int slot = 0);
      cores = count;
      restart(slot);
    endfunction

    // Offered cells per slot
    function real cells_per_slot();
      real mean_cells;
      mean_cells = 0.0;
      for (int b = low_bytes; b <= high_bytes; b++) mean_cells += real'(cells_of(b));
      mean_cells = mean_cells / real'(high_bytes - low_bytes + 1);
      return offered_load * line_bytes / ((real'(low_bytes) + real'(high_bytes)) / 2.0) * mean_cells;
    endfunction

    // ------------------------------------------------------------------------
    // Destinations
    // ------------------------------------------------------------------------

    function void pick_destination(output int om, output int port);
      int dests;
      int own;
      int index;
      dests = cores * NumPorts;
      if (pattern == PatTransDiag) begin
        own = core_id * NumPorts + channel;
        if (uniform01() < 0.5) begin
          index = own;
        end else begin
          index = below(dests - 1);
          if (index >= own) index++;
        end
      end else begin
        index = below(dests);
      end
      om   = index / NumPorts;
      port = index % NumPorts;
    endfunction

    // ------------------------------------------------------------------------
    // One slot
    // ------------------------------------------------------------------------

    function bit next(int slot, output pkt_t p);
      int hold;

      if (slot < next_start) return 0;
      p = '{default: 0};

      p.id    = (longint'(core_id) << 48) | (longint'(channel) << 40) | seq;
      p.src   = core_id;
      p.chan  = channel;
      p.bytes = low_bytes + below(high_bytes - low_bytes + 1);
      seq++;

      if (pattern == PatBursty) begin
        if (!in_burst) begin
          pick_destination(burst_om, burst_port);
          burst_cls = below(NumClasses);
          in_burst  = 1;
        end
        p.om   = burst_om;
        p.port = burst_port;
        p.cls  = burst_cls;
      end else begin
        pick_destination(p.om, p.port);
        p.cls = below(NumClasses);
      end

      // Channel busy for the packet's beats, then idle for a drawn gap
      hold = (p.bytes + BeatBytes * SlotBeats - 1) / (BeatBytes * SlotBeats);
      if (pattern == PatBursty) begin
        if (uniform01() < burst_end_prob) begin
          in_burst   = 0;
          next_start = slot + hold + gap();
        end else begin
          next_start = slot + hold;
        end
      end else begin
        next_start = slot + hold + gap();
      end
      return 1;
    endfunction
  endclass

  // ==========================================================================
  // Reference model of dispatch and first-stage timing
  // ==========================================================================

  class mqv_ref_model;
    int               cores;

    // Queues and pick state
    voq_entry_t       voq_q           [          MaxVoqs] [       $];
    bit         [7:0] elig_ports      [           MaxDrr];
    bit         [7:0] busy_groups     [         MaxCores];
    int               drr_ptr         [           MaxDrr];
    int               deficit         [MaxDrr * NumPorts];
    int               quantum         [         MaxCores] [NumPorts];
    longint           voq_cells       [          MaxVoqs];

    // Arrivals not yet joined, kept in arrival order
    pkt_t             waiting         [                $];
    dep_t             departures      [                $];
    bit               keep_departures;
    int               last_step;
    int               late_arrivals;

    // Measurement window [window_first, window_end)
    int               window_first;
    int               window_end;
    longint           offered_cells   [         MaxCores];
    longint           delivered_cells [         MaxCores];
    longint           delay_sum       [         MaxCores];
    int               delay_max       [         MaxCores];
    longint           link_cells      [         MaxCores] [MaxCores];

    function new(int num_cores);
      cores           = (num_cores > MaxCores) ? MaxCores : num_cores;
      keep_departures = 1;
      window_first    = 0;
      window_end      = NeverSlot;
      last_step       = -1;
      late_arrivals   = 0;
      clear_stats();
      for (int c = 0; c < MaxCores; c++) reset_core(c);
    endfunction

    // ------------------------------------------------------------------------
    // Indexing
    // ------------------------------------------------------------------------

    function int voq_index(int core, int om, int port, int cls);
      return ((core * MaxCores + om) * NumPorts + port) * NumClasses + cls;
    endfunction

    function int drr_index(int core, int om, int cls);
      return (core * MaxCores + om) * NumClasses + cls;
    endfunction

    function int link_of(int core, int om);
      return (om - core + cores) % cores;
    endfunction

    // Packets of one core, VOQ and arrival slot share a key and join in an
    // order the core chooses, so their cells may trade departure slots.
    static function longint join_key(pkt_t p);
      return (longint'(p.src) << 56) | (longint'(p.om) << 48) | (longint'(p.port) << 44) |
          (longint'(p.cls) << 40) | longint'(unsigned'(p.arrival_slot));
    endfunction

    // ------------------------------------------------------------------------
    // Configuration and reset
    // ------------------------------------------------------------------------

    function void set_quantum(int core, int port, int bytes);
      quantum[core][port] = bytes;
    endfunction

    function void set_window(int first_slot, int end_slot);
      window_first = first_slot;
      window_end   = end_slot;
    endfunction

    function void clear_stats();
      for (int c = 0; c < MaxCores; c++) begin
        offered_cells[c]   = 0;
        delivered_cells[c] = 0;
        delay_sum[c]       = 0;
        delay_max[c]       = 0;
        for (int l = 0; l < MaxCores; l++) link_cells[c][l] = 0;
      end
    endfunction

    // Register reset of one core: queued cells are lost without being counted
    function void reset_core(int core);
      pkt_t kept_waiting[$];
      dep_t kept_departures[$];
      for (int om = 0; om < MaxCores; om++) begin
        for (int cls = 0; cls < NumClasses; cls++) begin
          elig_ports[drr_index(core, om, cls)] = '0;
          drr_ptr[drr_index(core, om, cls)]    = 0;
          for (int port = 0; port < NumPorts; port++) begin
            voq_q[voq_index(core, om, port, cls)].delete();
            voq_cells[voq_index(core, om, port, cls)]       = 0;
            deficit[drr_index(core, om, cls)*NumPorts+port] = 0;
          end
        end
      end
      busy_groups[core] = '0;
      for (int port = 0; port < NumPorts; port++) quantum[core][port] = DefaultQuantum;
      foreach (waiting[w]) begin
        if (waiting[w].src != core) kept_waiting.push_back(waiting[w]);
      end
      foreach (departures[d]) begin
        if (departures[d].core != core) kept_departures.push_back(departures[d]);
      end
      waiting    = kept_waiting;
      departures = kept_departures;
    endfunction

    // ------------------------------------------------------------------------
    // Arrivals
    // ------------------------------------------------------------------------

    function void packet_arrival(pkt_t p);
      int pos;

      if (p.arrival_slot >= window_first && p.arrival_slot < window_end) begin
        offered_cells[p.src] += longint'(cells_of(p.bytes));
      end

      // The join slot has already been stepped
      if (p.arrival_slot + JoinLag <= last_step) late_arrivals++;

      if (waiting.size() == 0 || waiting[$].arrival_slot <= p.arrival_slot) begin
        waiting.push_back(p);
      end else begin
        pos = waiting.size();
        while (pos > 0 && waiting[pos-1].arrival_slot > p.arrival_slot) pos--;
        waiting.insert(pos, p);
      end
    endfunction

    function void join_packet(pkt_t p);
      voq_entry_t entry;
      int         voq;
      int         drr;
      entry.id           = p.id;
      entry.cells        = cells_of(p.bytes);
      entry.next_cell    = 0;
      entry.arrival_slot = p.arrival_slot;
      voq                = voq_index(p.src, p.om, p.port, p.cls);
      drr                = drr_index(p.src, p.om, p.cls);
      voq_q[voq].push_back(entry);
      voq_cells[voq] += longint'(entry.cells);
      elig_ports[drr][p.port]  = 1'b1;
      busy_groups[p.src][p.om] = 1'b1;
    endfunction

    // ------------------------------------------------------------------------
    // Picks
    // ------------------------------------------------------------------------

    function int clamp_deficit(int value);
      if (value > DeficitMax) return DeficitMax;
      if (value < DeficitMin) return DeficitMin;
      return value;
    endfunction

    function void pick(int core, int om, int slot);
      int               cls;
      int               drr;
      int               ptr;
      int               port;
      int               voq;
      int               delay;
      bit         [7:0] ports;
      voq_entry_t       head;
      dep_t             d;

      // Strict priority
      cls = 0;
      while (cls < NumClasses && elig_ports[drr_index(core, om, cls)] == '0) cls++;
      drr   = drr_index(core, om, cls);
      ptr   = drr_ptr[drr];
      ports = elig_ports[drr];

      // Deficit round robin
      if (ports[ptr] && deficit[drr*NumPorts+ptr] > 0) begin
        port = ptr;
      end else begin
        port = ptr;
        for (int offset = 1; offset <= NumPorts; offset++) begin
          if (ports[(ptr+offset)%NumPorts]) begin
            port = (ptr + offset) % NumPorts;
            break;
          end
        end
        deficit[drr*NumPorts+port] =
            clamp_deficit(deficit[drr*NumPorts+port] + quantum[core][port]);
        drr_ptr[drr] = port;
      end

      // Oldest cell of the VOQ
      voq = voq_index(core, om, port, cls);
      head = voq_q[voq][0];
      d.id = head.id;
      d.cell_index = head.next_cell;
      d.core = core;
      d.link = link_of(core, om);
      d.slot = slot + PickLead;
      if (head.next_cell + 1 == head.cells) void'(voq_q[voq].pop_front());
      else voq_q[voq][0].next_cell = head.next_cell + 1;
      voq_cells[voq]--;
      deficit[drr*NumPorts+port] = clamp_deficit(deficit[drr*NumPorts+port] - CellPayload);

      if (voq_cells[voq] == 0) begin
        deficit[drr*NumPorts+port] = 0;
        elig_ports[drr][port]      = 1'b0;
        if (elig_ports[drr_index(
                core, om, 0
            )] == '0 && elig_ports[drr_index(
                core, om, 1
            )] == '0 && elig_ports[drr_index(
                core, om, 2
            )] == '0 && elig_ports[drr_index(
                core, om, 3
            )] == '0)
          busy_groups[core][om] = 1'b0;
      end

      // Delivered throughput and delay
      if (d.slot >= window_first && d.slot < window_end) begin
        delay = d.slot - head.arrival_slot;
        delivered_cells[core]++;
        link_cells[core][d.link]++;
        delay_sum[core] += longint'(delay);
        if (delay > delay_max[core]) delay_max[core] = delay;
      end
      if (keep_departures) departures.push_back(d);
    endfunction

    // Called once for every slot, in order
    function void step(int slot);
      while (waiting.size() > 0 && waiting[0].arrival_slot + JoinLag <= slot) begin
        join_packet(waiting.pop_front());
      end

      for (int core = 0; core < cores; core++) begin
        if (busy_groups[core] != '0) begin
          for (int om = 0; om < cores; om++) if (busy_groups[core][om]) pick(core, om, slot);
        end
      end
      last_step = slot;
    endfunction

    function bit pop_departure(output dep_t d);
      d = '{default: 0};
      if (departures.size() == 0) return 0;
      d = departures.pop_front();
      return 1;
    endfunction

    // ------------------------------------------------------------------------
    // Results
    // ------------------------------------------------------------------------

    function int voq_depth(int core, int om, int port, int cls);
      return int'(voq_cells[voq_index(core, om, port, cls)]);
    endfunction

    function longint cells_held(int core = -1);
      longint total;
      total = 0;
      for (int c = 0; c < cores; c++) begin
        if (core < 0 || core == c) begin
          for (int voq = voq_index(c, 0, 0, 0); voq < voq_index(c + 1, 0, 0, 0); voq++) begin
            total += voq_cells[voq];
          end
          foreach (waiting[w]) begin
            if (waiting[w].src == c) total += longint'(cells_of(waiting[w].bytes));
          end
        end
      end
      return total;
    endfunction

    function longint offered(int core = -1);
      longint total;
      total = 0;
      for (int c = 0; c < cores; c++) if (core < 0 || core == c) total += offered_cells[c];
      return total;
    endfunction

    function longint delivered(int core = -1);
      longint total;
      total = 0;
      for (int c = 0; c < cores; c++) if (core < 0 || core == c) total += delivered_cells[c];
      return total;
    endfunction

    function real mean_delay(int core = -1);
      longint sum;
      longint count;
      sum   = 0;
      count = 0;
      for (int c = 0; c < cores; c++) begin
        if (core < 0 || core == c) begin
          sum += delay_sum[c];
          count += delivered_cells[c];
        end
      end
      return (count == 0) ? 0.0 : real'(sum) / real'(count);
    endfunction

    function int max_delay(int core = -1);
      int worst;
      worst = 0;
      for (int c = 0; c < cores; c++) begin
        if ((core < 0 || core == c) && delay_max[c] > worst) worst = delay_max[c];
      end
      return worst;
    endfunction
  endclass

  // ==========================================================================
  // Input-side credits (interface section 14)
  // ==========================================================================

  // Grants are an input stream of the model, as packet arrivals are. Each
  // event is the amount by which a VOQ's G grew when the IM applied a grant
  // field, with the cycle in which the field was presented.
  typedef struct {
    longint cycle;
    int     amount;
  } credit_ev_t;

  // verilog_format: off
  localparam int CreditLagCycles = 2;
  localparam int FoldLagCycles   = 64;
  // verilog_format: on

  class mqv_credit_in;
    bit         enabled;
    longint     granted    [MaxVoqs];
    longint     picked     [MaxVoqs];
    longint     appended   [MaxVoqs];
    credit_ev_t grant_q    [MaxVoqs] [$];
    credit_ev_t append_q   [MaxVoqs] [$];
    longint     pick_q     [MaxVoqs] [$];

    function new();
      enabled = 0;
      for (int v = 0; v < MaxVoqs; v++) clear_voq(v);
    endfunction

    function void clear_voq(int voq);
      granted[voq]  = 0;
      picked[voq]   = 0;
      appended[voq] = 0;
      grant_q[voq].delete();
      append_q[voq].delete();
      pick_q[voq].delete();
    endfunction

    // Events of one VOQ arrive in cycle order
    function void grant(int voq, longint cycle, int amount);
      credit_ev_t ev;
      ev.cycle  = cycle;
      ev.amount = amount;
      grant_q[voq].push_back(ev);
    endfunction

    // Grants presented up to cycle, older events folded into the total
    function longint granted_by(int voq, longint cycle);
      longint total;
      while (grant_q[voq].size() > 0 && grant_q[voq][0].cycle + FoldLagCycles < cycle) begin
        granted[voq] += grant_q[voq][0].amount;
        void'(grant_q[voq].pop_front());
      end
      total = granted[voq];
      foreach (grant_q[voq][k]) if (grant_q[voq][k].cycle <= cycle) total += grant_q[voq][k].amount;
      return total;
    endfunction

    // Appends are a stream too: the IBM's enqueue events, E of section 14.1
    function void append(int voq, longint cycle, int cells);
      credit_ev_t ev;
      ev.cycle  = cycle;
      ev.amount = cells;
      append_q[voq].push_back(ev);
    endfunction

    function longint appended_by(int voq, longint cycle);
      longint total;
      while (append_q[voq].size() > 0 && append_q[voq][0].cycle + FoldLagCycles < cycle) begin
        appended[voq] += append_q[voq][0].amount;
        void'(append_q[voq].pop_front());
      end
      total = appended[voq];
      foreach (append_q[voq][k])
      if (append_q[voq][k].cycle <= cycle) total += append_q[voq][k].amount;
      return total;
    endfunction

    function longint picked_by(int voq, longint cycle);
      longint total;
      while (pick_q[voq].size() > 0 && pick_q[voq][0] + FoldLagCycles < cycle) begin
        picked[voq]++;
        void'(pick_q[voq].pop_front());
      end
      total = picked[voq];
      foreach (pick_q[voq][k]) if (pick_q[voq][k] <= cycle) total++;
      return total;
    endfunction

    function longint picks_all(int voq);
      return picked[voq] + longint'(pick_q[voq].size());
    endfunction

    // A pick handshaken in cycle needs the balance of cycle - 2 to exceed
    // the picks of cycle - 1, that is every earlier pick against the grants
    // presented up to cycle - 2
    function bit may_pick(int voq, longint cycle);
      if (!enabled) return 1;
      return pick_room(voq, cycle) > 0;
    endfunction

    // Picks that the grants presented up to cycle - 2 still allow
    function longint pick_room(int voq, longint cycle);
      return granted_by(voq, cycle - CreditLagCycles) - picks_all(voq);
    endfunction

    function void take(int voq, longint cycle);
      pick_q[voq].push_back(cycle);
    endfunction

    // Balance presented in cycle, counting the events up to cycle - 2
    function longint balance_at(int voq, longint cycle);
      return granted_by(voq, cycle - CreditLagCycles) - picked_by(voq, cycle - CreditLagCycles);
    endfunction

    // Waiting cells E - S presented in cycle, with the same lag
    function longint waiting_at(int voq, longint cycle);
      return appended_by(voq, cycle - CreditLagCycles) - picked_by(voq, cycle - CreditLagCycles);
    endfunction
  endclass

endpackage
