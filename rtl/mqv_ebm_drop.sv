// ============================================================================
// mqv_ebm_drop.sv : walkers that free dropped cell chains
// ============================================================================

module mqv_ebm_drop
  import mqv_pkg::*;
  import mqv_ebm_pkg::*;
#(
    parameter mqv_cfg_t Cfg = MqvDefaultCfg,
    parameter int unsigned Pushes = 3,
    parameter int unsigned Walkers = 2,
    parameter int unsigned Depth = 32,
    parameter int unsigned Threshold = 16
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // Dropped chains
    input  logic      [ Pushes-1:0] push_valid_i,
    input  ebm_drop_t [ Pushes-1:0] push_i,
    output logic                    busy_o,
    // Bank requests, link entry only
    output logic      [Walkers-1:0] req_valid_o,
    output ebm_addr_t [Walkers-1:0] req_addr_o,
    input  logic      [Walkers-1:0] gnt_i,
    input  ebm_link_t [Walkers-1:0] link_rdata_i,
    // Port of the chain each walker frees
    output port_id_t  [Walkers-1:0] port_o,
    // Nothing queued or being walked
    output logic                    idle_o
);

  localparam int unsigned PtrBits = $clog2(Depth);
  localparam int unsigned CountBits = PtrBits + 1;

  // ==========================================================================
  // Chain queue
  // ==========================================================================

  ebm_drop_t  [    Depth-1:0] entry_q;
  logic       [  PtrBits-1:0] wr_ptr_q;
  logic       [  PtrBits-1:0] rd_ptr_q;
  logic       [CountBits-1:0] count_q;

  logic       [CountBits-1:0] push_count;
  logic       [CountBits-1:0] take_count;
  logic       [  Walkers-1:0] want;
  logic       [  Walkers-1:0] take;
  ebm_drop_t  [  Walkers-1:0] taken;

  // Walker state
  logic       [  Walkers-1:0] active_q;
  logic       [  Walkers-1:0] wait_q;
  ebm_addr_t  [  Walkers-1:0] addr_q;
  pkt_cells_t [  Walkers-1:0] left_q;
  port_id_t   [  Walkers-1:0] port_q;

  always_comb begin
    push_count = '0;
    for (int unsigned i = 0; i < Pushes; i++) begin
      push_count = push_count + CountBits'(push_valid_i[i]);
    end
  end

  // A walker takes the next chain when idle or when granted its last cell
  always_comb begin
    take_count = '0;
    take       = '0;
    taken      = '0;
    for (int unsigned w = 0; w < Walkers; w++) begin
      want[w] = !active_q[w] || (gnt_i[w] && left_q[w] == pkt_cells_t'(1));
      if (want[w] && (take_count < count_q)) begin
        take[w]    = 1'b1;
        taken[w]   = entry_q[rd_ptr_q+PtrBits'(take_count)];
        take_count = take_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_q + PtrBits'(push_count);
      rd_ptr_q <= rd_ptr_q + PtrBits'(take_count);
      count_q  <= count_q + push_count - take_count;
    end
  end

  always_ff @(posedge clk_i) begin
    logic [PtrBits-1:0] slot;
    slot = wr_ptr_q;
    for (int unsigned i = 0; i < Pushes; i++) begin
      if (push_valid_i[i]) begin
        entry_q[slot] <= push_i[i];
        slot = slot + 1'b1;
      end
    end
  end

  assign busy_o = (count_q > CountBits'(Threshold));

  // ==========================================================================
  // Walkers
  // ==========================================================================

  // The link entry of a granted cell arrives in the next cycle, so a long
  // chain is walked at one cell every two cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      wait_q   <= '0;
    end else begin
      for (int unsigned w = 0; w < Walkers; w++) begin
        if (take[w]) begin
          active_q[w] <= 1'b1;
          wait_q[w]   <= 1'b0;
        end else if (want[w]) begin
          active_q[w] <= 1'b0;
          wait_q[w]   <= 1'b0;
        end else if (gnt_i[w]) begin
          wait_q[w] <= 1'b1;
        end else if (wait_q[w]) begin
          wait_q[w] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned w = 0; w < Walkers; w++) begin
      if (take[w]) begin
        addr_q[w] <= taken[w].head;
        left_q[w] <= taken[w].cells;
        port_q[w] <= taken[w].port;
      end else if (gnt_i[w]) begin
        left_q[w] <= left_q[w] - 1'b1;
      end else if (wait_q[w]) begin
        addr_q[w] <= link_rdata_i[w].next;
      end
    end
  end

  assign req_valid_o = active_q & ~wait_q;
  assign req_addr_o  = addr_q;
  assign port_o      = port_q;
  assign idle_o      = (count_q == '0) && (active_q == '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_q + push_count <= CountBits'(Depth));

  for (genvar i = 0; i < Pushes; i++) begin : g_push_sva
    a_chain_not_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        push_valid_i[i] |-> push_i[i].cells != '0 && push_i[i].cells <= pkt_cells_t'(Cfg.MaxPktCells));
  end

  for (genvar w = 0; w < Walkers; w++) begin : g_walker_sva
    a_grant_when_asked :
    assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_i[w] |-> req_valid_o[w]);

    a_request_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_valid_o[w] && !gnt_i[w] |=> req_valid_o[w] && $stable(
        req_addr_o[w]
    ));
  end
`endif

endmodule
