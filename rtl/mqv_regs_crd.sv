// ============================================================================
// mqv_regs_crd.sv : credit and egress scheduler registers
// ============================================================================

module mqv_regs_crd
  import mqv_pkg::*;
#(
    parameter mqv_cfg_t Cfg = MqvDefaultCfg,
    localparam int unsigned AddrBits = 12,
    localparam int unsigned DataBits = 32,
    localparam int unsigned FreeBits = 13
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic            [AddrBits-1:0] addr_i,
    input  logic            [DataBits-1:0] wdata_i,
    input  logic                           write_i,
    input  logic                           apply_i,
    output mqv_credit_cfg_t                cfg_o,
    output logic                           refuse_o,
    input  logic            [FreeBits-1:0] free_i,
    output logic                           hit_o,
    output logic            [DataBits-1:0] rdata_o
);

  // ==========================================================================
  // Register map
  // ==========================================================================

  localparam logic [AddrBits-1:0] AddrCrdFree = 12'h01C;
  localparam logic [AddrBits-1:0] AddrCrdWindow = 12'h0A4;
  localparam logic [AddrBits-1:0] AddrCrdAllow = 12'h0A8;
  localparam logic [AddrBits-1:0] AddrCtrlWait = 12'h0AC;
  localparam logic [AddrBits-1:0] AddrClassWeight = 12'h0B0;
  localparam logic [AddrBits-1:0] AddrSrcWeight = 12'h0B4;
  localparam logic [AddrBits-1:0] AddrPortMin = 12'h0B8;
  localparam logic [AddrBits-1:0] AddrPortCap = 12'h0BC;
  localparam logic [AddrBits-1:0] AddrEgrRate = 12'h0C0;

  // Field widths and steps
  localparam int unsigned WindowBits = 6;
  localparam int unsigned AllowBits = 6;
  localparam int unsigned AllowStep = 8;
  localparam int unsigned WaitBits = 8;
  localparam int unsigned WeightBits = 4;
  localparam int unsigned ClassWeightBits = WeightBits * Cfg.NumClasses;
  localparam int unsigned SrcWeightBits = WeightBits * Cfg.NumCores;
  localparam int unsigned ShareBits = 13;
  localparam int unsigned RateBits = 16;
  localparam int unsigned PortBits = $clog2(Cfg.NumPorts);

  // W + A(c) must lie in 1 to 63 so that every applied count is 1 to 63 ahead
  localparam int unsigned SumBits = CreditCountBits;
  localparam int unsigned SumMax = 63;

  // Weight fields sit in their registers as packed in the struct
  if ($bits(
          mqv_credit_cfg_t
      ) != WindowBits + Cfg.NumClasses * (AllowBits + WeightBits) + WaitBits + Cfg.NumCores *
          WeightBits + 2 * ShareBits + Cfg.NumPorts * RateBits) begin : g_layout_error
    $error("credit register fields do not cover mqv_credit_cfg_t");
  end

  // ==========================================================================
  // Decode
  // ==========================================================================

  logic                aligned;
  logic                sel_free;
  logic                sel_window;
  logic                sel_allow;
  logic                sel_wait;
  logic                sel_class_weight;
  logic                sel_src_weight;
  logic                sel_port_min;
  logic                sel_port_cap;
  logic                sel_rate;
  logic [PortBits-1:0] port_index;

  assign aligned = (addr_i[1:0] == 2'b00);
  assign sel_free = aligned && (addr_i == AddrCrdFree);
  assign sel_window = aligned && (addr_i == AddrCrdWindow);
  assign sel_allow = aligned && (addr_i == AddrCrdAllow);
  assign sel_wait = aligned && (addr_i == AddrCtrlWait);
  assign sel_class_weight = aligned && (addr_i == AddrClassWeight);
  assign sel_src_weight = aligned && (addr_i == AddrSrcWeight);
  assign sel_port_min = aligned && (addr_i == AddrPortMin);
  assign sel_port_cap = aligned && (addr_i == AddrPortCap);
  assign sel_rate = aligned &&
      (addr_i[AddrBits-1:PortBits+2] == AddrEgrRate[AddrBits-1:PortBits+2]);
  assign port_index = addr_i[PortBits+1:2];

  assign hit_o = |{sel_free, sel_window, sel_allow, sel_wait, sel_class_weight, sel_src_weight,
                   sel_port_min, sel_port_cap, sel_rate};

  // ==========================================================================
  // Shadow and active copy
  // ==========================================================================

  // Reset values follow this build's egress buffer, not the default one
  localparam mqv_credit_cfg_t ResetCfg = mqv_credit_cfg_reset(Cfg.EbufCells);

  mqv_credit_cfg_t shadow_q;
  mqv_credit_cfg_t active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= ResetCfg;
    end else if (write_i) begin
      if (sel_window) begin
        shadow_q.window <= wdata_i[WindowBits-1:0];
      end
      if (sel_allow) begin
        for (int unsigned c = 0; c < Cfg.NumClasses; c++) begin
          shadow_q.allow[c] <= wdata_i[AllowStep*c+:AllowBits];
        end
      end
      if (sel_wait) begin
        shadow_q.ctrl_wait <= wdata_i[WaitBits-1:0];
      end
      if (sel_class_weight) begin
        shadow_q.class_weight <= wdata_i[ClassWeightBits-1:0];
      end
      if (sel_src_weight) begin
        shadow_q.src_weight <= wdata_i[SrcWeightBits-1:0];
      end
      if (sel_port_min) begin
        shadow_q.port_min <= wdata_i[ShareBits-1:0];
      end
      if (sel_port_cap) begin
        shadow_q.port_cap <= wdata_i[ShareBits-1:0];
      end
      if (sel_rate) begin
        shadow_q.rate[port_index] <= wdata_i[RateBits-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= ResetCfg;
    end else if (apply_i) begin
      active_q <= shadow_q;
    end
  end

  assign cfg_o = active_q;

  // ==========================================================================
  // Commit bound
  // ==========================================================================

  // The refusal reads the shadow of the apply cycle itself, so it stays
  // combinational: a registered copy would miss a write one cycle earlier.
  logic [Cfg.NumClasses-1:0][SumBits-1:0] window_allow;
  logic [Cfg.NumClasses-1:0]              sum_bad;
  logic                                   pool_bad;

  always_comb begin
    for (int unsigned c = 0; c < Cfg.NumClasses; c++) begin
      window_allow[c] = SumBits'(shadow_q.window) + SumBits'(shadow_q.allow[c]);
      sum_bad[c]      = (window_allow[c] == '0) || (32'(window_allow[c]) > SumMax);
    end
  end

  assign pool_bad = Cfg.NumPorts * (32'(shadow_q.port_min) + LendCells) > Cfg.EbufCells;
  assign refuse_o = |sum_bad || pool_bad;

  // ==========================================================================
  // Read data
  // ==========================================================================

  always_comb begin
    rdata_o = '0;
    if (sel_free) begin
      rdata_o[FreeBits-1:0] = free_i;
    end
    if (sel_window) begin
      rdata_o[WindowBits-1:0] = shadow_q.window;
    end
    if (sel_allow) begin
      for (int unsigned c = 0; c < Cfg.NumClasses; c++) begin
        rdata_o[AllowStep*c+:AllowBits] = shadow_q.allow[c];
      end
    end
    if (sel_wait) begin
      rdata_o[WaitBits-1:0] = shadow_q.ctrl_wait;
    end
    if (sel_class_weight) begin
      rdata_o[ClassWeightBits-1:0] = shadow_q.class_weight;
    end
    if (sel_src_weight) begin
      rdata_o[SrcWeightBits-1:0] = shadow_q.src_weight;
    end
    if (sel_port_min) begin
      rdata_o[ShareBits-1:0] = shadow_q.port_min;
    end
    if (sel_port_cap) begin
      rdata_o[ShareBits-1:0] = shadow_q.port_cap;
    end
    if (sel_rate) begin
      rdata_o[RateBits-1:0] = shadow_q.rate[port_index];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_decode_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {
        sel_free,
        sel_window,
        sel_allow,
        sel_wait,
        sel_class_weight,
        sel_src_weight,
        sel_port_min,
        sel_port_cap,
        sel_rate
      }
  ));

  a_cfg_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(apply_i) |-> $stable(active_q));

  a_applied_in_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply_i |-> !refuse_o);
`endif

endmodule
