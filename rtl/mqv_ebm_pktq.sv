// ============================================================================
// mqv_ebm_pktq.sv : per-port per-class queues of complete packets
// ============================================================================

module mqv_ebm_pktq
  import mqv_pkg::*;
  import mqv_ebm_pkg::*;
#(
    parameter mqv_cfg_t Cfg = MqvDefaultCfg,
    localparam int unsigned Ports = Cfg.NumPorts,
    localparam int unsigned Classes = Cfg.NumClasses
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // Complete packets, lane 0 first
    input  logic         [      1:0]              done_valid_i,
    input  ebm_done_t    [      1:0]              done_i,
    // Packet links behind a queue tail
    output logic         [      1:0]              link_valid_o,
    output ebm_link_wr_t [      1:0]              link_o,
    // Master side
    input  logic         [Ports-1:0]              pop_valid_i,
    input  cls_t         [Ports-1:0]              pop_cls_i,
    input  logic         [Ports-1:0]              load_valid_i,
    input  cls_t         [Ports-1:0]              load_cls_i,
    input  ebm_link_t    [Ports-1:0]              load_i,
    output logic         [Ports-1:0][Classes-1:0] busy_o,
    output logic         [Ports-1:0][Classes-1:0] head_valid_o,
    output ebm_pkt_t     [Ports-1:0][Classes-1:0] head_o
);

  localparam int unsigned Queues = Ports * Classes;
  localparam int unsigned QueueBits = $clog2(Queues);
  localparam int unsigned CountBits = $clog2(Cfg.EbufCells) + 1;

  // ==========================================================================
  // Queue state
  // ==========================================================================

  // A queue is a chain of packets that the master has not started. The head
  // packet is held in a register, and so is the second while the queue holds
  // no more. Later packets are linked from the last cell of the packet before
  // them. A queue whose head is started with its successor linked is pending
  // until the master reads that link entry with the last cell, and the master
  // may start the successor from the entry in that cycle.
  logic      [Queues-1:0]                head_valid_q;
  ebm_pkt_t  [Queues-1:0]                head_q;
  logic      [Queues-1:0]                next_valid_q;
  ebm_pkt_t  [Queues-1:0]                next_q;
  logic      [Queues-1:0]                pending_q;
  logic      [Queues-1:0][CountBits-1:0] count_q;
  ebm_addr_t [Queues-1:0]                tail_q;

  logic      [Queues-1:0]                head_valid_d;
  ebm_pkt_t  [Queues-1:0]                head_d;
  logic      [Queues-1:0]                next_valid_d;
  ebm_pkt_t  [Queues-1:0]                next_d;
  logic      [Queues-1:0]                pending_d;
  logic      [Queues-1:0][CountBits-1:0] count_d;
  ebm_addr_t [Queues-1:0]                tail_d;

  logic      [       1:0][QueueBits-1:0] push_queue;
  logic      [       1:0][CountBits-1:0] push_count;
  ebm_addr_t [       1:0]                push_tail;

  function automatic logic [QueueBits-1:0] queue_of(port_id_t port, cls_t cls);
    return QueueBits'(port) * QueueBits'(Classes) + QueueBits'(cls);
  endfunction

  // ==========================================================================
  // Pushes
  // ==========================================================================

  // The second push of a cycle sees the first if both go to one queue
  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      push_queue[k] = queue_of(done_i[k].port, done_i[k].cls);
      push_count[k] = count_q[push_queue[k]];
      push_tail[k]  = tail_q[push_queue[k]];
    end
    if (done_valid_i[0] && (push_queue[1] == push_queue[0])) begin
      push_count[1] = push_count[0] + 1'b1;
      push_tail[1]  = done_i[0].tail;
    end
    for (int unsigned k = 0; k < 2; k++) begin
      link_valid_o[k]     = done_valid_i[k] && (push_count[k] >= CountBits'(2'd2));
      link_o[k].addr      = push_tail[k];
      link_o[k].data.next = done_i[k].pkt.head;
      link_o[k].data.meta = done_i[k].pkt.meta;
    end
  end

  // ==========================================================================
  // Next state
  // ==========================================================================

  always_comb begin
    head_valid_d = head_valid_q;
    head_d       = head_q;
    next_valid_d = next_valid_q;
    next_d       = next_q;
    pending_d    = pending_q;
    count_d      = count_q;
    tail_d       = tail_q;
    for (int unsigned q = 0; q < Queues; q++) begin
      logic pop;
      logic load;
      logic [1:0] pushes;
      pop = pop_valid_i[q/Classes] && (pop_cls_i[q/Classes] == cls_t'(q % Classes));
      load   = load_valid_i[q/Classes] && (load_cls_i[q/Classes] == cls_t'(q % Classes))
            && pending_q[q] && !pop;
      pushes = '0;

      // Second packet moves up once the head has gone
      if (!head_valid_q[q] && !pending_q[q] && next_valid_q[q]) begin
        head_valid_d[q] = 1'b1;
        head_d[q]       = next_q[q];
        next_valid_d[q] = 1'b0;
      end

      // Head packet started, or a pending one from its link entry
      if (pop) begin
        head_valid_d[q] = 1'b0;
        pending_d[q]    = 1'b0;
        if (next_valid_q[q]) begin
          head_valid_d[q] = 1'b1;
          head_d[q]       = next_q[q];
          next_valid_d[q] = 1'b0;
        end else if (count_q[q] >= CountBits'(2'd2)) begin
          pending_d[q] = 1'b1;
        end
      end

      // Successor read from the link entry of the last cell
      if (load) begin
        head_valid_d[q] = 1'b1;
        head_d[q].head  = load_i[q/Classes].next;
        head_d[q].meta  = load_i[q/Classes].meta;
        pending_d[q]    = 1'b0;
      end

      for (int unsigned k = 0; k < 2; k++) begin
        if (done_valid_i[k] && (push_queue[k] == QueueBits'(q))) begin
          pushes = pushes + 1'b1;
          if (push_count[k] == '0) begin
            head_valid_d[q] = 1'b1;
            head_d[q]       = done_i[k].pkt;
          end else if (push_count[k] == CountBits'(1'b1)) begin
            next_valid_d[q] = 1'b1;
            next_d[q]       = done_i[k].pkt;
          end
          tail_d[q] = done_i[k].tail;
        end
      end

      count_d[q] = count_q[q] + CountBits'(pushes) - CountBits'(pop);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= '0;
      next_valid_q <= '0;
      pending_q    <= '0;
      count_q      <= '0;
    end else begin
      head_valid_q <= head_valid_d;
      next_valid_q <= next_valid_d;
      pending_q    <= pending_d;
      count_q      <= count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    head_q <= head_d;
    next_q <= next_d;
    tail_q <= tail_d;
  end

  always_comb begin
    for (int unsigned p = 0; p < Ports; p++) begin
      for (int unsigned c = 0; c < Classes; c++) begin
        busy_o[p][c]       = (count_q[p*Classes+c] != '0);
        head_valid_o[p][c] = head_valid_q[p*Classes+c];
        head_o[p][c]       = head_q[p*Classes+c];
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  for (genvar q = 0; q < Queues; q++) begin : g_queue_sva
    a_pop_has_head :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pop_valid_i[q/Classes] && pop_cls_i[q/Classes] == cls_t'(q % Classes)
        |-> head_valid_q[q] || pending_q[q]);

    a_pending_pop_loaded :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pop_valid_i[q/Classes] && pop_cls_i[q/Classes] == cls_t'(q % Classes) && pending_q[q]
        |-> load_valid_i[q/Classes] && load_cls_i[q/Classes] == cls_t'(q % Classes));

    a_held_packets_counted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        count_q[q] >= CountBits'(head_valid_q[q] || pending_q[q]) + CountBits'(next_valid_q[q]));

    a_empty_is_clear :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        count_q[q] == '0 |-> !head_valid_q[q] && !next_valid_q[q] && !pending_q[q]);
  end
`endif

endmodule
