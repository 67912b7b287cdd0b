// ============================================================================
// mqv_dis_model_pkg.sv : chassis model with overload rows and discharge
// ============================================================================

// The package file holds its classes
/* verilator lint_off DECLFILENAME */
// Integer indices use only their low bits
/* verilator lint_off UNUSEDSIGNAL */

package mqv_dis_model_pkg;

  import mqv_model_pkg::*;

  // ==========================================================================
  // Figures of the interface specification, section 12
  // ==========================================================================

  // verilog_format: off
  localparam int TableSlots     = 128;
  localparam int WindowSlots    = 64;
  localparam int HistSlots      = 256;
  localparam int StageLead      = 6;
  localparam int RowLag         = 3;
  localparam int TakeLag        = 2;
  localparam int CopyEntries    = 4;
  localparam int DischargeCells = 8;
  localparam int StaticHeld     = 4;
  localparam int ArbTxHold      = 3;
  localparam int DefaultLead    = 64;
  localparam int DefaultSpacing = 2;
  localparam int DefaultRowAge  = 16;
  localparam int DefaultLoadOn  = 8;
  localparam int DefaultLoadOff = 4;
  localparam int StaticShift    = -1;
  localparam int SlotCycles     = 4;
  localparam int SnapPhase      = 1;
  // verilog_format: on

  // One cell in a TX queue
  typedef struct {
    longint id;
    int     cell_index;
    int     arrival_slot;
    int     due;
  } cell_t;

  // One header's decision entries on their way to a core over RX link link,
  // or the arbiter core's own decision with link -1
  typedef struct {
    int        core;
    int        link;
    int        first_target;
    bit [15:0] entries;
  } copy_t;

  typedef struct {
    int       slot;
    bit [7:0] row;
  } row_arrival_t;

  typedef struct {
    int slot;
    int lead;
  } lead_change_t;

  typedef struct {
    int       core;
    int       slot;
    bit [7:0] mask;
  } tx_change_t;

  typedef struct {
    int core;
    int slot;
    int on_count;
    int off_count;
  } load_change_t;

  // A staging that the read budget ended, as the core reported it
  typedef struct {
    int group;
    int made;
    int stage_cycle;
  } refusal_t;

  // Picks that an ended staging left, for the rows of the two slots after it
  typedef struct {
    int target;
    int om;
    int unmade;
    int stage_cycle;
  } shortfall_t;

  // {discharge, shift} of one decision entry, as in the header
  function automatic bit [3:0] entry_of(int shift);
    return (shift < 0) ? 4'h0 : {1'b1, 3'(shift)};
  endfunction

  function automatic int shift_of(bit [3:0] entry);
    return entry[3] ? int'(entry[2:0]) : StaticShift;
  endfunction

  function automatic int mod_of(int value, int base);
    return ((value % base) + base) % base;
  endfunction

  // ==========================================================================
  // Chassis model: dispatch, load monitor, arbiter and discharge slots
  // ==========================================================================

  class mqv_dis_model;
    int                   cores;

    // Configuration
    int                   arb_core;
    int                   lead;
    int                   spacing;
    int                   row_age;
    int                   load_on            [         MaxCores];
    int                   load_off           [         MaxCores];
    load_change_t         load_changes       [                $];
    int                   quiet_until;
    bit             [7:0] tx_enable          [         MaxCores];
    bit             [7:0] tx_hist            [         MaxCores] [HistSlots];
    int                   tx_tag             [         MaxCores] [HistSlots];
    tx_change_t           tx_changes         [                $];
    int                   arrive_after       [         MaxCores] [MaxCores];
    lead_change_t         lead_changes       [                $];

    // Queues and pick state
    voq_entry_t           voq_q              [          MaxVoqs] [       $];
    bit             [7:0] elig_ports         [           MaxDrr];
    bit             [7:0] busy_groups        [         MaxCores];
    int                   drr_ptr            [           MaxDrr];
    int                   deficit            [MaxDrr * NumPorts];
    int                   quantum            [         MaxCores] [NumPorts];
    longint               voq_cells          [          MaxVoqs];
    int                   waiting_cells      [         MaxCores] [MaxCores];
    pkt_t                 waiting            [                $];

    // TX queues, [core][link]
    cell_t                static_q           [         MaxCores] [MaxCores] [$];
    cell_t                staged_q           [         MaxCores] [MaxCores] [$];
    int                   stage_busy_to      [         MaxCores] [MaxCores];

    // Load monitor
    bit             [7:0] row_reg            [         MaxCores];
    bit             [7:0] row_hist           [         MaxCores] [HistSlots];

    // TX links seen at the ports with link sleep on (section 15.2)
    bit             [7:0] seen_sent          [         MaxCores] [HistSlots];
    bit             [7:0] seen_awake         [         MaxCores] [HistSlots];
    int                   seen_tag           [         MaxCores] [HistSlots];

    // Decision tables, indexed by target mod 128, shift or StaticShift
    int                   table_shift        [         MaxCores] [TableSlots];
    int                   table_target       [         MaxCores] [TableSlots];
    bit                   table_counted      [         MaxCores] [TableSlots];
    int                   held_toward        [         MaxCores] [MaxCores];
    copy_t                copy_ring          [       TableSlots] [MaxCores + 1] [$];
    int                   staged_shift       [         MaxCores] [HistSlots];
    int                   staged_tag         [         MaxCores] [HistSlots];
    int                   depart_shift       [         MaxCores];
    int                   next_shift         [         MaxCores];
    int                   lead_hist          [        HistSlots];
    int                   copy_first;
    bit             [15:0] copy_entries;

    // Arbiter engine
    int                   arb_shift          [        HistSlots];
    int                   arb_tag            [        HistSlots];
    int                   rr_ptr;
    row_arrival_t         row_arrivals       [         MaxCores] [$];
    int                   row_newest_slot    [         MaxCores];
    bit             [7:0] row_newest         [         MaxCores];
    bit                   row_have           [         MaxCores];

    // What the cores sent in the last slot stepped
    int                   sent_slot;
    int                   sent_shift         [         MaxCores];
    bit             [7:0] sent_row           [         MaxCores];
    bit             [6:0] sent_target;
    bit             [15:0] sent_entries;

    // Input-side credits, off until a test feeds grants
    mqv_credit_in         credit;

    // Read budget of section 6.4, taken from the cores when followed
    bit                   follow_budget;
    bit             [7:0] budget_defer       [         MaxCores] [int];
    refusal_t             budget_refusal     [         MaxCores] [int];
    shortfall_t           shortfall          [         MaxCores] [HistSlots];
    longint               defer_count;
    longint               defer_idle;
    longint               refuse_count;
    longint               refuse_unmade;
    longint               refuse_dry;
    longint               refuse_bad;
    int                   budget_shown;

    // Departures and measurement window [window_first, window_end)
    dep_t                 departures         [                $];
    bit                   keep_departures;
    int                   first_step;
    int                   last_step;
    int                   late_arrivals;
    int                   window_first;
    int                   window_end;
    longint               offered_cells      [         MaxCores];
    longint               delivered_cells    [         MaxCores];
    longint               delay_sum          [         MaxCores];
    int                   delay_max          [         MaxCores];
    longint               window_slots;
    longint               window_dis_slots;

    // Counters of section 12.7 and model anomalies
    longint               dis_slots          [         MaxCores];
    longint               dis_late           [         MaxCores];
    longint               arb_orders;
    longint               idle_fill          [         MaxCores] [MaxCores];
    longint               stage_drop         [         MaxCores] [MaxCores];
    longint               pushed_static      [         MaxCores];
    longint               full_discharges    [         MaxCores];
    longint               contradictions;
    longint               asleep_due;
    longint               asleep_holds;

    // Load monitor trace of one core and OM over [trace_from, trace_to]
    int                   trace_core;
    int                   trace_om;
    int                   trace_from;
    int                   trace_to;

    function new(int num_cores);
      cores           = (num_cores > MaxCores) ? MaxCores : num_cores;
      arb_core        = -1;
      lead            = DefaultLead;
      spacing         = DefaultSpacing;
      row_age         = DefaultRowAge;
      set_load(DefaultLoadOn, DefaultLoadOff);
      quiet_until     = 0;
      keep_departures = 1;
      window_first    = 0;
      window_end      = NeverSlot;
      first_step      = -1;
      last_step       = -1;
      late_arrivals   = 0;
      rr_ptr          = 0;
      arb_orders      = 0;
      contradictions  = 0;
      asleep_due      = 0;
      asleep_holds    = 0;
      credit          = new();
      follow_budget   = 0;
      defer_count     = 0;
      defer_idle      = 0;
      refuse_count    = 0;
      refuse_unmade   = 0;
      refuse_dry      = 0;
      refuse_bad      = 0;
      budget_shown    = 0;
      trace_core      = -1;
      sent_slot       = -1;
      copy_first      = 0;
      copy_entries    = '0;
      for (int k = 0; k < HistSlots; k++) lead_hist[k] = DefaultLead;
      for (int c = 0; c < MaxCores; c++) begin
        tx_enable[c] = 8'hFF;
        for (int k = 0; k < HistSlots; k++) tx_tag[c][k] = -1;
        for (int k = 0; k < HistSlots; k++) seen_tag[c][k] = -1;
        for (int l = 0; l < MaxCores; l++) arrive_after[l][c] = 1;
      end
      for (int k = 0; k < HistSlots; k++) begin
        arb_shift[k] = StaticShift;
        arb_tag[k]   = -1;
      end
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

    static function longint join_key(pkt_t p);
      return mqv_ref_model::join_key(p);
    endfunction

    // ------------------------------------------------------------------------
    // Configuration
    // ------------------------------------------------------------------------

    function void set_quantum(int core, int port, int bytes);
      quantum[core][port] = bytes;
    endfunction

    function void set_window(int first_slot, int end_slot);
      window_first = first_slot;
      window_end   = end_slot;
    endfunction

    // Core hosting the engine, or -1 for a chassis without discharge
    function void set_arbiter(int core);
      arb_core = core;
    endfunction

    function void set_lead(int slots);
      lead = slots;
      for (int k = 0; k < HistSlots; k++) lead_hist[k] = slots;
    endfunction

    // ARB_LEAD applied by a commit in slot, with its quiet period
    function void change_lead(int slot, int slots);
      lead_change_t change;
      change.slot = slot;
      change.lead = slots;
      lead_changes.push_back(change);
    endfunction

    function void set_spacing(int slots);
      spacing = (slots < 2) ? 2 : slots;
    endfunction

    function void set_row_age(int slots);
      row_age = slots;
    endfunction

    function void set_load(int on_count, int off_count);
      for (int c = 0; c < MaxCores; c++) begin
        load_on[c]  = on_count;
        load_off[c] = off_count;
      end
    endfunction

    // LOAD_THRESH of one core applied by a commit in slot, kept in slot order
    function void change_load(int core, int slot, int on_count, int off_count);
      load_change_t change;
      int           at;
      change.core      = core;
      change.slot      = slot;
      change.on_count  = on_count;
      change.off_count = off_count;
      at               = load_changes.size();
      while (at > 0 && load_changes[at-1].slot > slot) at--;
      load_changes.insert(at, change);
    endfunction

    function void apply_load(int slot);
      while (load_changes.size() > 0 && load_changes[0].slot <= slot) begin
        load_on[load_changes[0].core]  = load_changes[0].on_count;
        load_off[load_changes[0].core] = load_changes[0].off_count;
        void'(load_changes.pop_front());
      end
    endfunction

    function void set_tx_enable(int core, bit [7:0] mask);
      tx_enable[core] = mask;
    endfunction

    // TX_ENABLE applied by a commit in phase 0 of slot, acting from phase 1.
    // Picks of that slot see the new mask, and a link reads it for its cell
    // of slot + 2 (sections 5.2 and 9.1).
    function void change_tx_enable(int core, int slot, bit [7:0] mask);
      tx_change_t change;
      change.core = core;
      change.slot = slot;
      change.mask = mask;
      tx_changes.push_back(change);
    endfunction

    // Mask in force in phases 1 to 3 of slot
    function bit [7:0] tx_mask(int core, int slot);
      int index;
      index = mod_of(slot, HistSlots);
      return (tx_tag[core][index] == slot) ? tx_hist[core][index] : tx_enable[core];
    endfunction

    // Links that send a cell in slot. The arbiter core keeps a cleared link
    // sending three slots longer, so its last copies still leave.
    function bit [7:0] tx_sends(int core, int slot);
      bit [7:0] mask;
      mask = tx_mask(core, slot - 2);
      if (core == arb_core)
        for (int k = 1; k <= ArbTxHold; k++) mask |= tx_mask(core, slot - 2 - k);
      return mask;
    endfunction

    // Cells of slot seen on the TX links of core: links that sent any cell,
    // and links that sent DATA or IDLE. The model takes the sleep state from
    // these rather than running the sleep rules of section 15.2.
    function void observe_links(int core, int slot, bit [7:0] sent, bit [7:0] awake);
      int index;
      index                    = mod_of(slot, HistSlots);
      seen_sent[core][index]  = sent;
      seen_awake[core][index] = awake;
      seen_tag[core][index]   = slot;
    endfunction

    // Links that would send in slot but were seen silent (SLEEP or WAKE)
    function bit [7:0] quiet_links(int core, int slot);
      int index;
      index = mod_of(slot, HistSlots);
      if (seen_tag[core][index] != slot) return '0;
      return tx_sends(core, slot) & ~seen_sent[core][index];
    endfunction

    // Links AWAKE in slot that send no SLEEP cell in it, all of them where
    // nothing was seen
    function bit [7:0] awake_links(int core, int slot);
      int index;
      index = mod_of(slot, HistSlots);
      return (seen_tag[core][index] == slot) ? seen_awake[core][index] : '1;
    endfunction

    // Engine quiet before this slot: the arbiter core's first sync slot
    // plus L + 4 (section 12.6)
    function void set_quiet_until(int slot);
      quiet_until = slot;
    endfunction

    // One-way latency in cycles from TX beat 0 on link to RX beat 0 at core.
    // The cell arrives in the slot of its last beat.
    function void set_latency(int link, int core, int cycles);
      arrive_after[link][core] = (cycles + SlotBeats - 1) / SlotBeats;
    endfunction

    function void clear_stats();
      window_slots     = 0;
      window_dis_slots = 0;
      for (int c = 0; c < MaxCores; c++) begin
        offered_cells[c]   = 0;
        delivered_cells[c] = 0;
        delay_sum[c]       = 0;
        delay_max[c]       = 0;
      end
    endfunction

    function void reset_core(int core);
      for (int om = 0; om < MaxCores; om++) begin
        waiting_cells[core][om] = 0;
        stage_busy_to[core][om] = -1;
        static_q[core][om].delete();
        staged_q[core][om].delete();
        idle_fill[core][om]  = 0;
        stage_drop[core][om] = 0;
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
      row_reg[core]     = '0;
      for (int om = 0; om < MaxCores; om++) held_toward[core][om] = 0;
      depart_shift[core] = StaticShift;
      next_shift[core]   = StaticShift;
      sent_shift[core]   = StaticShift;
      sent_row[core]     = '0;
      row_have[core]     = 0;
      row_arrivals[core].delete();
      dis_slots[core]     = 0;
      dis_late[core]      = 0;
      pushed_static[core] = 0;
      full_discharges[core] = 0;
      for (int port = 0; port < NumPorts; port++) quantum[core][port] = DefaultQuantum;
      for (int v = voq_index(core, 0, 0, 0); v < voq_index(core + 1, 0, 0, 0); v++)
        credit.clear_voq(v);
      for (int k = 0; k < HistSlots; k++) begin
        row_hist[core][k]         = '0;
        staged_shift[core][k]     = StaticShift;
        staged_tag[core][k]       = -1;
        shortfall[core][k].target = -1;
      end
      for (int k = 0; k < TableSlots; k++) begin
        table_shift[core][k]   = StaticShift;
        table_target[core][k]  = -1;
        table_counted[core][k] = 0;
      end
    endfunction

    // ------------------------------------------------------------------------
    // Arrivals and joins
    // ------------------------------------------------------------------------

    function void packet_arrival(pkt_t p);
      int pos;
      if (p.arrival_slot >= window_first && p.arrival_slot < window_end) begin
        offered_cells[p.src] += longint'(cells_of(p.bytes));
      end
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
      entry.id           = p.id;
      entry.cells        = cells_of(p.bytes);
      entry.next_cell    = 0;
      entry.arrival_slot = p.arrival_slot;
      voq                = voq_index(p.src, p.om, p.port, p.cls);
      voq_q[voq].push_back(entry);
      voq_cells[voq] += longint'(entry.cells);
      waiting_cells[p.src][p.om] += entry.cells;
      elig_ports[drr_index(p.src, p.om, p.cls)][p.port] = 1'b1;
      busy_groups[p.src][p.om] = 1'b1;
    endfunction

    // ------------------------------------------------------------------------
    // One pick by the class and port rules of section 6.2
    // ------------------------------------------------------------------------

    function int clamp_deficit(int value);
      if (value > DeficitMax) return DeficitMax;
      if (value < DeficitMin) return DeficitMin;
      return value;
    endfunction

    function cell_t pick(int core, int om, longint cycle, longint taken);
      int         cls;
      int         drr;
      int         ptr;
      int         port;
      int         voq;
      bit   [7:0] ports;
      voq_entry_t head;
      cell_t      item;

      // Strict priority
      cls = 0;
      while (cls < NumClasses && (elig_ports[drr_index(
                 core, om, cls
             )] & credited_ports(
                 core, om, cls, cycle
             )) == '0)
        cls++;
      drr   = drr_index(core, om, cls);
      ptr   = drr_ptr[drr];
      ports = elig_ports[drr] & credited_ports(core, om, cls, cycle);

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
      voq                = voq_index(core, om, port, cls);
      head               = voq_q[voq][0];
      item.id            = head.id;
      item.cell_index    = head.next_cell;
      item.arrival_slot  = head.arrival_slot;
      item.due           = 0;
      if (head.next_cell + 1 == head.cells) void'(voq_q[voq].pop_front());
      else voq_q[voq][0].next_cell = head.next_cell + 1;
      voq_cells[voq]--;
      waiting_cells[core][om]--;
      credit.take(voq, taken);
      deficit[drr*NumPorts+port] = clamp_deficit(deficit[drr*NumPorts+port] - CellPayload);

      if (voq_cells[voq] == 0) begin
        deficit[drr*NumPorts+port] = 0;
        elig_ports[drr][port]      = 1'b0;
        if (elig_ports[drr_index(core, om, 0)] == '0 && elig_ports[drr_index(core, om, 1)] == '0 &&
            elig_ports[drr_index(core, om, 2)] == '0 && elig_ports[drr_index(core, om, 3)] == '0)
          busy_groups[core][om] = 1'b0;
      end
      return item;
    endfunction

    // ------------------------------------------------------------------------
    // Credits (section 14): eligibility by balance and the credited load
    // ------------------------------------------------------------------------

    // A VOQ's grants, as the IM applied them in cycle (testbench numbering)
    function void credit_grant(int core, int om, int port, int cls, longint cycle, int amount);
      credit.grant(voq_index(core, om, port, cls), cycle, amount);
    endfunction

    // A packet appended to a VOQ by the IBM's enqueue event in cycle
    function void credit_append(int core, int om, int port, int cls, longint cycle, int cells);
      credit.append(voq_index(core, om, port, cls), cycle, cells);
    endfunction

    // Every pick of a slot is judged at the dispatcher's snapshot in phase 1
    // and booked there. A static pick is handshaken by the end of the slot,
    // which is all the load monitor of the next slot can see. Staging picks
    // count as picks of the staging slot for W, in the balance as in the
    // joined cells, although some are handshaken in the slot after.
    function longint snap_cycle(int slot);
      return longint'(slot) * SlotCycles + SnapPhase;
    endfunction

    function bit [7:0] credited_ports(int core, int om, int cls, longint cycle);
      bit [7:0] ports;
      if (!credit.enabled) return '1;
      for (int port = 0; port < NumPorts; port++)
        ports[port] = credit.may_pick(voq_index(core, om, port, cls), cycle);
      return ports;
    endfunction

    function bit group_ready(int core, int om, longint cycle);
      if (!busy_groups[core][om]) return 0;
      if (!credit.enabled) return 1;
      for (int cls = 0; cls < NumClasses; cls++)
        if ((elig_ports[drr_index(core, om, cls)] & credited_ports(core, om, cls, cycle)) != '0)
          return 1;
      return 0;
    endfunction

    // W of section 12.1: cells joined and not picked, each VOQ limited to
    // its balance. The cores match this count. With the waiting cells E - S
    // of section 14.1 in place of the joined cells, which count a packet
    // from its enqueue event, rows differ from the cores' in every loaded
    // discharge test, so that reading is only shown in the trace.
    function int load_count(int core, int om, int slot);
      int     total;
      int     voq;
      longint limit;
      if (!credit.enabled) return waiting_cells[core][om];
      total = 0;
      for (int port = 0; port < NumPorts; port++) begin
        for (int cls = 0; cls < NumClasses; cls++) begin
          voq = voq_index(core, om, port, cls);
          if (voq_cells[voq] == 0) continue;
          limit = credit.balance_at(voq, snap_cycle(slot));
          if (limit < 0) limit = 0;
          total += int'((voq_cells[voq] < limit) ? voq_cells[voq] : limit);
        end
      end
      return total;
    endfunction

    // The same sum with E - S as the waiting cells
    function int appended_load(int core, int om, int slot);
      int     total;
      int     voq;
      longint waiting;
      longint limit;
      total = 0;
      for (int port = 0; port < NumPorts; port++) begin
        for (int cls = 0; cls < NumClasses; cls++) begin
          voq     = voq_index(core, om, port, cls);
          waiting = credit.waiting_at(voq, snap_cycle(slot));
          limit   = credit.balance_at(voq, snap_cycle(slot));
          if (waiting <= 0 || limit <= 0) continue;
          total += int'((waiting < limit) ? waiting : limit);
        end
      end
      return total;
    endfunction

    // ------------------------------------------------------------------------
    // Read budget (section 6.4), fed from the core ahead of the step
    // ------------------------------------------------------------------------

    // Groups that the core deferred in the static picks of slot
    function void defer_groups(int core, int slot, bit [7:0] groups);
      budget_defer[core][slot] = groups;
    endfunction

    // Staging of target that the budget ended in staging cycle stage_cycle,
    // after made picks
    function void refuse_stage(int core, int target, int group, int made, int stage_cycle);
      refusal_t refusal;
      refusal.group                = group;
      refusal.made                 = made;
      refusal.stage_cycle          = stage_cycle;
      budget_refusal[core][target] = refusal;
    endfunction

    function void budget_note(string what);
      if (budget_shown < 10) $display("  model: %s", what);
      budget_shown++;
    endfunction

    // Joined and credited cells of a group that a pick in cycle could take
    function int eligible_cells(int core, int om, longint cycle);
      int     total;
      int     voq;
      longint room;
      total = 0;
      for (int port = 0; port < NumPorts; port++) begin
        for (int cls = 0; cls < NumClasses; cls++) begin
          voq  = voq_index(core, om, port, cls);
          room = voq_cells[voq];
          if (credit.enabled) begin
            longint allowed;
            allowed = credit.pick_room(voq, cycle);
            if (allowed < room) room = allowed;
          end
          if (room > 0) total += int'(room);
        end
      end
      return total;
    endfunction

    // Picks left out by an ended staging that slot still counts as made.
    // The row of T - 5 counts them when the refusal came in staging cycle 3
    // or later, and the row of T - 4 when it came in cycle 7.
    function int unmade_picks(int core, int om, int slot);
      int total;
      total = 0;
      for (int ahead = StageLead - 2; ahead <= StageLead - 1; ahead++) begin
        shortfall_t entry;
        entry = shortfall[core][mod_of(slot + ahead, HistSlots)];
        if (entry.target != slot + ahead || entry.om != om) continue;
        if (entry.stage_cycle >= ((ahead == StageLead - 1) ? 3 : 7)) total += entry.unmade;
      end
      return total;
    endfunction

    // ------------------------------------------------------------------------
    // Decision tables
    // ------------------------------------------------------------------------

    function int held_shift(int core, int target);
      int index;
      index = mod_of(target, TableSlots);
      return (table_target[core][index] == target) ? table_shift[core][index] : StaticShift;
    endfunction

    // Window rule of section 12.4, in seven-bit slot numbers. A static entry
    // writes nothing and the first discharge taken for a target stays. An
    // entry taken before its staging slot counts in H until that slot.
    function void table_write(int core, int slot, int target, int shift);
      int index;
      int ahead;
      ahead = mod_of(target - slot, TableSlots);
      if (shift < 0 || ahead < 1 || ahead > WindowSlots) return;
      index = mod_of(target, TableSlots);
      if (table_shift[core][index] >= 0) return;
      table_shift[core][index]   = shift;
      table_target[core][index]  = slot + ahead;
      table_counted[core][index] = ahead >= StageLead;
      if (ahead >= StageLead) held_toward[core][(core+shift)%cores]++;
    endfunction

    function void table_clear(int core, int target);
      int index;
      index = mod_of(target, TableSlots);
      if (table_target[core][index] == target) begin
        table_shift[core][index]  = StaticShift;
        table_target[core][index] = -1;
      end
    endfunction

    function void send_copy(int core, int link, int take, int first_target, bit [15:0] entries);
      copy_t copy;
      copy.core         = core;
      copy.link         = link;
      copy.first_target = first_target;
      copy.entries      = entries;
      copy_ring[mod_of(take, TableSlots)][link+1].push_back(copy);
    endfunction

    function int arb_decision(int target);
      int index;
      index = mod_of(target, HistSlots);
      return (arb_tag[index] == target) ? arb_shift[index] : StaticShift;
    endfunction

    // ------------------------------------------------------------------------
    // Slot start: tables, lead, joins, rows, picks
    // ------------------------------------------------------------------------

    // The arbiter's own decision first, then copies by RX link number
    function void take_copies(int slot);
      copy_t copy;
      int    index;
      index = mod_of(slot, TableSlots);
      for (int link = 0; link <= cores; link++) begin
        while (copy_ring[index][link].size() > 0) begin
          copy = copy_ring[index][link].pop_front();
          for (int e = 0; e < CopyEntries; e++)
            table_write(copy.core, slot, copy.first_target + e, shift_of(copy.entries[4*e+:4]));
        end
      end
    endfunction

    // A change from a slot before the first step also enters the history
    function void apply_lead(int slot);
      int longer;
      int from;
      while (lead_changes.size() > 0 && lead_changes[0].slot <= slot) begin
        from = lead_changes[0].slot;
        if (lead_changes[0].lead != lead) begin
          longer      = (lead_changes[0].lead > lead) ? lead_changes[0].lead : lead;
          quiet_until = (from + longer + 4 > quiet_until) ? from + longer + 4 : quiet_until;
          lead        = lead_changes[0].lead;
          for (int s = (slot - from < HistSlots) ? from : slot - HistSlots + 1; s < slot; s++)
            lead_hist[mod_of(s, HistSlots)] = lead;
        end
        void'(lead_changes.pop_front());
      end
    endfunction

    // Net count N = W - 8H with hysteresis, before the picks of the slot.
    // The discharge of slot + 5 staged in the slot before and leaves H now,
    // and every one of its picks counts as made in the staging slot.
    function void update_row(int core, int slot);
      int net;
      int index;
      index = mod_of(slot + StageLead - 1, TableSlots);
      if (table_counted[core][index] && table_target[core][index] == slot + StageLead - 1) begin
        held_toward[core][(core+table_shift[core][index])%cores]--;
        table_counted[core][index] = 0;
      end
      for (int om = 0; om < cores; om++) begin
        net = load_count(core, om, slot) - unmade_picks(core, om, slot) -
            DischargeCells * held_toward[core][om];
        if (net >= load_on[core]) row_reg[core][om] = 1'b1;
        else if (net < load_off[core]) row_reg[core][om] = 1'b0;
        if (core == trace_core && om == trace_om && slot >= trace_from && slot <= trace_to)
          $display("  model trace slot %0d core %0d OM %0d: W %0d (%0d with E - S), H %0d, N %0d, row %02h",
                   slot, core, om, load_count(core, om, slot), appended_load(core, om, slot),
                   held_toward[core][om], net, row_reg[core]);
        if (core == trace_core && om == trace_om && slot >= trace_from && slot <= trace_to)
          trace_voqs(core, om, slot);
      end
      row_hist[core][mod_of(slot, HistSlots)] = row_reg[core];
    endfunction

    // Joined cells not picked and balance of every busy VOQ of the trace
    function void trace_voqs(int core, int om, int slot);
      int     voq;
      longint limit;
      string  line;
      line = "";
      for (int port = 0; port < NumPorts; port++) begin
        for (int cls = 0; cls < NumClasses; cls++) begin
          voq   = voq_index(core, om, port, cls);
          limit = credit.balance_at(voq, snap_cycle(slot));
          if (voq_cells[voq] == 0 && limit == 0) continue;
          line = {line, $sformatf(" %0d.%0d:%0d/%0d", port, cls, voq_cells[voq], limit)};
        end
      end
      $display("  model trace slot %0d core %0d OM %0d joined/balance:%s", slot, core, om, line);
    endfunction

    function void stage(int core, int slot, int target, int shift);
      int         group;
      int         link;
      int         limit;
      int         made;
      int         links_left;
      int         would;
      bit   [7:0] mask;
      cell_t      item;
      refusal_t   refusal;
      shortfall_t entry;
      group = (core + shift) % cores;
      staged_shift[core][mod_of(target, HistSlots)] = shift;
      staged_tag[core][mod_of(target, HistSlots)]   = target;
      stage_busy_to[core][group]                    = slot + 1;
      link                                          = 0;
      mask                                          = tx_mask(core, slot);
      limit                                         = DischargeCells;
      made                                          = 0;
      refusal.made                                  = -1;
      if (follow_budget && budget_refusal[core].exists(target)) begin
        refusal = budget_refusal[core][target];
        budget_refusal[core].delete(target);
        limit = refusal.made;
        if (refusal.group != group) begin
          refuse_bad++;
          budget_note($sformatf("core %0d slot %0d: group %0d ended its staging, the model stages group %0d",
                                core, target, refusal.group, group));
        end
      end

      for (int k = 0; k < limit; k++) begin
        while (link < cores && !mask[link]) link++;
        if (link >= cores || !group_ready(core, group, snap_cycle(slot))) break;
        item     = pick(core, group, snap_cycle(slot), snap_cycle(slot));
        item.due = target;
        staged_q[core][link].push_back(item);
        link++;
        made++;
      end
      if (refusal.made < 0) return;

      // Picks the staging would have made with no refusal. A refusal that
      // comes after the group has run out of cells leaves nothing out, and
      // the picks before it may then be fewer than its staging cycle.
      links_left = 0;
      for (int l = link; l < cores; l++) if (mask[l]) links_left++;
      would = eligible_cells(core, group, snap_cycle(slot));
      if (would > links_left) would = links_left;
      would += made;
      if (made != refusal.made || made > refusal.stage_cycle ||
          (would > made && made != refusal.stage_cycle)) begin
        refuse_bad++;
        budget_note($sformatf("core %0d slot %0d: the core ended the staging in staging cycle %0d after %0d picks, the model makes %0d and would make %0d",
                              core, target, refusal.stage_cycle, refusal.made, made, would));
      end
      if (would == made) begin
        refuse_dry++;
        return;
      end
      refuse_count++;
      refuse_unmade += would - made;
      entry.target                              = target;
      entry.om                                  = group;
      entry.unmade                              = would - made;
      entry.stage_cycle                         = refusal.stage_cycle;
      shortfall[core][mod_of(target, HistSlots)] = entry;
    endfunction

    // Static cells of a link that will not have left by the end of slot + 1
    function int static_behind(int core, int link, int slot);
      int left;
      left = 0;
      for (int x = slot; x <= slot + 1; x++) begin
        if (((x == slot) ? depart_shift[core] : next_shift[core]) < 0 && tx_sends(core, x)[link] &&
            left < static_q[core][link].size() && static_q[core][link][left].due <= x)
          left++;
      end
      return static_q[core][link].size() - left;
    endfunction

    function void core_slot_start(int core, int slot);
      int       shift;
      bit       quiet;
      bit [7:0] defer;

      update_row(core, slot);

      // Discharge of slot + 1 is fixed now, its staging was at slot - 5
      depart_shift[core] = next_shift[core];
      next_shift[core]   = held_shift(core, slot + 1);

      shift = held_shift(core, slot + StageLead);
      if (shift >= 0) stage(core, slot, slot + StageLead, shift);

      // Groups that the read budget deferred keep their pointers and deficits
      defer = '0;
      if (follow_budget && budget_defer[core].exists(slot)) begin
        defer = budget_defer[core][slot];
        budget_defer[core].delete(slot);
      end

      // Static picks
      quiet = held_shift(core, slot + PickLead) >= 0 || busy_groups[core] == '0;
      for (int om = 0; om < cores; om++) begin
        bit would;
        would = !quiet && group_ready(core, om, snap_cycle(slot)) && stage_busy_to[core][om] < slot &&
            tx_enable[core][link_of(core, om)] &&
            static_behind(core, link_of(core, om), slot) < StaticHeld;
        if (defer[om] && would) defer_count++;
        if (defer[om] && !would) begin
          defer_idle++;
          budget_note($sformatf("core %0d slot %0d: group %0d deferred by the core, the model's group makes no pick",
                                core, slot, om));
        end
        if (defer[om]) continue;
        if (would) begin
          cell_t item;
          item     = pick(core, om, snap_cycle(slot), snap_cycle(slot));
          item.due = slot + PickLead;
          static_q[core][link_of(core, om)].push_back(item);
        end
      end
    endfunction

    // ------------------------------------------------------------------------
    // TX in the slot
    // ------------------------------------------------------------------------

    function void depart(int core, int link, int slot, cell_t item);
      dep_t d;
      int   delay;
      d.id         = item.id;
      d.cell_index = item.cell_index;
      d.core       = core;
      d.link       = link;
      d.slot       = slot;
      if (slot >= window_first && slot < window_end) begin
        delay = slot - item.arrival_slot;
        delivered_cells[core]++;
        delay_sum[core] += longint'(delay);
        if (delay > delay_max[core]) delay_max[core] = delay;
      end
      if (keep_departures) departures.push_back(d);
    endfunction

    function void core_transmit(int core, int slot);
      int       shift;
      bit       in_time;
      int       dst;
      int       sent_count;
      bit [7:0] sends;
      bit [7:0] quiet;
      cell_t    item;

      shift            = depart_shift[core];
      sends            = tx_sends(core, slot);
      quiet            = quiet_links(core, slot);
      sent_shift[core] = shift;
      sent_row[core]   = row_hist[core][mod_of(slot - RowLag, HistSlots)];

      // Staged cells left over from a discharge that did not happen
      for (int l = 0; l < cores; l++) begin
        while (staged_q[core][l].size() > 0 &&
               (staged_q[core][l][0].due < slot || (staged_q[core][l][0].due == slot && shift < 0))) begin
          void'(staged_q[core][l].pop_front());
          contradictions++;
        end
      end

      if (shift >= 0) begin
        dis_slots[core]++;
        in_time = staged_tag[core][mod_of(slot, HistSlots)] == slot &&
            staged_shift[core][mod_of(slot, HistSlots)] == shift;
        if (!in_time) dis_late[core]++;
        sent_count = 0;
        for (int l = 0; l < cores; l++) begin
          bit sent;
          sent = 0;
          if (staged_q[core][l].size() > 0 && staged_q[core][l][0].due == slot) begin
            item = staged_q[core][l].pop_front();
            if (!sends[l]) stage_drop[core][l]++;
            else if (in_time) begin
              if (quiet[l]) asleep_due++;
              depart(core, l, slot, item);
              sent = 1;
              sent_count++;
            end else contradictions++;
          end
          // A late discharge wakes no link (section 15.2)
          if (!sent && sends[l] && !quiet[l]) idle_fill[core][l]++;
          if (!sent && sends[l] && quiet[l] && in_time) asleep_due++;
          if (static_q[core][l].size() > 0 && static_q[core][l][0].due <= slot)
            pushed_static[core]++;
        end
        if (sent_count == DischargeCells) full_discharges[core]++;
      end else begin
        for (int l = 0; l < cores; l++) begin
          if (sends[l] && static_q[core][l].size() > 0 &&
              static_q[core][l][0].due <= slot) begin
            if (quiet[l]) asleep_due++;
            depart(core, l, slot, static_q[core][l].pop_front());
          end
        end
      end

      // Row toward the arbiter on the static path
      if (arb_core >= 0 && core != arb_core) begin
        int link;
        link = link_of(core, arb_core);
        dst  = (shift >= 0) ? (core + shift) % cores : arb_core;
        if (sends[link] && !quiet[link] && dst == arb_core) begin
          row_arrival_t arrival;
          arrival.slot = slot + arrive_after[link][arb_core];
          arrival.row  = sent_row[core];
          row_arrivals[core].push_back(arrival);
        end
      end
    endfunction

    // Decision fields of the cells the arbiter core sends in slot + 1: the
    // lead of slot - 4 and its table at the start of this slot (section 12.3)
    function void arbiter_snapshot(int slot);
      copy_first = slot + 1 + lead_hist[mod_of(slot - 4, HistSlots)] - 5;
      for (int e = 0; e < CopyEntries; e++)
        copy_entries[4*e+:4] = entry_of(held_shift(arb_core, copy_first + e));
    endfunction

    function void arbiter_copies(int slot);
      int       dst;
      bit [7:0] sends;
      sent_target  = 7'(mod_of(copy_first + 3, TableSlots));
      sent_entries = copy_entries;
      sends        = tx_sends(arb_core, slot) & ~quiet_links(arb_core, slot);
      for (int l = 0; l < cores; l++) begin
        if (!sends[l]) continue;
        dst = (sent_shift[arb_core] >= 0) ? (arb_core + sent_shift[arb_core]) % cores :
            (arb_core + l) % cores;
        send_copy(dst, l, slot + arrive_after[l][dst] + TakeLag, copy_first, copy_entries);
      end
    endfunction

    // ------------------------------------------------------------------------
    // Arbiter engine (section 12.2)
    // ------------------------------------------------------------------------

    function void engine(int slot);
      bit [7:0] rows  [MaxCores];
      bit [7:0] full;
      bit [7:0] candidates;
      int       target;
      int       gap;
      int       chosen;
      int       index;

      for (int x = 0; x < cores; x++) begin
        if (x == arb_core) begin
          rows[x] = sent_row[x];
          continue;
        end
        while (row_arrivals[x].size() > 0 && row_arrivals[x][0].slot + TakeLag <= slot) begin
          row_have[x]        = 1;
          row_newest_slot[x] = row_arrivals[x][0].slot;
          row_newest[x]      = row_arrivals[x][0].row;
          void'(row_arrivals[x].pop_front());
        end
        rows[x] = (row_have[x] && slot - row_newest_slot[x] <= row_age) ? row_newest[x] : '0;
      end

      for (int s = 0; s < cores; s++) begin
        full[s] = 1'b1;
        for (int x = 0; x < cores; x++) if (!rows[x][(x+s)%cores]) full[s] = 1'b0;
      end

      target = slot + lead;
      index  = mod_of(target, HistSlots);

      // A quiet engine orders nothing and leaves earlier orders standing,
      // and so does one with a TX link disabled or whose first copy, sent in
      // slot + 2, would leave in a discharge slot
      if (slot < quiet_until) return;
      for (int l = 0; l < cores; l++) if (!tx_mask(arb_core, slot)[l]) return;
      if (held_shift(arb_core, slot + 2) >= 0) return;

      // Every TX link AWAKE in the slot after, so that no copy is missed
      // (section 15.2, finding R1). The link wakes for the full shift.
      if (awake_links(arb_core, slot + 1) != '1) begin
        if (full != '0) asleep_holds++;
        return;
      end

      gap        = (spacing < 2) ? 2 : spacing;
      candidates = full;
      for (int s = 0; s < cores; s++) begin
        for (int k = 1; k <= gap; k++) if (arb_decision(target - k) == s) candidates[s] = 1'b0;
      end
      if (arb_decision(target - 1) >= 0 && arb_decision(target - 2) >= 0 &&
          arb_decision(target - 3) >= 0)
        candidates = '0;

      chosen = StaticShift;
      for (int k = 0; k < cores; k++) begin
        if (candidates[(rr_ptr+k)%cores]) begin
          chosen = (rr_ptr + k) % cores;
          break;
        end
      end
      arb_shift[index] = chosen;
      arb_tag[index]   = target;
      if (chosen >= 0) begin
        rr_ptr = (chosen + 1) % cores;
        arb_orders++;
      end

      // Own table, written at the start of slot + 1
      if (chosen >= 0) send_copy(arb_core, -1, slot + 1, target, {12'h0, entry_of(chosen)});
    endfunction

    // ------------------------------------------------------------------------
    // One slot, called for every slot in order
    // ------------------------------------------------------------------------

    function void apply_tx_enable(int slot);
      for (int k = 0; k < tx_changes.size(); k++) begin
        if (tx_changes[k].slot <= slot) begin
          tx_enable[tx_changes[k].core] = tx_changes[k].mask;
          tx_changes.delete(k);
          k--;
        end
      end
      for (int c = 0; c < cores; c++) begin
        tx_hist[c][mod_of(slot, HistSlots)] = tx_enable[c];
        tx_tag[c][mod_of(slot, HistSlots)]  = slot;
      end
    endfunction

    // Rows of the three slots before the first step, which the cells of that
    // step carry. No cell has joined by then, so each row follows its
    // thresholds from the reset row of 0.
    function void prime_rows(int slot);
      for (int k = RowLag; k >= 1; k--) begin
        apply_load(slot - k);
        for (int c = 0; c < cores; c++) begin
          for (int om = 0; om < cores; om++) begin
            if (0 >= load_on[c]) row_reg[c][om] = 1'b1;
            else if (0 < load_off[c]) row_reg[c][om] = 1'b0;
          end
          row_hist[c][mod_of(slot - k, HistSlots)] = row_reg[c];
        end
      end
    endfunction

    function void step(int slot);
      if (first_step < 0) prime_rows(slot);
      apply_tx_enable(slot);
      for (int c = 0; c < cores; c++) table_clear(c, slot - 1);
      take_copies(slot);
      apply_lead(slot);
      apply_load(slot);
      lead_hist[mod_of(slot, HistSlots)] = lead;
      if (sent_slot < 0 && arb_core >= 0) arbiter_snapshot(slot - 1);

      while (waiting.size() > 0 && waiting[0].arrival_slot + JoinLag <= slot) begin
        join_packet(waiting.pop_front());
      end

      for (int c = 0; c < cores; c++) core_slot_start(c, slot);
      for (int c = 0; c < cores; c++) core_transmit(c, slot);
      if (arb_core >= 0) begin
        arbiter_copies(slot);
        arbiter_snapshot(slot);
        engine(slot);
      end else begin
        sent_target  = '0;
        sent_entries = '0;
      end

      if (slot >= window_first && slot < window_end) begin
        window_slots++;
        if (sent_shift[0] >= 0) window_dis_slots++;
      end
      sent_slot = slot;
      if (first_step < 0) first_step = slot;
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

    function longint cells_held(int core = -1);
      longint total;
      total = 0;
      for (int c = 0; c < cores; c++) begin
        if (core < 0 || core == c) begin
          for (int om = 0; om < cores; om++) begin
            total += longint'(waiting_cells[c][om]) + longint'(static_q[c][om].size()) +
                longint'(staged_q[c][om].size());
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

    function real discharge_share();
      return (window_slots == 0) ? 0.0 : real'(window_dis_slots) / real'(window_slots);
    endfunction

    function longint idle_fill_total(int core);
      longint total;
      total = 0;
      for (int l = 0; l < cores; l++) total += idle_fill[core][l];
      return total;
    endfunction
  endclass

endpackage
