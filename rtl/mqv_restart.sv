// ============================================================================
// mqv_restart.sv : per-peer quiet periods and RESTART link selects
// ============================================================================

module mqv_restart
  import mqv_pkg::*;
#(
    parameter mqv_cfg_t Cfg = MqvDefaultCfg
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  core_id_t                    core_id_i,
    input  logic                        arbiter_en_i,
    input  logic                        synced_i,
    input  logic     [             1:0] phase_i,
    input  logic     [             7:0] quiet_i,
    input  logic     [             5:0] max_lat_i,
    input  logic     [Cfg.NumLinks-1:0] restart_rx_i,
    input  logic     [Cfg.NumLinks-1:0] rx_up_rise_i,
    input  logic     [Cfg.NumLinks-1:0] rx_up_i,
    output logic     [Cfg.NumCores-1:0] peer_restart_o,
    output logic     [Cfg.NumCores-1:0] peer_quiet_o,
    output logic     [Cfg.NumLinks-1:0] tx_restart_o,
    output logic                        tx_restart_busy_o,
    output logic     [Cfg.NumCores-1:0] restart_ev_o,
    output logic     [Cfg.NumCores-1:0] restart_rx_ev_o
);

  // ==========================================================================
  // Sizes and types
  // ==========================================================================

  localparam int unsigned NumCores = Cfg.NumCores;
  localparam int unsigned NumLinks = Cfg.NumLinks;
  localparam int unsigned PeriodBits = 9;
  localparam int unsigned MinQuietSlots = 81;
  localparam int unsigned LatencyMargin = 4;
  localparam int unsigned CopySlots = 3;
  localparam int unsigned DelayBits = 2;

  typedef logic [PeriodBits-1:0] period_t;
  typedef logic [DelayBits-1:0] delay_t;

  // ==========================================================================
  // Quiet length
  // ==========================================================================

  logic    [7:0] latency_slots;
  logic    [7:0] quiet_slots;
  logic          tick;
  logic          synced_q;
  logic          first_sync;
  period_t       load_value;

  assign latency_slots = {max_lat_i, 1'b0} + 8'(LatencyMargin);

  always_comb begin
    quiet_slots = 8'(MinQuietSlots);
    if (quiet_i > quiet_slots) begin
      quiet_slots = quiet_i;
    end
    if (latency_slots > quiet_slots) begin
      quiet_slots = latency_slots;
    end
  end

  // A count loaded in slot s reads Q in slot s + 1 and 0 from slot s + Q + 1.
  // The tick in phase 3 would take one off a count loaded in that cycle, so
  // that load is one lower.
  assign tick       = synced_i && (phase_i == 2'd3);
  assign first_sync = synced_i && !synced_q;
  assign load_value = period_t'(quiet_slots) + period_t'(!tick);

  // ==========================================================================
  // Events per peer
  // ==========================================================================

  // Peer x is heard on RX link (i - x) mod 8 and reached on TX link
  // (x - i) mod 8
  logic [NumLinks-1:0] rx_up_q;
  logic [NumCores-1:0] heard;
  logic [NumCores-1:0] link_up;
  logic [NumCores-1:0] link_fall;
  logic [NumCores-1:0] link_down_q;
  logic [NumCores-1:0] restart;

  always_comb begin
    for (int x = 0; x < NumCores; x++) begin
      link_id_t r;
      r            = link_id_t'(core_id_i - core_id_t'(x));
      heard[x]     = restart_rx_i[r];
      link_up[x]   = rx_up_rise_i[r];
      link_fall[x] = rx_up_q[r] && !rx_up_i[r];
      restart[x]   = heard[x] || link_up[x] || link_fall[x];
    end
  end

  // A down link holds the pair in its quiet period, because a restart of
  // the peer may go unheard in the outage. The level lags the link by one
  // cycle, so that it still covers the cycle of a link-up pulse, before the
  // timer is loaded.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_up_q     <= '1;
      link_down_q <= '0;
    end else begin
      rx_up_q <= rx_up_i;
      for (int x = 0; x < NumCores; x++) begin
        link_down_q[x] <= !rx_up_i[link_id_t'(core_id_i-core_id_t'(x))];
      end
    end
  end

  // ==========================================================================
  // Quiet timers
  // ==========================================================================

  // Every peer is quiet from reset until the period started by the first
  // sync pulse ends. A restart never shortens a running period, so that a
  // commit that lowers the length cannot end it before the RESTART cells
  // toward the peer.
  logic                   wait_sync_q;
  period_t [NumCores-1:0] quiet_q;
  logic    [NumCores-1:0] restart_q;
  logic    [NumCores-1:0] quiet_now;
  period_t [NumCores-1:0] quiet_ticked;
  period_t [NumCores-1:0] peer_load;

  // The RESTART cells of a link-up start one slot later than those of a core
  // reset, and three slots later on the arbiter core. Its period is longer
  // by as much, so that it ends as long after the first RESTART cell.
  always_comb begin
    for (int x = 0; x < NumCores; x++) begin
      quiet_now[x]    = wait_sync_q || (quiet_q[x] != '0) || link_down_q[x];
      quiet_ticked[x] = (tick && quiet_q[x] != '0) ? quiet_q[x] - period_t'(1) : quiet_q[x];
      peer_load[x]    = load_value;
      if (link_up[x]) begin
        peer_load[x] = load_value + (arbiter_en_i ? period_t'(CopySlots) : period_t'(1));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      synced_q    <= 1'b0;
      wait_sync_q <= 1'b1;
      quiet_q     <= '0;
      restart_q   <= '0;
    end else begin
      synced_q  <= synced_i;
      restart_q <= restart;
      if (first_sync) begin
        wait_sync_q <= 1'b0;
      end
      for (int x = 0; x < NumCores; x++) begin
        if (first_sync || (restart[x] && peer_load[x] > quiet_ticked[x])) begin
          quiet_q[x] <= restart[x] ? peer_load[x] : load_value;
        end else begin
          quiet_q[x] <= quiet_ticked[x];
        end
      end
    end
  end

  assign peer_restart_o = restart_q;
  assign peer_quiet_o   = quiet_now;

  // ==========================================================================
  // Counter events
  // ==========================================================================

  // A restart heard inside a running period adds to LNK_RESTART_RX only
  logic [NumCores-1:0] period_ev_q;
  logic [NumCores-1:0] heard_ev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_ev_q <= '0;
      heard_ev_q  <= '0;
    end else begin
      period_ev_q <= restart & ~quiet_now;
      heard_ev_q  <= heard;
    end
  end

  assign restart_ev_o    = period_ev_q;
  assign restart_rx_ev_o = heard_ev_q;

  // ==========================================================================
  // RESTART cells on the TX links
  // ==========================================================================

  // A link-up restart sends on the static link toward the peer, a core reset
  // on every link. The link takes the cell of slot t + 1 in phase 0 of slot
  // t, so it sends RESTART while the count of slot t is 2 or more.
  //
  // The arbiter core starts a link-up run three slots late. An order made
  // just before the link came up has its first copy in the two slots after
  // it, and that copy must still leave on every link.
  period_t [NumLinks-1:0] send_q;
  delay_t  [NumLinks-1:0] delay_q;
  logic    [NumLinks-1:0] link_start;

  always_comb begin
    for (int l = 0; l < NumLinks; l++) begin
      link_start[l] = link_up[core_id_t'(core_id_i+core_id_t'(l))];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_q  <= '0;
      delay_q <= '0;
    end else begin
      for (int l = 0; l < NumLinks; l++) begin
        if (first_sync) begin
          send_q[l]  <= load_value;
          delay_q[l] <= '0;
        end else if (link_start[l]) begin
          send_q[l]  <= load_value;
          delay_q[l] <= arbiter_en_i ? delay_t'(CopySlots) - delay_t'(tick) : '0;
        end else if (tick) begin
          if (send_q[l] != '0) begin
            send_q[l] <= send_q[l] - period_t'(1);
          end
          if (delay_q[l] != '0) begin
            delay_q[l] <= delay_q[l] - delay_t'(1);
          end
        end
      end
    end
  end

  always_comb begin
    tx_restart_busy_o = wait_sync_q;
    for (int l = 0; l < NumLinks; l++) begin
      tx_restart_o[l] = wait_sync_q || (send_q[l] >= period_t'(2) && delay_q[l] == '0);
      tx_restart_busy_o |= (send_q[l] != '0);
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (NumCores == NumLinks && NumCores == 2 ** $bits(core_id_t))
    else $fatal(1, "peers and links are mapped one to one");
  end

  a_quiet_with_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (peer_restart_o & ~peer_quiet_o) == '0);

  a_period_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_value >= period_t'(MinQuietSlots) && load_value <= period_t'(256));

  a_restart_event_in_period :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (restart_ev_o & ~peer_quiet_o) == '0);

  for (genvar l = 0; l < NumLinks; l++) begin : g_send_check
    a_send_within_quiet :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        send_q[l] != '0 |-> quiet_now[core_id_t'(core_id_i+core_id_t'(l))]);
  end
`endif

endmodule
