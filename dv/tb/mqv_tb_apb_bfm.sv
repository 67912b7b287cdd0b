// ============================================================================
// mqv_tb_apb_bfm.sv : APB4 master for one core
// ============================================================================

module mqv_tb_apb_bfm
  import mqv_pkg::*;
  import mqv_tb_pkg::*;
(
    input  int           core_i,
    input  logic         clk_i,
    input  longint       cycle_i,
    output mqv_apb_req_t req_o,
    input  mqv_apb_rsp_t rsp_i
);

  /* verilator no_inline_module */

  typedef enum int {
    ApbIdle,
    ApbSetup,
    ApbAccess
  } apb_state_e;

  apb_state_e state;
  apb_cmd_t   cmd;

  initial begin
    req_o = '0;
    state = ApbIdle;
  end

  // Commands run back to back; a transfer may start while the core is in
  // reset and then completes in the first cycle pready is high.
  always @(posedge clk_i) begin
    mqv_apb_req_t next_req;
    apb_res_t     res;
    next_req = req_o;
    case (state)
      ApbSetup: begin
        next_req.penable = 1'b1;
        state            = ApbAccess;
      end
      ApbAccess: begin
        if (rsp_i.pready) begin
          res.rdata  = rsp_i.prdata;
          res.slverr = rsp_i.pslverr;
          res.cycle  = cycle_i;
          apb_res_q[core_i].push_back(res);
          next_req = '0;
          state    = ApbIdle;
        end
      end
      default: ;
    endcase
    if (state == ApbIdle && apb_cmd_q[core_i].size() > 0) begin
      cmd              = apb_cmd_q[core_i].pop_front();
      next_req.psel    = 1'b1;
      next_req.penable = 1'b0;
      next_req.pwrite  = cmd.write;
      next_req.paddr   = cmd.addr;
      next_req.pwdata  = cmd.write ? cmd.data : 32'($urandom);
      next_req.pstrb   = cmd.write ? 4'hF : 4'h0;
      next_req.pprot   = 3'b000;
      state            = ApbSetup;
    end
    req_o <= next_req;
  end

endmodule
