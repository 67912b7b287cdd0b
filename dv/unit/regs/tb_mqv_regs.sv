// ============================================================================
// tb_mqv_regs.sv : register block unit test
// ============================================================================

module tb_mqv_regs;
  import mqv_pkg::*;

  // ==========================================================================
  // Specified values
  // ==========================================================================

  localparam int unsigned WatchdogCycles = 100000;
  localparam int unsigned HalfPeriod = 5;
  localparam logic [31:0] SpecId = 32'h4D51_5601;
  localparam int unsigned NumCtrGroups = 8;
  localparam int unsigned FirstCrdGroup = 5;
  localparam int unsigned NumMainCtrs = 161;
  localparam int unsigned NumCrdCtrs = 64;
  localparam int unsigned NumAllCtrs = NumMainCtrs + NumCrdCtrs;

  // ==========================================================================
  // DUT and slot timing
  // ==========================================================================

  logic                   clk;
  logic                   rst_n;
  core_id_t               core_id;
  logic                   arbiter_en;
  logic                   synced;
  slot_t                  slot;
  logic            [ 1:0] phase;
  logic                   slot_start;
  mqv_apb_req_t           apb_req;
  mqv_apb_rsp_t           apb_rsp;
  mqv_rt_cfg_t            cfg;
  logic                   sync_err;
  mqv_ing_ev_t            ing_ev;
  mqv_link_ev_t           link_ev;
  mqv_reseq_ev_t          reseq_ev;
  mqv_ebm_ev_t            ebm_ev;
  mqv_dis_ev_t            dis_ev;
  logic            [ 7:0] load_row;
  logic            [ 7:0] clk_hold;
  logic                   irq;
  mqv_credit_cfg_t        crd_cfg;
  mqv_credit_ev_t         crd_ev;
  mqv_ecs_ev_t            ecs_ev;
  logic            [12:0] crd_free;

  mqv_regs #(
      .Cfg      (MqvDefaultCfg),
      .apb_req_t(mqv_apb_req_t),
      .apb_rsp_t(mqv_apb_rsp_t)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .core_id_i   (core_id),
      .arbiter_en_i(arbiter_en),
      .synced_i    (synced),
      .slot_i      (slot),
      .slot_start_i(slot_start),
      .apb_req_i   (apb_req),
      .apb_rsp_o   (apb_rsp),
      .cfg_o       (cfg),
      .sync_err_i  (sync_err),
      .ing_ev_i    (ing_ev),
      .link_ev_i   (link_ev),
      .reseq_ev_i  (reseq_ev),
      .ebm_ev_i    (ebm_ev),
      .dis_ev_i    (dis_ev),
      .load_row_i  (load_row),
      .clk_hold_o  (clk_hold),
      .irq_o       (irq),
      .pwr_ev_i    ('0),
      .crd_cfg_o   (crd_cfg),
      .crd_ev_i    (crd_ev),
      .ecs_ev_i    (ecs_ev),
      .crd_free_i  (crd_free)
  );

  // Credit registers of a core with a 512-cell egress buffer
  function automatic mqv_cfg_t small_ebuf_cfg();
    mqv_cfg_t value = MqvDefaultCfg;
    value.EbufCells = 512;
    return value;
  endfunction

  localparam mqv_cfg_t SmallCfg = small_ebuf_cfg();

  logic            [11:0] small_addr;
  logic            [31:0] small_wdata;
  logic                   small_write;
  logic                   small_refuse;
  mqv_credit_cfg_t        small_cfg;
  logic                   small_hit;
  logic            [31:0] small_rdata;

  mqv_regs_crd #(
      .Cfg(SmallCfg)
  ) small_crd (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .addr_i  (small_addr),
      .wdata_i (small_wdata),
      .write_i (small_write),
      .apply_i (1'b0),
      .cfg_o   (small_cfg),
      .refuse_o(small_refuse),
      .free_i  ('0),
      .hit_o   (small_hit),
      .rdata_o (small_rdata)
  );

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = ~clk;
  end

  // Slot timer stand-in, phase 0 carries the new slot number
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= '0;
      slot  <= '0;
    end else begin
      phase <= phase + 2'd1;
      if (phase == 2'd3) begin
        slot <= slot + slot_t'(1);
      end
    end
  end

  assign slot_start = synced && (phase == 2'd0);

  // ==========================================================================
  // Checking
  // ==========================================================================

  int unsigned passed = 0;
  int unsigned failed = 0;
  longint      cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("watchdog expired");
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL @%0d: %s", cycle, what);
    end
  endtask

  // ==========================================================================
  // C header
  // ==========================================================================

  longint unsigned hdr[string];

  task automatic parse_header();
    string path;
    string line;
    string name;
    string value;
    int    fd;
    if (!$value$plusargs("header=%s", path)) begin
      path = "sw/mqv_regs.h";
    end
    fd = $fopen(path, "r");
    check(fd != 0, {"open ", path});
    if (fd == 0) begin
      return;
    end
    while (!$feof(
        fd
    )) begin
      longint unsigned number;
      int              digits;
      if ($fgets(line, fd) == 0) begin
        break;
      end
      if ($sscanf(line, "#define %s %s", name, value) != 2) begin
        continue;
      end
      // Object-like macros with a plain number only
      if (value.len() < 2 || value.getc(value.len() - 1) != "u") begin
        continue;
      end
      value = value.substr(0, value.len() - 2);
      if (value.len() > 2 && value.substr(0, 1) == "0x") begin
        digits = $sscanf(value.substr(2, value.len() - 1), "%h", number);
      end else begin
        digits = $sscanf(value, "%d", number);
      end
      if (digits == 1) begin
        hdr[name] = number;
      end
    end
    $fclose(fd);
    check(hdr.num() > 100, $sformatf("header defines parsed: %0d", hdr.num()));
  endtask

  function automatic logic [31:0] h(input string name);
    if (!hdr.exists(name)) begin
      failed++;
      $display("FAIL: header lacks %s", name);
      return 32'hFFFF_FFFF;
    end
    return 32'(hdr[name]);
  endfunction

  // ==========================================================================
  // APB master
  // ==========================================================================

  // Called just after a rising edge; the current cycle is the setup phase.
  task automatic apb_xfer(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                          output logic [31:0] rdata, output logic err);
    apb_req.psel    = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite  = write;
    apb_req.paddr   = addr;
    apb_req.pwdata  = wdata;
    apb_req.pstrb   = 4'hF;
    @(posedge clk);
    #1;
    apb_req.penable = 1'b1;
    forever begin
      @(negedge clk);
      if (apb_rsp.pready) begin
        rdata = apb_rsp.prdata;
        err   = apb_rsp.pslverr;
        @(posedge clk);
        #1;
        break;
      end
      @(posedge clk);
      #1;
    end
    apb_req = '0;
  endtask

  // Drives a write into its access phase and leaves it there, so that an
  // event or a reset can meet it
  task automatic start_write_access(input logic [31:0] addr, input logic [31:0] data);
    apb_req.psel   = 1'b1;
    apb_req.pwrite = 1'b1;
    apb_req.paddr  = addr[11:0];
    apb_req.pwdata = data;
    apb_req.pstrb  = 4'hF;
    step(1);
    apb_req.penable = 1'b1;
  endtask

  // Asserts reset in the access phase of a write
  task automatic reset_in_write(input logic [31:0] addr, input logic [31:0] data);
    start_write_access(addr, data);
    #2;
    rst_n = 1'b0;
    #1;
  endtask

  // Releases reset after three cycles; the held write completes one cycle later
  task automatic release_reset(input string what);
    step(3);
    rst_n = 1'b1;
    @(negedge clk);
    check(!apb_rsp.pready, "pready low in the first cycle after reset");
    step(1);
    @(negedge clk);
    check(apb_rsp.pready && !apb_rsp.pslverr, what);
    step(1);
    apb_req = '0;
  endtask

  task automatic wr(input logic [31:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    logic        err;
    apb_xfer(1'b1, addr[11:0], data, unused, err);
    check(!err, $sformatf("write 0x%03x no error", addr));
  endtask

  task automatic rd(input logic [31:0] addr, output logic [31:0] data);
    logic err;
    apb_xfer(1'b0, addr[11:0], '0, data, err);
    check(!err, $sformatf("read 0x%03x no error", addr));
  endtask

  task automatic rd_check(input logic [31:0] addr, input logic [31:0] expected, input string what);
    logic [31:0] data;
    rd(addr, data);
    check(data == expected, $sformatf("%s: read 0x%08x expected 0x%08x", what, data, expected));
  endtask

  task automatic step(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  // Runs to just after the rising edge that starts a cycle of the given phase
  task automatic align_phase(input logic [1:0] target);
    do begin
      @(posedge clk);
      #1;
    end while (phase != target);
  endtask

  // ==========================================================================
  // Expected configuration
  // ==========================================================================

  function automatic mqv_rt_cfg_t spec_reset_cfg();
    mqv_rt_cfg_t value;
    for (int c = 0; c < 4; c++) begin
      value.voq_thresh[c] = 14'd1024;
    end
    value.shared_thresh[0] = 14'd7872;
    value.shared_thresh[1] = 14'd7488;
    value.shared_thresh[2] = 14'd6912;
    value.shared_thresh[3] = 14'd6144;
    for (int p = 0; p < 8; p++) begin
      value.drr_quantum[p] = 14'd240;
    end
    value.loss_timeout  = 10'd48;
    value.reasm_timeout = 12'd1024;
    value.down_crc      = 4'd4;
    value.up_good       = 4'd4;
    value.tx_enable     = 8'hFF;
    value.arb_lead      = 7'd64;
    value.arb_max_lat   = 6'd40;
    value.arb_spacing   = 6'd2;
    value.arb_row_age   = 8'd16;
    value.load_on       = 14'd8;
    value.load_off      = 14'd4;
    return value;
  endfunction

  // Writes every shadow register from a configuration value
  task automatic write_shadows(input mqv_rt_cfg_t value);
    for (int c = 0; c < 4; c++) begin
      wr(h("MQV_VOQ_THRESH_BASE") + h("MQV_VOQ_THRESH_STRIDE") * c, 32'(value.voq_thresh[c]));
      wr(h("MQV_SHARED_THRESH_BASE") + h("MQV_SHARED_THRESH_STRIDE") * c,
         32'(value.shared_thresh[c]));
    end
    for (int p = 0; p < 8; p++) begin
      wr(h("MQV_DRR_QUANTUM_BASE") + h("MQV_DRR_QUANTUM_STRIDE") * p, 32'(value.drr_quantum[p]));
    end
    wr(h("MQV_LOSS_TIMEOUT_OFFSET"), 32'(value.loss_timeout) << h("MQV_LOSS_TIMEOUT_SLOTS_SHIFT"));
    wr(h("MQV_REASM_TIMEOUT_OFFSET"), 32'(value.reasm_timeout) << h("MQV_REASM_TIMEOUT_SLOTS_SHIFT"
       ));
    wr(h("MQV_LINK_ERR_OFFSET"), (32'(value.down_crc) << h("MQV_LINK_ERR_DOWN_CRC_SHIFT"
       )) | (32'(value.up_good) << h("MQV_LINK_ERR_UP_GOOD_SHIFT")));
    wr(h("MQV_TX_ENABLE_OFFSET"), 32'(value.tx_enable) << h("MQV_TX_ENABLE_LINKS_SHIFT"));
    write_arb_shadows(value);
  endtask

  task automatic write_arb_shadows(input mqv_rt_cfg_t value);
    wr(h("MQV_ARB_LEAD_OFFSET"), 32'(value.arb_lead) << h("MQV_ARB_LEAD_SLOTS_SHIFT"));
    wr(h("MQV_ARB_MAX_LAT_OFFSET"), 32'(value.arb_max_lat) << h("MQV_ARB_MAX_LAT_SLOTS_SHIFT"));
    wr(h("MQV_ARB_SPACING_OFFSET"), 32'(value.arb_spacing) << h("MQV_ARB_SPACING_SLOTS_SHIFT"));
    wr(h("MQV_ARB_ROW_AGE_OFFSET"), 32'(value.arb_row_age) << h("MQV_ARB_ROW_AGE_SLOTS_SHIFT"));
    wr(h("MQV_LOAD_THRESH_OFFSET"), (32'(value.load_on) << h("MQV_LOAD_THRESH_ON_SHIFT"
       )) | (32'(value.load_off) << h("MQV_LOAD_THRESH_OFF_SHIFT")));
  endtask

  function automatic mqv_rt_cfg_t random_cfg();
    logic [9*32-1:0] bits;
    bits = {
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom()
    };
    return legal_lead(bits[$bits(mqv_rt_cfg_t)-1:0]);
  endfunction

  // A lead from max(16, D + 13) to 64, so that the commit is accepted
  function automatic mqv_rt_cfg_t legal_lead(input mqv_rt_cfg_t value);
    int low;
    value.arb_max_lat = 6'($urandom % 52);
    low = (int'(value.arb_max_lat) + 13 > 16) ? int'(value.arb_max_lat) + 13 : 16;
    value.arb_lead = 7'(low + int'($urandom % (65 - low)));
    return value;
  endfunction

  // Expects the active configuration to hold old_cfg up to and including
  // phase 0 of slot target, and new_cfg from the next cycle on. The credit
  // configuration must stay as it is.
  task automatic expect_commit_at(input slot_t target, input mqv_rt_cfg_t old_cfg,
                                  input mqv_rt_cfg_t new_cfg, input string what);
    expect_commit(target, {old_cfg, crd_cfg}, {new_cfg, crd_cfg}, what);
  endtask

  typedef logic [$bits(mqv_rt_cfg_t)+$bits(mqv_credit_cfg_t)-1:0] all_cfg_t;

  task automatic expect_commit(input slot_t target, input all_cfg_t old_cfg,
                               input all_cfg_t new_cfg, input string what);
    int unsigned guard = 0;
    bit          early = 0;
    forever begin
      @(negedge clk);
      if ({cfg, crd_cfg} != old_cfg) begin
        early = 1;
        break;
      end
      if (slot_start && slot == target) begin
        break;
      end
      guard++;
      if (guard > 4000) begin
        break;
      end
    end
    check(!early && guard <= 4000, {what, ": configuration held until the commit slot"});
    @(negedge clk);
    check({cfg, crd_cfg} == new_cfg, {what, ": configuration applied at phase 0"});
    @(posedge clk);
    #1;
  endtask

  // ==========================================================================
  // Counter events by name
  // ==========================================================================

  // Groups that share the HI capture; the last three are the credit counters
  string group_prefix[NumCtrGroups] = '{
      "MQV_SYNC_ERR",
      "MQV_ING",
      "MQV_LNK",
      "MQV_RSQ",
      "MQV_EBM",
      "MQV_CRD",
      "MQV_ECS",
      "MQV_ECS_SRC"
  };
  string field_prefix[NumCtrGroups] = '{
      "",
      "MQV_ING",
      "MQV_LNK",
      "MQV_RSQ",
      "MQV_EBM",
      "MQV_CRD",
      "MQV_ECS",
      "MQV_ECS"
  };
  int unsigned group_units[NumCtrGroups] = '{1, 8, 8, 8, 8, 8, 8, 8};
  int unsigned group_fields[NumCtrGroups] = '{1, 4, 8, 5, 3, 3, 3, 2};
  string field_name[NumCtrGroups][8] = '{
      '{"", "", "", "", "", "", "", ""},
      '{"PKT_IN", "DROP_ADMIT", "DROP_TKEEP", "DROP_OVERSIZE", "", "", "", ""},
      '{"CELLS_TX", "IDLE_TX", "CELLS_RX", "IDLE_RX", "CRC_ERR", "MISROUTE", "DOWN", "STAGE_DROP"},
      '{"LOST", "LATE", "DUP", "OUT_OF_WINDOW", "NO_BUFFER", "", "", ""},
      '{"PKT_OUT", "DROP_GAP", "DROP_TIMEOUT", "", "", "", "", ""},
      '{"GRANT_RX", "STALE_RX", "WAKE", "", "", "", "", ""},
      '{"GRANTS", "LENT", "NO_SPACE", "", "", "", "", ""},
      '{"STALE_RX", "WAKE", "", "", "", "", "", ""}
  };

  function automatic logic [31:0] ctr_addr(input int group, input int unit, input int field);
    if (group == 0) begin
      return h("MQV_SYNC_ERR_OFFSET");
    end
    return h(
        {group_prefix[group], "_BASE"}
    ) + h(
        {group_prefix[group], "_STRIDE"}
    ) * unit + h(
        {field_prefix[group], "_", field_name[group][field]}
    );
  endfunction

  // Resequencer counts take 0 to 8 events a cycle (RSQ_LOST up to 255) and
  // EBM_DROP_GAP 0 to 2; every other counter takes one
  task automatic set_event(input int group, input int unit, input int field, input int value);
    case (group)
      0: sync_err = value;
      1:
      case (field)
        0: ing_ev.pkt_in[unit] = value;
        1: ing_ev.drop_admit[unit] = value;
        2: ing_ev.drop_tkeep[unit] = value;
        default: ing_ev.drop_oversize[unit] = value;
      endcase
      2:
      case (field)
        0: link_ev.cells_tx[unit] = value;
        1: link_ev.idle_tx[unit] = value;
        2: link_ev.cells_rx[unit] = value;
        3: link_ev.idle_rx[unit] = value;
        4: link_ev.crc_err[unit] = value;
        5: link_ev.misroute[unit] = value;
        6: link_ev.down[unit] = value;
        default: link_ev.stage_drop[unit] = value;
      endcase
      5:
      case (field)
        0: crd_ev.grant_rx[unit] = value;
        1: crd_ev.stale_rx[unit] = value;
        default: crd_ev.wake[unit] = value;
      endcase
      6:
      case (field)
        0: ecs_ev.grants[unit] = value;
        1: ecs_ev.lent[unit] = value;
        default: ecs_ev.no_space[unit] = value;
      endcase
      7:
      case (field)
        0: ecs_ev.stale_rx[unit] = value;
        default: ecs_ev.wake[unit] = value;
      endcase
      3:
      case (field)
        0: reseq_ev.lost[unit] = EvLostBits'(value);
        1: reseq_ev.late[unit] = ev_count_t'(value);
        2: reseq_ev.dup[unit] = ev_count_t'(value);
        3: reseq_ev.out_of_window[unit] = ev_count_t'(value);
        default: reseq_ev.no_buffer[unit] = ev_count_t'(value);
      endcase
      default:
      case (field)
        0: ebm_ev.pkt_out[unit] = value;
        1: ebm_ev.drop_gap[unit] = 2'(value);
        default: ebm_ev.drop_timeout[unit] = value;
      endcase
    endcase
  endtask

  task automatic clear_events();
    sync_err = 1'b0;
    ing_ev   = '0;
    link_ev  = '0;
    reseq_ev = '0;
    ebm_ev   = '0;
    dis_ev   = '0;
    crd_ev   = '0;
    ecs_ev   = '0;
  endtask

  // ==========================================================================
  // Test cases
  // ==========================================================================

  // A read presented during reset completes in the second cycle after release
  task automatic test_access_at_release();
    apb_req       = '0;
    apb_req.psel  = 1'b1;
    apb_req.paddr = h("MQV_ID_OFFSET");
    step(1);
    apb_req.penable = 1'b1;
    repeat (2) begin
      @(negedge clk);
      check(!apb_rsp.pready, "pready low in reset");
      check(!irq, "irq low in reset");
      step(1);
    end
    rst_n = 1'b1;
    @(negedge clk);
    check(!apb_rsp.pready, "pready low in the first cycle after reset");
    step(1);
    @(negedge clk);
    check(apb_rsp.pready && !apb_rsp.pslverr && apb_rsp.prdata == SpecId,
          "read completes in the second cycle after reset");
    step(1);
    apb_req = '0;
    step(1);
  endtask

  task automatic test_reset_values();
    mqv_rt_cfg_t reset_cfg = spec_reset_cfg();
    check(cfg == reset_cfg, "active configuration at reset");
    check(clk_hold == 8'h00, "clk_hold at reset");
    check(h("MQV_ID_RESET") == SpecId, "header ID value");
    rd_check(h("MQV_ID_OFFSET"), SpecId, "ID");
    rd_check(h("MQV_COMMIT_OFFSET"), 32'h0, "COMMIT reset");
    rd_check(h("MQV_IRQ_STATUS_OFFSET"), 32'h0, "IRQ_STATUS reset");
    rd_check(h("MQV_IRQ_ENABLE_OFFSET"), 32'h0, "IRQ_ENABLE reset");
    rd_check(h("MQV_CLK_HOLD_OFFSET"), 32'h0, "CLK_HOLD reset");
    check(h("MQV_COMMIT_RESET") == 0 && h("MQV_IRQ_STATUS_RESET") == 0 && h("MQV_IRQ_ENABLE_RESET"
          ) == 0 && h("MQV_CLK_HOLD_RESET") == 0, "header zero resets");
    for (int c = 0; c < 4; c++) begin
      rd_check(h("MQV_VOQ_THRESH_BASE") + h("MQV_VOQ_THRESH_STRIDE") * c, 32'd1024, $sformatf(
               "VOQ_THRESH[%0d] reset", c));
      rd_check(h("MQV_SHARED_THRESH_BASE") + h("MQV_SHARED_THRESH_STRIDE") * c,
               32'(reset_cfg.shared_thresh[c]), $sformatf("SHARED_THRESH[%0d] reset", c));
      check(h($sformatf("MQV_SHARED_THRESH%0d_RESET", c)) == 32'(reset_cfg.shared_thresh[c]),
            $sformatf("header SHARED_THRESH%0d reset", c));
    end
    check(h("MQV_VOQ_THRESH_RESET") == 1024, "header VOQ_THRESH reset");
    for (int p = 0; p < 8; p++) begin
      rd_check(h("MQV_DRR_QUANTUM_BASE") + h("MQV_DRR_QUANTUM_STRIDE") * p, 32'd240, $sformatf(
               "DRR_QUANTUM[%0d] reset", p));
    end
    check(h("MQV_DRR_QUANTUM_RESET") == 240, "header DRR_QUANTUM reset");
    rd_check(h("MQV_LOSS_TIMEOUT_OFFSET"), 32'd48, "LOSS_TIMEOUT reset");
    rd_check(h("MQV_REASM_TIMEOUT_OFFSET"), 32'd1024, "REASM_TIMEOUT reset");
    rd_check(h("MQV_LINK_ERR_OFFSET"), 32'h0404, "LINK_ERR reset");
    rd_check(h("MQV_TX_ENABLE_OFFSET"), 32'hFF, "TX_ENABLE reset");
    check(h("MQV_LOSS_TIMEOUT_RESET") == 48 && h("MQV_REASM_TIMEOUT_RESET") == 1024 && h(
          "MQV_LINK_ERR_RESET") == 32'h0404 && h("MQV_TX_ENABLE_RESET") == 32'hFF,
          "header scalar resets");
  endtask

  // Every offset the header names is mapped; array counts match the map
  task automatic test_header_map();
    logic        [31:0] data;
    logic               err;
    int unsigned        mapped = 0;
    foreach (hdr[name]) begin
      int unsigned count;
      string       stem;
      if (name.len() > 7 && name.substr(name.len() - 7, name.len() - 1) == "_OFFSET") begin
        apb_xfer(1'b0, hdr[name][11:0], '0, data, err);
        check(!err, {name, " is mapped"});
        mapped++;
      end
      if (name.len() > 5 && name.substr(name.len() - 5, name.len() - 1) == "_BASE") begin
        stem  = name.substr(0, name.len() - 6);
        count = h({stem, "_COUNT"});
        // The element after the last must not be the same register file
        for (int unsigned e = 0; e < count; e++) begin
          apb_xfer(1'b0, 12'(h(name) + h({stem, "_STRIDE"}) * e), '0, data, err);
          check(!err, $sformatf("%s element %0d is mapped", stem, e));
          mapped++;
        end
      end
    end
    check(mapped > 20, $sformatf("header offsets checked: %0d", mapped));
  endtask

  task automatic test_shadow_rw();
    mqv_rt_cfg_t reset_cfg = spec_reset_cfg();
    string fields[7] = '{
        "MQV_VOQ_THRESH",
        "MQV_SHARED_THRESH",
        "MQV_DRR_QUANTUM",
        "MQV_LOSS_TIMEOUT_SLOTS",
        "MQV_REASM_TIMEOUT_SLOTS",
        "MQV_LINK_ERR_DOWN_CRC",
        "MQV_TX_ENABLE_LINKS"
    };
    string regs[7] = '{
        "MQV_VOQ_THRESH_BASE",
        "MQV_SHARED_THRESH_BASE",
        "MQV_DRR_QUANTUM_BASE",
        "MQV_LOSS_TIMEOUT_OFFSET",
        "MQV_REASM_TIMEOUT_OFFSET",
        "MQV_LINK_ERR_OFFSET",
        "MQV_TX_ENABLE_OFFSET"
    };
    // Writing all ones leaves exactly the header's fields set
    for (int r = 0; r < 7; r++) begin
      logic [31:0] expected;
      expected = h({fields[r], "_MASK"}) << h({fields[r], "_SHIFT"});
      if (r == 5) begin
        expected |= h("MQV_LINK_ERR_UP_GOOD_MASK") << h("MQV_LINK_ERR_UP_GOOD_SHIFT");
      end
      wr(h(regs[r]), 32'hFFFF_FFFF);
      rd_check(h(regs[r]), expected, {regs[r], " field layout"});
      wr(h(regs[r]), 32'h0);
      rd_check(h(regs[r]), 32'h0, {regs[r], " cleared"});
    end
    wr(h("MQV_CLK_HOLD_OFFSET"), 32'hFFFF_FFFF);
    rd_check(h("MQV_CLK_HOLD_OFFSET"), h("MQV_CLK_HOLD_TX_MASK") << h("MQV_CLK_HOLD_TX_SHIFT"),
             "CLK_HOLD layout");
    check(clk_hold == 8'hFF, "clk_hold_o follows CLK_HOLD");
    wr(h("MQV_CLK_HOLD_OFFSET"), 32'h5A);
    check(clk_hold == 8'h5A, "clk_hold_o value");
    check(cfg == reset_cfg, "shadow writes leave the active configuration");
    write_shadows(reset_cfg);
  endtask

  task automatic test_status();
    logic [31:0] data;
    logic [31:0] expected;
    core_id    = 3'd5;
    arbiter_en = 1'b1;
    step(1);
    rd(h("MQV_STATUS_OFFSET"), data);
    expected = (32'(synced) << h("MQV_STATUS_SYNCED_SHIFT")) |
        (32'(1) << h("MQV_STATUS_ARBITER_EN_SHIFT")) | (32'(5) << h("MQV_STATUS_CORE_ID_SHIFT"));
    check(data == expected, $sformatf("STATUS 0x%08x expected 0x%08x", data, expected));
    core_id    = 3'd2;
    arbiter_en = 1'b0;
    step(1);
    rd(h("MQV_STATUS_OFFSET"), data);
    expected = (32'(synced) << h("MQV_STATUS_SYNCED_SHIFT")) |
        (32'(2) << h("MQV_STATUS_CORE_ID_SHIFT"));
    check(data == expected, $sformatf("STATUS 0x%08x expected 0x%08x", data, expected));
    wr(h("MQV_STATUS_OFFSET"), 32'hFFFF_FFFF);
    wr(h("MQV_ID_OFFSET"), 32'h0);
    rd_check(h("MQV_ID_OFFSET"), SpecId, "ID ignores writes");
    rd_check(h("MQV_STATUS_OFFSET"), expected, "STATUS ignores writes");
  endtask

  // A commit before the first slot start waits for it
  task automatic test_commit_unsynced();
    mqv_rt_cfg_t old_cfg = cfg;
    mqv_rt_cfg_t new_cfg = random_cfg();
    logic [31:0] data;
    write_shadows(new_cfg);
    wr(h("MQV_COMMIT_OFFSET"), 32'h0);
    step(20);
    check(cfg == old_cfg, "no commit while unsynchronised");
    rd(h("MQV_STATUS_OFFSET"), data);
    check(data[h("MQV_STATUS_PENDING_SHIFT")], "commit pending while unsynchronised");
    align_phase(2'd2);
    synced = 1'b1;
    expect_commit_at(slot + slot_t'(1), old_cfg, new_cfg, "first slot after sync");
  endtask

  task automatic test_commit_next();
    mqv_rt_cfg_t        old_cfg;
    mqv_rt_cfg_t        new_cfg;
    logic        [31:0] data;
    slot_t              target;
    for (int trial = 0; trial < 4; trial++) begin
      old_cfg = cfg;
      new_cfg = random_cfg();
      write_shadows(new_cfg);
      check(cfg == old_cfg, "shadows do not reach the active configuration");
      wr(h("MQV_IRQ_STATUS_OFFSET"), h("MQV_IRQ_ALL"));
      // The COMMIT access phase falls in phase (trial + 3) mod 4
      align_phase(2'(trial + 2));
      wr(h("MQV_COMMIT_OFFSET"), 32'h0000_1234);
      target = (phase == 2'd0) ? slot : slot + slot_t'(1);
      expect_commit_at(target, old_cfg, new_cfg, $sformatf("next slot, phase %0d", (trial + 3) % 4
                       ));
      rd_check(h("MQV_IRQ_STATUS_OFFSET"), h("MQV_IRQ_COMMIT"), "commit interrupt status");
      rd(h("MQV_COMMIT_OFFSET"), data);
      check(data == 32'h0000_1234, "COMMIT reads back the last value without pending");
    end
  endtask

  task automatic test_commit_at_slot();
    mqv_rt_cfg_t        old_cfg;
    mqv_rt_cfg_t        new_cfg;
    mqv_rt_cfg_t        late_cfg;
    logic        [31:0] data;
    slot_t              far;
    slot_t              near;
    logic        [31:0] at_slot;
    at_slot = 32'(1) << h("MQV_COMMIT_AT_SLOT_SHIFT");

    // Named slot
    old_cfg = cfg;
    new_cfg = random_cfg();
    write_shadows(new_cfg);
    near = slot + slot_t'(9);
    wr(h("MQV_COMMIT_OFFSET"), at_slot | 32'(near));
    rd(h("MQV_COMMIT_OFFSET"), data);
    check(data == (at_slot | 32'(near) | (32'(1) << h("MQV_COMMIT_PENDING_SHIFT"))),
          "COMMIT read shows pending");
    rd(h("MQV_STATUS_OFFSET"), data);
    check(data[h("MQV_STATUS_PENDING_SHIFT")], "STATUS shows pending");
    expect_commit_at(near, old_cfg, new_cfg, "named slot");
    rd(h("MQV_STATUS_OFFSET"), data);
    check(!data[h("MQV_STATUS_PENDING_SHIFT")], "STATUS pending clears");

    // The whole 16-bit slot number is compared
    old_cfg = cfg;
    new_cfg = random_cfg();
    write_shadows(new_cfg);
    near = slot + slot_t'(133);
    wr(h("MQV_COMMIT_OFFSET"), at_slot | 32'(near));
    expect_commit_at(near, old_cfg, new_cfg, "named slot 128 slots on");

    // A second COMMIT replaces the pending one
    old_cfg = cfg;
    new_cfg = random_cfg();
    write_shadows(new_cfg);
    far  = slot + slot_t'(30);
    near = slot + slot_t'(12);
    wr(h("MQV_COMMIT_OFFSET"), at_slot | 32'(far));
    wr(h("MQV_COMMIT_OFFSET"), at_slot | 32'(near));
    expect_commit_at(near, old_cfg, new_cfg, "replaced commit");
    wr(h("MQV_IRQ_STATUS_OFFSET"), h("MQV_IRQ_ALL"));
    while (slot != far + slot_t'(2)) begin
      step(1);
    end
    check(cfg == new_cfg, "replaced commit never applies");
    rd_check(h("MQV_IRQ_STATUS_OFFSET"), 32'h0, "replaced commit raises no interrupt");

    // A write in the apply cycle reaches the shadow only
    old_cfg = cfg;
    new_cfg = random_cfg();
    write_shadows(new_cfg);
    late_cfg = new_cfg;
    late_cfg.drr_quantum[2] = ~new_cfg.drr_quantum[2];
    near = slot + slot_t'(6);
    wr(h("MQV_COMMIT_OFFSET"), at_slot | 32'(near));
    while (!(phase == 2'd3 && slot == near - slot_t'(1))) begin
      step(1);
    end
    wr(h("MQV_DRR_QUANTUM_BASE") + 2 * h("MQV_DRR_QUANTUM_STRIDE"), 32'(late_cfg.drr_quantum[2]));
    check(cfg == new_cfg, "write in the apply cycle is not applied");
    rd_check(h("MQV_DRR_QUANTUM_BASE") + 2 * h("MQV_DRR_QUANTUM_STRIDE"),
             32'(late_cfg.drr_quantum[2]), "write in the apply cycle reaches the shadow");
    align_phase(2'd1);
    wr(h("MQV_COMMIT_OFFSET"), 32'h0);
    expect_commit_at(slot + slot_t'(1), new_cfg, late_cfg, "following commit");
  endtask

  task automatic test_irq();
    logic [31:0] data;
    int sources[6][3] = '{'{0, 0, 0}, '{2, 3, 6}, '{2, 7, 4}, '{3, 1, 0}, '{4, 6, 1}, '{1, 2, 2}};
    wr(h("MQV_IRQ_STATUS_OFFSET"), h("MQV_IRQ_ALL"));
    wr(h("MQV_IRQ_ENABLE_OFFSET"), 32'h0);
    rd_check(h("MQV_IRQ_STATUS_OFFSET"), 32'h0, "IRQ_STATUS clear");
    for (int b = 0; b < 6; b++) begin
      set_event(sources[b][0], sources[b][1], sources[b][2], 1'b1);
      step(1);
      clear_events();
      step(2);
      rd_check(h("MQV_IRQ_STATUS_OFFSET"), 32'(1) << b, $sformatf("IRQ bit %0d set", b));
      check(!irq, "irq_o low while disabled");
      wr(h("MQV_IRQ_ENABLE_OFFSET"), 32'(1) << b);
      step(1);
      check(irq, $sformatf("irq_o for bit %0d", b));
      wr(h("MQV_IRQ_ENABLE_OFFSET"), ~(32'(1) << b));
      step(1);
      check(!irq, "irq_o masked by other enables");
      wr(h("MQV_IRQ_STATUS_OFFSET"), 32'(1) << b);
      rd_check(h("MQV_IRQ_STATUS_OFFSET"), 32'h0, $sformatf("IRQ bit %0d cleared", b));
      step(1);
      check(!irq, "irq_o low after clear");
      wr(h("MQV_IRQ_ENABLE_OFFSET"), 32'h0);
    end
    check(h("MQV_IRQ_SYNC_ERR") == 1 && h("MQV_IRQ_LINK_DOWN") == 2 && h("MQV_IRQ_CRC_ERR"
          ) == 4 && h("MQV_IRQ_CELL_LOST") == 8 && h("MQV_IRQ_REASM_DROP") == 16 && h(
          "MQV_IRQ_ING_DROP") == 32 && h("MQV_IRQ_COMMIT") == 64, "header IRQ bits");

    // An event in the cycle of its clear keeps the bit set
    set_event(0, 0, 0, 1'b1);
    step(1);
    clear_events();
    start_write_access(h("MQV_IRQ_STATUS_OFFSET"), h("MQV_IRQ_SYNC_ERR"));
    set_event(0, 0, 0, 1'b1);
    step(1);
    clear_events();
    apb_req = '0;
    rd_check(h("MQV_IRQ_STATUS_OFFSET"), h("MQV_IRQ_SYNC_ERR"), "set wins over clear");
    wr(h("MQV_IRQ_STATUS_OFFSET"), h("MQV_IRQ_ALL"));
    rd(h("MQV_IRQ_STATUS_OFFSET"), data);
    check(data == 32'h0, "IRQ_STATUS clear at end");
    wr(h("MQV_IRQ_ENABLE_OFFSET"), 32'h0);
  endtask

  // Counters of groups first to last - 1, in map order
  typedef struct {
    int group;
    int unit;
    int field;
  } ctr_ref_t;
  typedef ctr_ref_t ctr_list_t[$];

  function automatic ctr_list_t ctr_list(input int first, input int last);
    ctr_list_t list;
    for (int g = first; g < last; g++) begin
      for (int u = 0; u < group_units[g]; u++) begin
        for (int f = 0; f < group_fields[g]; f++) begin
          list.push_back('{g, u, f});
        end
      end
    end
    return list;
  endfunction

  function automatic string ctr_name(input ctr_ref_t ctr);
    return
        $sformatf("%s %0d %s", group_prefix[ctr.group], ctr.unit, field_name[ctr.group][ctr.field]);
  endfunction

  // Counter n of the walk gets n + 1 events, so every increment is unique.
  // Counter probe then takes a write, which it must ignore.
  task automatic test_counters(input int first, input int last, input int total, input int probe);
    ctr_list_t        list;
    logic      [31:0] data;
    logic      [31:0] base [NumAllCtrs];
    list = ctr_list(first, last);
    check(list.size() == total, "counter count");
    foreach (list[n])
      rd(ctr_addr(list[n].group, list[n].unit, list[n].field) + h("MQV_CTR_LO"), base[n]);
    for (int unsigned cyc = 0; cyc < list.size(); cyc++) begin
      foreach (list[n]) set_event(list[n].group, list[n].unit, list[n].field, n >= cyc);
      step(1);
    end
    clear_events();
    step(1);
    foreach (list[n]) begin
      logic [31:0] addr;
      addr = ctr_addr(list[n].group, list[n].unit, list[n].field);
      rd_check(addr + h("MQV_CTR_LO"), base[n] + n + 1, {"counter ", ctr_name(list[n]), " LO"});
      rd_check(addr + h("MQV_CTR_HI"), 32'h0, {"counter ", ctr_name(list[n]), " HI"});
    end

    // Counters are read-only
    wr(ctr_addr(list[probe].group, list[probe].unit, list[probe].field), 32'h0);
    rd_check(ctr_addr(list[probe].group, list[probe].unit, list[probe].field),
             base[probe] + probe + 1, "counter ignores writes");
    wr(h("MQV_IRQ_STATUS_OFFSET"), h("MQV_IRQ_ALL"));
    rd(h("MQV_IRQ_STATUS_OFFSET"), data);
    check(data == 32'h0, "IRQ_STATUS clear after counters");
  endtask

  function automatic int max_inc(input int group, input int field);
    if (group == 3) return field == 0 ? 255 : 8;
    if (group == 4 && field == 1) return 2;
    return 1;
  endfunction

  // Eight late cells a cycle for 200 cycles are all counted
  task automatic test_late_burst();
    logic [31:0] late_base;
    logic [31:0] late_addr;
    late_addr = ctr_addr(3, 5, 1) + h("MQV_CTR_LO");
    rd(late_addr, late_base);
    for (int cyc = 0; cyc < 200; cyc++) begin
      set_event(3, 5, 1, 8);
      step(1);
    end
    clear_events();
    step(1);
    rd_check(late_addr, late_base + 1600, "RSQ_LATE after eight late cells a cycle for 200 cycles");
  endtask

  // The largest increment on every counter of the groups, then random
  // increments
  task automatic test_bursts(input int first, input int last);
    ctr_list_t        list;
    logic      [31:0] base [NumAllCtrs];
    longint           added[NumAllCtrs];
    list = ctr_list(first, last);
    foreach (list[n]) begin
      rd(ctr_addr(list[n].group, list[n].unit, list[n].field) + h("MQV_CTR_LO"), base[n]);
      added[n] = 0;
    end
    for (int cyc = 0; cyc < 500; cyc++) begin
      foreach (list[n]) begin
        int value;
        value = cyc < 200 ? max_inc(list[n].group, list[n].field) :
            $urandom_range(max_inc(list[n].group, list[n].field));
        set_event(list[n].group, list[n].unit, list[n].field, value);
        added[n] += value;
      end
      step(1);
    end
    clear_events();
    step(1);
    foreach (list[n]) begin
      logic [31:0] addr;
      addr = ctr_addr(list[n].group, list[n].unit, list[n].field);
      rd_check(addr + h("MQV_CTR_LO"), base[n] + 32'(added[n]), {"burst ", ctr_name(list[n]), " LO"
               });
      rd_check(addr + h("MQV_CTR_HI"), 32'h0, {"burst ", ctr_name(list[n]), " HI"});
    end
    wr(h("MQV_IRQ_STATUS_OFFSET"), h("MQV_IRQ_ALL"));
  endtask

  // Carries of a multi-event increment into bits 16, 32 and 47
  task automatic test_wide_carry();
    logic [31:0] lost_addr;
    logic [31:0] late_addr;
    lost_addr = ctr_addr(3, 0, 0);
    late_addr = ctr_addr(3, 0, 1);
    force dut.u_counters.g_ctr[97].count_q = 48'h7FFF_FFFF_FF80;
    force dut.u_counters.g_ctr[98].count_q = 48'h0000_0000_FFF9;
    step(1);
    release dut.u_counters.g_ctr[97].count_q;
    release dut.u_counters.g_ctr[98].count_q;
    set_event(3, 0, 0, 255);
    set_event(3, 0, 1, 8);
    step(1);
    clear_events();
    step(2);
    rd_check(lost_addr + h("MQV_CTR_LO"), 32'h0000_007F, "255 events over bit 32, LO");
    rd_check(lost_addr + h("MQV_CTR_HI"), 32'h0000_8000, "255 events over bit 32, HI");
    rd_check(late_addr + h("MQV_CTR_LO"), 32'h0001_0001, "eight events over bit 16, LO");
    rd_check(late_addr + h("MQV_CTR_HI"), 32'h0, "eight events over bit 16, HI");
    force dut.u_counters.g_ctr[97].count_q = 48'hFFFF_FFFF_FFFE;
    step(1);
    release dut.u_counters.g_ctr[97].count_q;
    set_event(3, 0, 0, 3);
    step(1);
    clear_events();
    step(2);
    rd_check(lost_addr + h("MQV_CTR_LO"), 32'h1, "three events wrap at 2^48, LO");
    rd_check(lost_addr + h("MQV_CTR_HI"), 32'h0, "three events wrap at 2^48, HI");
    wr(h("MQV_IRQ_STATUS_OFFSET"), h("MQV_IRQ_ALL"));
  endtask

  // HI is read from the capture taken by the LO read
  task automatic test_capture();
    logic [31:0] lo_addr;
    logic [31:0] hi_addr;
    lo_addr = h("MQV_SYNC_ERR_OFFSET") + h("MQV_CTR_LO");
    hi_addr = h("MQV_SYNC_ERR_OFFSET") + h("MQV_CTR_HI");
    force dut.u_counters.g_ctr[0].count_q = 48'h0000_FFFF_FFFE;
    step(1);
    release dut.u_counters.g_ctr[0].count_q;
    rd_check(lo_addr, 32'hFFFF_FFFE, "LO before carry");
    set_event(0, 0, 0, 1'b1);
    step(2);
    clear_events();
    step(1);
    rd_check(hi_addr, 32'h0, "HI returns the value captured by LO");
    rd_check(lo_addr, 32'h0, "LO after carry");
    rd_check(hi_addr, 32'h1, "HI after the next LO read");
    force dut.u_counters.g_ctr[0].count_q = 48'hFFFF_FFFF_FFFF;
    step(1);
    release dut.u_counters.g_ctr[0].count_q;
    set_event(0, 0, 0, 1'b1);
    step(1);
    clear_events();
    step(1);
    rd_check(lo_addr, 32'h0, "counter wraps at 2^48, LO");
    rd_check(hi_addr, 32'h0, "counter wraps at 2^48, HI");
    wr(h("MQV_IRQ_STATUS_OFFSET"), h("MQV_IRQ_ALL"));
  endtask

  task automatic test_unmapped();
    logic [11:0] holes[16] = '{
        12'h002,
        12'h028,
        12'h03C,
        12'h0F0,
        12'h0FC,
        12'h108,
        12'h138,
        12'h180,
        12'h1FC,
        12'h318,
        12'h3FC,
        12'h628,
        12'h67C,
        12'h818,
        12'h918,
        12'hFFC
    };
    logic [31:0] data;
    logic err;
    foreach (holes[i]) begin
      apb_xfer(1'b0, holes[i], '0, data, err);
      check(err, $sformatf("read 0x%03x raises pslverr", holes[i]));
      apb_xfer(1'b1, holes[i], 32'hFFFF_FFFF, data, err);
      check(err, $sformatf("write 0x%03x raises pslverr", holes[i]));
    end
    rd_check(h("MQV_ID_OFFSET"), SpecId, "map intact after unmapped writes");
  endtask

  // Reset during an access phase with state everywhere, then an access in
  // the second cycle after release
  task automatic test_reset_mid_operation();
    logic [31:0] data;
    write_shadows(random_cfg());
    wr(h("MQV_COMMIT_OFFSET"), 32'h0);
    step(8);
    write_shadows(random_cfg());
    wr(h("MQV_COMMIT_OFFSET"), (32'(1) << h("MQV_COMMIT_AT_SLOT_SHIFT")) | 32'(slot + 100));
    wr(h("MQV_CLK_HOLD_OFFSET"), 32'hA5);
    wr(h("MQV_IRQ_ENABLE_OFFSET"), h("MQV_IRQ_ALL"));
    set_event(2, 3, 4, 1'b1);
    step(1);
    clear_events();
    step(2);
    check(irq, "irq_o before reset");
    check(cfg != spec_reset_cfg(), "configuration changed before reset");

    reset_in_write(h("MQV_CLK_HOLD_OFFSET"), 32'h3C);
    check(!apb_rsp.pready, "pready falls with reset");
    check(!irq, "irq_o falls with reset");
    check(cfg == spec_reset_cfg(), "configuration resets");
    check(clk_hold == 8'h00, "clk_hold resets");
    release_reset("write completes in the second cycle after reset");
    check(clk_hold == 8'h3C, "write in the second cycle after reset applies");
    rd_check(h("MQV_COMMIT_OFFSET"), 32'h0, "commit cleared by reset");
    rd_check(h("MQV_IRQ_ENABLE_OFFSET"), 32'h0, "IRQ_ENABLE cleared by reset");
    rd_check(h("MQV_LNK_BASE") + 3 * h("MQV_LNK_STRIDE") + h("MQV_LNK_CRC_ERR"), 32'h0,
             "counter cleared by reset");
    rd_check(h("MQV_SYNC_ERR_OFFSET"), 32'h0, "SYNC_ERR cleared by reset");
    rd_check(h("MQV_LINK_ERR_OFFSET"), 32'h0404, "shadow cleared by reset");
    rd(h("MQV_STATUS_OFFSET"), data);
    check(!data[h("MQV_STATUS_PENDING_SHIFT")], "no commit pending after reset");
  endtask

  // ==========================================================================
  // Discharge registers
  // ==========================================================================

  task automatic test_arb_reset_values();
    string regs[5] = '{
        "MQV_ARB_LEAD",
        "MQV_ARB_MAX_LAT",
        "MQV_ARB_SPACING",
        "MQV_ARB_ROW_AGE",
        "MQV_LOAD_THRESH"
    };
    logic [31:0] resets[5] = '{32'd64, 32'd40, 32'd2, 32'd16, 32'h0004_0008};
    for (int r = 0; r < 5; r++) begin
      rd_check(h({regs[r], "_OFFSET"}), resets[r], {regs[r], " reset"});
      check(h({regs[r], "_RESET"}) == resets[r], {"header ", regs[r], " reset"});
    end
    rd_check(h("MQV_LOAD_ROW_OFFSET"), 32'h0, "LOAD_ROW at reset");
  endtask

  task automatic test_arb_registers();
    string regs[5] = '{
        "MQV_ARB_LEAD",
        "MQV_ARB_MAX_LAT",
        "MQV_ARB_SPACING",
        "MQV_ARB_ROW_AGE",
        "MQV_LOAD_THRESH"
    };
    mqv_rt_cfg_t saved = cfg;
    for (int r = 0; r < 5; r++) begin
      logic [31:0] layout;
      if (r == 4) begin
        layout = (h("MQV_LOAD_THRESH_ON_MASK") << h("MQV_LOAD_THRESH_ON_SHIFT")) |
            (h("MQV_LOAD_THRESH_OFF_MASK") << h("MQV_LOAD_THRESH_OFF_SHIFT"));
      end else begin
        layout = h({regs[r], "_SLOTS_MASK"}) << h({regs[r], "_SLOTS_SHIFT"});
      end
      wr(h({regs[r], "_OFFSET"}), 32'hFFFF_FFFF);
      rd_check(h({regs[r], "_OFFSET"}), layout, {regs[r], " field layout"});
      wr(h({regs[r], "_OFFSET"}), 32'h0);
      rd_check(h({regs[r], "_OFFSET"}), 32'h0, {regs[r], " cleared"});
    end
    check(cfg == saved, "discharge shadows leave the active configuration");
    write_arb_shadows(saved);
    check(h("MQV_ARB_LEAD_MIN") == 16 && h("MQV_ARB_LEAD_MAX") == 64 && h("MQV_ARB_LEAD_MARGIN"
          ) == 13 && h("MQV_COMMIT_REFUSED_SHIFT") == 30, "header lead bound");

    // LOAD_ROW is read-only and shows the monitor's row
    load_row = 8'hA5;
    rd_check(h("MQV_LOAD_ROW_OFFSET"), 32'h0000_00A5, "LOAD_ROW follows the row");
    wr(h("MQV_LOAD_ROW_OFFSET"), 32'h0);
    load_row = 8'h3C;
    rd_check(h("MQV_LOAD_ROW_OFFSET"), 32'h0000_003C, "LOAD_ROW ignores writes");
  endtask

  // Lead outside 16 to 64 or below D + 13: nothing applied, bit 30 and
  // interrupt bit 7 until the next COMMIT write
  task automatic test_commit_refused();
    int                 leads   [6] = '{15, 65, 52, 0, 127, 20};
    int                 lats    [6] = '{0, 0, 40, 0, 10, 8};
    int                 goods   [3] = '{16, 64, 53};
    int                 glats   [3] = '{3, 51, 40};
    mqv_rt_cfg_t        old_cfg;
    mqv_rt_cfg_t        value;
    logic        [31:0] data;
    slot_t              target;
    wr(h("MQV_IRQ_STATUS_OFFSET"), h("MQV_IRQ_ALL"));
    for (int n = 0; n < 6; n++) begin
      old_cfg           = cfg;
      value             = random_cfg();
      value.arb_lead    = 7'(leads[n]);
      value.arb_max_lat = 6'(lats[n]);
      write_shadows(value);
      align_phase(2'(n));
      if (n == 5) begin
        wr(h("MQV_COMMIT_OFFSET"), (32'(1) << h("MQV_COMMIT_AT_SLOT_SHIFT")) | 32'(slot + 5));
      end else begin
        wr(h("MQV_COMMIT_OFFSET"), 32'h0);
      end
      step(32);
      check(cfg == old_cfg, $sformatf("refused commit %0d applies nothing", n));
      rd(h("MQV_COMMIT_OFFSET"), data);
      check(data[h("MQV_COMMIT_REFUSED_SHIFT")] && !data[h("MQV_COMMIT_PENDING_SHIFT")], $sformatf(
            "refused commit %0d: COMMIT 0x%08x", n, data));
      rd_check(h("MQV_IRQ_STATUS_OFFSET"), h("MQV_IRQ_COMMIT_REFUSED"), $sformatf(
               "refused commit %0d raises bit 7 alone", n));
      wr(h("MQV_IRQ_STATUS_OFFSET"), h("MQV_IRQ_ALL"));
      step(40);
      rd(h("MQV_COMMIT_OFFSET"), data);
      check(data[h("MQV_COMMIT_REFUSED_SHIFT")], "bit 30 held until the next COMMIT write");
    end
    check(h("MQV_IRQ_COMMIT_REFUSED") == 32'h80 && h("MQV_IRQ_DIS_LATE") == 32'h100 && h(
          "MQV_IRQ_ALL") == 32'h7FF, "header discharge IRQ bits");

    // The bound's edges are accepted, and the write clears bit 30 at once
    for (int n = 0; n < 3; n++) begin
      old_cfg           = cfg;
      value             = random_cfg();
      value.arb_lead    = 7'(goods[n]);
      value.arb_max_lat = 6'(glats[n]);
      write_shadows(value);
      align_phase(2'd1);
      wr(h("MQV_COMMIT_OFFSET"), 32'h0);
      target = (phase == 2'd0) ? slot : slot + slot_t'(1);
      expect_commit_at(target, old_cfg, value, $sformatf(
                       "lead %0d with latency %0d", goods[n], glats[n]));
      rd(h("MQV_COMMIT_OFFSET"), data);
      check(!data[h("MQV_COMMIT_REFUSED_SHIFT")], "COMMIT write clears bit 30");
      rd_check(h("MQV_IRQ_STATUS_OFFSET"), h("MQV_IRQ_COMMIT"), "accepted commit raises bit 6");
      wr(h("MQV_IRQ_STATUS_OFFSET"), h("MQV_IRQ_ALL"));
    end
  endtask

  task automatic test_dis_counters();
    logic [31:0] addrs[11];
    logic [31:0] base [11];
    logic [31:0] data;
    addrs[0] = h("MQV_DIS_SLOTS_OFFSET");
    addrs[1] = h("MQV_DIS_LATE_OFFSET");
    addrs[2] = h("MQV_ARB_ORDERS_OFFSET");
    for (int l = 0; l < 8; l++) begin
      addrs[3+l] = h("MQV_LNK_IDLE_FILL_BASE") + h("MQV_LNK_IDLE_FILL_STRIDE") * l;
    end
    check(h("MQV_LNK_IDLE_FILL_COUNT") == 8, "header idle fill count");
    foreach (addrs[n]) rd(addrs[n] + h("MQV_CTR_LO"), base[n]);

    // Counter n gets n + 1 events
    for (int cycle = 0; cycle < 11; cycle++) begin
      dis_ev.dis_slot  = (cycle <= 0);
      dis_ev.dis_late  = (cycle <= 1);
      dis_ev.arb_order = (cycle <= 2);
      for (int l = 0; l < 8; l++) dis_ev.idle_fill[l] = (cycle <= 3 + l);
      step(1);
    end
    clear_events();
    step(1);
    foreach (addrs[n]) begin
      rd_check(addrs[n] + h("MQV_CTR_LO"), base[n] + n + 1, $sformatf(
               "discharge counter at 0x%03x LO", addrs[n]));
      rd_check(addrs[n] + h("MQV_CTR_HI"), 32'h0, $sformatf(
               "discharge counter at 0x%03x HI", addrs[n]));
    end
    wr(addrs[2], 32'h0);
    rd_check(addrs[2], base[2] + 3, "discharge counter ignores writes");

    // The group keeps its own HI capture
    force dut.u_arb_counters.u_bank.g_ctr[0].count_q = 48'h0000_FFFF_FFFE;
    step(1);
    release dut.u_arb_counters.u_bank.g_ctr[0].count_q;
    rd_check(addrs[0], 32'hFFFF_FFFE, "DIS_SLOTS LO before carry");
    dis_ev.dis_slot = 1'b1;
    step(2);
    clear_events();
    step(1);
    rd(h("MQV_SYNC_ERR_OFFSET") + h("MQV_CTR_LO"), data);
    rd_check(addrs[0] + h("MQV_CTR_HI"), 32'h0, "HI from the group's capture after another LO");
    rd_check(addrs[0], 32'h0, "DIS_SLOTS LO after carry");
    rd_check(addrs[0] + h("MQV_CTR_HI"), 32'h1, "DIS_SLOTS HI after its LO read");
    wr(h("MQV_IRQ_STATUS_OFFSET"), h("MQV_IRQ_ALL"));
  endtask

  task automatic test_irq_discharge();
    wr(h("MQV_IRQ_STATUS_OFFSET"), h("MQV_IRQ_ALL"));
    dis_ev.dis_slot  = 1'b1;
    dis_ev.arb_order = 1'b1;
    step(1);
    clear_events();
    step(2);
    rd_check(h("MQV_IRQ_STATUS_OFFSET"), 32'h0, "discharge slots raise no interrupt");
    dis_ev.dis_late = 1'b1;
    step(1);
    clear_events();
    step(2);
    rd_check(h("MQV_IRQ_STATUS_OFFSET"), h("MQV_IRQ_DIS_LATE"), "late discharge raises bit 8");
    wr(h("MQV_IRQ_ENABLE_OFFSET"), h("MQV_IRQ_DIS_LATE"));
    step(1);
    check(irq, "irq_o for bit 8");
    wr(h("MQV_IRQ_STATUS_OFFSET"), h("MQV_IRQ_DIS_LATE"));
    step(1);
    check(!irq, "irq_o low after clearing bit 8");
    wr(h("MQV_IRQ_ENABLE_OFFSET"), 32'h0);
  endtask

  // Reset with the refusal flag, discharge counts and shadows set, then a
  // write in the second cycle after release
  task automatic test_arb_reset();
    mqv_rt_cfg_t value = cfg;
    value.arb_lead = 7'd10;
    write_arb_shadows(value);
    align_phase(2'd1);
    wr(h("MQV_COMMIT_OFFSET"), 32'h0);
    step(12);
    dis_ev.arb_order = 1'b1;
    step(3);
    clear_events();
    reset_in_write(h("MQV_ARB_SPACING_OFFSET"), 32'd9);
    check(cfg == spec_reset_cfg(), "discharge configuration resets");
    release_reset("ARB_SPACING write in the second cycle after reset");
    rd_check(h("MQV_ARB_SPACING_OFFSET"), 32'd9, "ARB_SPACING written in the second cycle");
    rd_check(h("MQV_ARB_LEAD_OFFSET"), 32'd64, "ARB_LEAD shadow reset");
    rd_check(h("MQV_COMMIT_OFFSET"), 32'h0, "refusal flag reset");
    rd_check(h("MQV_ARB_ORDERS_OFFSET"), 32'h0, "ARB_ORDERS reset");
  endtask

  // ==========================================================================
  // Credit registers
  // ==========================================================================

  // Reset values of the credit register table
  function automatic mqv_credit_cfg_t spec_crd_reset(int unsigned cells = 4096);
    mqv_credit_cfg_t value;
    value.window    = 6'd48;
    value.ctrl_wait = 8'd16;
    value.port_min  = 13'((cells / 8 - 48 < 64) ? cells / 8 - 48 : 64);
    value.port_cap  = 13'(cells / 4);
    for (int c = 0; c < 4; c++) begin
      value.allow[c]        = (cells >= 2048) ? 6'd4 : 6'd0;
      value.class_weight[c] = 4'd1;
    end
    for (int x = 0; x < 8; x++) begin
      value.src_weight[x] = 4'd1;
      value.rate[x]       = 16'd2083;
    end
    return value;
  endfunction

  function automatic logic [31:0] crd_allow_word(input mqv_credit_cfg_t value);
    logic [31:0] word = '0;
    for (int c = 0; c < 4; c++) begin
      word |= 32'(value.allow[c]) << (c * h("MQV_CRD_ALLOW_STEP"));
    end
    return word;
  endfunction

  // The weights pack like the fields of their registers, 4 bits each from
  // bit 0
  function automatic logic [31:0] class_weight_word(input mqv_credit_cfg_t value);
    return 32'(value.class_weight);
  endfunction

  function automatic logic [31:0] src_weight_word(input mqv_credit_cfg_t value);
    return 32'(value.src_weight);
  endfunction

  task automatic write_crd_shadows(input mqv_credit_cfg_t value);
    wr(h("MQV_CRD_WINDOW_OFFSET"), 32'(value.window) << h("MQV_CRD_WINDOW_CELLS_SHIFT"));
    wr(h("MQV_CRD_ALLOW_OFFSET"), crd_allow_word(value));
    wr(h("MQV_CTRL_WAIT_OFFSET"), 32'(value.ctrl_wait) << h("MQV_CTRL_WAIT_SLOTS_SHIFT"));
    wr(h("MQV_EGR_CLASS_WEIGHT_OFFSET"), class_weight_word(value));
    wr(h("MQV_EGR_SRC_WEIGHT_OFFSET"), src_weight_word(value));
    wr(h("MQV_EGR_PORT_MIN_OFFSET"), 32'(value.port_min) << h("MQV_EGR_PORT_MIN_CELLS_SHIFT"));
    wr(h("MQV_EGR_PORT_CAP_OFFSET"), 32'(value.port_cap) << h("MQV_EGR_PORT_CAP_CELLS_SHIFT"));
    for (int p = 0; p < 8; p++) begin
      wr(h("MQV_EGR_RATE_BASE") + h("MQV_EGR_RATE_STRIDE") * p, 32'(value.rate[p]));
    end
  endtask

  // Random values inside the commit bound: W + A(c) in 1 to 63 and
  // 8 (M + 40) at most 4096
  function automatic mqv_credit_cfg_t random_crd_cfg();
    mqv_credit_cfg_t value;
    value = {
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    };
    value.window = 6'($urandom_range(62));
    for (int c = 0; c < 4; c++) begin
      value.allow[c] = 6'($urandom_range(63 - int'(value.window), value.window == 0 ? 1 : 0));
    end
    value.port_min = 13'($urandom_range(472));
    return value;
  endfunction

  task automatic test_crd_reset_values();
    mqv_credit_cfg_t reset_cfg = spec_crd_reset();
    check(crd_cfg == reset_cfg, "active credit configuration at reset");
    rd_check(h("MQV_CRD_WINDOW_OFFSET"), 32'd48, "CRD_WINDOW reset");
    rd_check(h("MQV_CRD_ALLOW_OFFSET"), 32'h0404_0404, "CRD_ALLOW reset");
    rd_check(h("MQV_CTRL_WAIT_OFFSET"), 32'd16, "CTRL_WAIT reset");
    rd_check(h("MQV_EGR_CLASS_WEIGHT_OFFSET"), 32'h0000_1111, "EGR_CLASS_WEIGHT reset");
    rd_check(h("MQV_EGR_SRC_WEIGHT_OFFSET"), 32'h1111_1111, "EGR_SRC_WEIGHT reset");
    rd_check(h("MQV_EGR_PORT_MIN_OFFSET"), 32'd64, "EGR_PORT_MIN reset");
    rd_check(h("MQV_EGR_PORT_CAP_OFFSET"), 32'd1024, "EGR_PORT_CAP reset");
    for (int p = 0; p < 8; p++) begin
      rd_check(h("MQV_EGR_RATE_BASE") + h("MQV_EGR_RATE_STRIDE") * p, 32'd2083, $sformatf(
               "EGR_RATE[%0d] reset", p));
    end
    check(h("MQV_CRD_WINDOW_RESET") == 48 && h("MQV_CRD_ALLOW_RESET") == 32'h0404_0404 && h(
          "MQV_CTRL_WAIT_RESET") == 16 && h("MQV_EGR_CLASS_WEIGHT_RESET") == 32'h1111 && h(
          "MQV_EGR_SRC_WEIGHT_RESET") == 32'h1111_1111 && h("MQV_EGR_PORT_MIN_RESET") == 64 && h(
          "MQV_EGR_PORT_CAP_RESET") == 1024 && h("MQV_EGR_RATE_RESET") == 2083 && h(
          "MQV_EGR_RATE_COUNT") == 8, "header credit resets");
    check(h("MQV_EGR_RATE_BASE") == 32'h0C0 && h("MQV_EGR_RATE_STRIDE") == 4 && h(
          "MQV_CRD_FREE_OFFSET") == 32'h01C && h("MQV_CRD_WINDOW_OFFSET") == 32'h0A4 && h(
          "MQV_EGR_PORT_CAP_OFFSET") == 32'h0BC, "header credit offsets");
  endtask

  // All ones leaves exactly the fields of the table; then distinct values
  task automatic test_crd_registers();
    mqv_credit_cfg_t saved = crd_cfg;
    mqv_credit_cfg_t value;
    string regs[7] = '{
        "MQV_CRD_WINDOW",
        "MQV_CRD_ALLOW",
        "MQV_CTRL_WAIT",
        "MQV_EGR_CLASS_WEIGHT",
        "MQV_EGR_SRC_WEIGHT",
        "MQV_EGR_PORT_MIN",
        "MQV_EGR_PORT_CAP"
    };
    logic [31:0] layout[7] = '{
        32'h0000_003F,
        32'h3F3F_3F3F,
        32'h0000_00FF,
        32'h0000_FFFF,
        32'hFFFF_FFFF,
        32'h0000_1FFF,
        32'h0000_1FFF
    };
    for (int r = 0; r < 7; r++) begin
      wr(h({regs[r], "_OFFSET"}), 32'hFFFF_FFFF);
      rd_check(h({regs[r], "_OFFSET"}), layout[r], {regs[r], " field layout"});
      wr(h({regs[r], "_OFFSET"}), 32'h0);
      rd_check(h({regs[r], "_OFFSET"}), 32'h0, {regs[r], " cleared"});
    end
    for (int p = 0; p < 8; p++) begin
      logic [31:0] addr;
      addr = h("MQV_EGR_RATE_BASE") + h("MQV_EGR_RATE_STRIDE") * p;
      wr(addr, 32'hFFFF_FFFF);
      rd_check(addr, 32'h0000_FFFF, $sformatf("EGR_RATE[%0d] field layout", p));
    end
    check(h("MQV_CRD_WINDOW_CELLS_MASK") == 32'h3F && h("MQV_CRD_ALLOW_MASK") == 32'h3F && h(
          "MQV_CTRL_WAIT_SLOTS_MASK") == 32'hFF && h("MQV_EGR_PORT_MIN_CELLS_MASK"
          ) == 32'h1FFF && h("MQV_EGR_PORT_CAP_CELLS_MASK") == 32'h1FFF && h("MQV_EGR_RATE_MASK"
          ) == 32'hFFFF, "header credit masks");

    value = random_crd_cfg();
    write_crd_shadows(value);
    rd_check(h("MQV_CRD_WINDOW_OFFSET"), 32'(value.window), "CRD_WINDOW value");
    rd_check(h("MQV_CRD_ALLOW_OFFSET"), crd_allow_word(value), "CRD_ALLOW value");
    rd_check(h("MQV_CTRL_WAIT_OFFSET"), 32'(value.ctrl_wait), "CTRL_WAIT value");
    rd_check(h("MQV_EGR_CLASS_WEIGHT_OFFSET"), class_weight_word(value), "EGR_CLASS_WEIGHT value");
    rd_check(h("MQV_EGR_SRC_WEIGHT_OFFSET"), src_weight_word(value), "EGR_SRC_WEIGHT value");
    rd_check(h("MQV_EGR_PORT_MIN_OFFSET"), 32'(value.port_min), "EGR_PORT_MIN value");
    rd_check(h("MQV_EGR_PORT_CAP_OFFSET"), 32'(value.port_cap), "EGR_PORT_CAP value");
    for (int p = 0; p < 8; p++) begin
      rd_check(h("MQV_EGR_RATE_BASE") + h("MQV_EGR_RATE_STRIDE") * p, 32'(value.rate[p]), $sformatf(
               "EGR_RATE[%0d] value", p));
    end
    check(crd_cfg == saved, "credit shadows leave the active configuration");
    write_crd_shadows(saved);

    // CRD_FREE is read-only and shows the scheduler's count
    crd_free = 13'h1ABC;
    rd_check(h("MQV_CRD_FREE_OFFSET"), 32'h0000_1ABC, "CRD_FREE follows free cells");
    wr(h("MQV_CRD_FREE_OFFSET"), 32'h0);
    crd_free = 13'h0007;
    rd_check(h("MQV_CRD_FREE_OFFSET"), 32'h0000_0007, "CRD_FREE ignores writes");
    crd_free = '0;
  endtask

  // Credit shadows reach crd_cfg_o together with the others at phase 0
  task automatic test_crd_commit();
    mqv_rt_cfg_t            old_rt;
    mqv_rt_cfg_t            new_rt;
    mqv_credit_cfg_t        old_crd;
    mqv_credit_cfg_t        new_crd;
    slot_t                  target;
    logic            [31:0] at_slot;
    at_slot = 32'(1) << h("MQV_COMMIT_AT_SLOT_SHIFT");
    for (int trial = 0; trial < 4; trial++) begin
      old_rt  = cfg;
      old_crd = crd_cfg;
      new_rt  = (trial % 2 == 0) ? cfg : random_cfg();
      new_crd = random_crd_cfg();
      write_shadows(new_rt);
      write_crd_shadows(new_crd);
      check(crd_cfg == old_crd, "credit shadows do not reach crd_cfg_o");
      wr(h("MQV_IRQ_STATUS_OFFSET"), h("MQV_IRQ_ALL"));
      align_phase(2'(trial + 2));
      if (trial == 3) begin
        target = slot + slot_t'(7);
        wr(h("MQV_COMMIT_OFFSET"), at_slot | 32'(target));
      end else begin
        wr(h("MQV_COMMIT_OFFSET"), 32'h0);
        target = (phase == 2'd0) ? slot : slot + slot_t'(1);
      end
      expect_commit(target, {old_rt, old_crd}, {new_rt, new_crd}, $sformatf(
                    "credit commit %0d", trial));
      rd_check(h("MQV_IRQ_STATUS_OFFSET"), h("MQV_IRQ_COMMIT"), "credit commit raises bit 6");
    end

    // A credit write in the apply cycle reaches the shadow only
    old_crd = crd_cfg;
    new_crd = random_crd_cfg();
    write_crd_shadows(new_crd);
    target = slot + slot_t'(6);
    wr(h("MQV_COMMIT_OFFSET"), at_slot | 32'(target));
    while (!(phase == 2'd3 && slot == target - slot_t'(1))) begin
      step(1);
    end
    wr(h("MQV_EGR_RATE_BASE") + 5 * h("MQV_EGR_RATE_STRIDE"), 32'(~new_crd.rate[5]));
    check(crd_cfg == new_crd, "credit write in the apply cycle is not applied");
    rd_check(h("MQV_EGR_RATE_BASE") + 5 * h("MQV_EGR_RATE_STRIDE"), 32'(16'(~new_crd.rate[5])),
             "credit write in the apply cycle reaches the shadow");
    old_crd = new_crd;
    new_crd.rate[5] = ~new_crd.rate[5];
    align_phase(2'd1);
    wr(h("MQV_COMMIT_OFFSET"), 32'h0);
    expect_commit(slot + slot_t'(1), {cfg, old_crd}, {cfg, new_crd}, "following credit commit");
    wr(h("MQV_IRQ_STATUS_OFFSET"), h("MQV_IRQ_ALL"));
  endtask

  // W + A(c) outside 1 to 63 or 8 (M + 40) over 4096: nothing applied, COMMIT
  // bit 30 and interrupt bit 7 alone
  task automatic test_crd_refused();
    mqv_rt_cfg_t            old_rt;
    mqv_credit_cfg_t        old_crd;
    mqv_credit_cfg_t        value;
    mqv_rt_cfg_t            rt_value;
    logic            [31:0] data;
    slot_t                  target;
    int                     windows  [6] = '{0, 32, 63, 2, 0, 20};
    int                     allows   [6] = '{0, 32, 63, 62, 1, 4};
    int                     mins     [6] = '{64, 64, 64, 64, 473, 8191};
    int                     classes  [6] = '{2, 1, 3, 0, 0, 0};
    int                     good_w   [4] = '{1, 0, 31, 0};
    int                     good_a   [4] = '{0, 1, 32, 63};
    int                     good_m   [4] = '{472, 0, 64, 472};
    wr(h("MQV_IRQ_STATUS_OFFSET"), h("MQV_IRQ_ALL"));
    for (int n = 0; n < 6; n++) begin
      old_rt   = cfg;
      old_crd  = crd_cfg;
      rt_value = random_cfg();
      value    = random_crd_cfg();
      value.window = 6'(windows[n]);
      for (int c = 0; c < 4; c++) begin
        value.allow[c] = (c == classes[n] || n == 4) ? 6'(allows[n]) : 6'(1);
      end
      value.port_min = 13'(mins[n]);
      write_shadows(rt_value);
      write_crd_shadows(value);
      align_phase(2'(n));
      wr(h("MQV_COMMIT_OFFSET"), 32'h0);
      step(32);
      check(cfg == old_rt && crd_cfg == old_crd, $sformatf(
            "refused credit commit %0d applies nothing", n));
      rd(h("MQV_COMMIT_OFFSET"), data);
      check(data[h("MQV_COMMIT_REFUSED_SHIFT")] && !data[h("MQV_COMMIT_PENDING_SHIFT")], $sformatf(
            "refused credit commit %0d: COMMIT 0x%08x", n, data));
      rd_check(h("MQV_IRQ_STATUS_OFFSET"), h("MQV_IRQ_COMMIT_REFUSED"), $sformatf(
               "refused credit commit %0d raises bit 7 alone", n));
      wr(h("MQV_IRQ_STATUS_OFFSET"), h("MQV_IRQ_ALL"));
    end

    // The edges of the bound are accepted
    for (int n = 0; n < 4; n++) begin
      old_rt = cfg;
      old_crd = crd_cfg;
      value = random_crd_cfg();
      value.window = 6'(good_w[n]);
      for (int c = 0; c < 4; c++) begin
        value.allow[c] = 6'(good_a[n]);
      end
      value.port_min = 13'(good_m[n]);
      write_shadows(old_rt);
      write_crd_shadows(value);
      align_phase(2'd1);
      wr(h("MQV_COMMIT_OFFSET"), 32'h0);
      target = (phase == 2'd0) ? slot : slot + slot_t'(1);
      expect_commit(target, {old_rt, old_crd}, {old_rt, value}, $sformatf(
                    "window %0d, allowance %0d, share %0d", good_w[n], good_a[n], good_m[n]));
      rd(h("MQV_COMMIT_OFFSET"), data);
      check(!data[h("MQV_COMMIT_REFUSED_SHIFT")], "accepted credit commit clears bit 30");
      rd_check(h("MQV_IRQ_STATUS_OFFSET"), h("MQV_IRQ_COMMIT"), "accepted credit commit bit 6");
      wr(h("MQV_IRQ_STATUS_OFFSET"), h("MQV_IRQ_ALL"));
    end
  endtask

  // The credit counters take one event each per cycle and share the HI
  // capture of the counters of section 9, not that of the discharge group
  localparam int unsigned CrdWakeIndex = NumMainCtrs + 3 * 3 + 2;

  task automatic test_crd_capture();
    logic [31:0] crd_addr;
    logic [31:0] ecs_addr;
    logic [31:0] data;
    crd_addr = ctr_addr(5, 3, 2);
    ecs_addr = ctr_addr(7, 6, 0);
    check(crd_addr == 32'h370 && ecs_addr == 32'hA60, "header credit counter offsets");
    force dut.u_counters.g_ctr[CrdWakeIndex].count_q = 48'h0000_FFFF_FFFE;
    step(1);
    release dut.u_counters.g_ctr[CrdWakeIndex].count_q;
    rd_check(crd_addr + h("MQV_CTR_LO"), 32'hFFFF_FFFE, "CRD_WAKE LO before carry");
    set_event(5, 3, 2, 1'b1);
    step(2);
    clear_events();
    step(1);
    rd_check(crd_addr + h("MQV_CTR_HI"), 32'h0, "CRD_WAKE HI returns the capture");
    rd_check(crd_addr + h("MQV_CTR_LO"), 32'h0, "CRD_WAKE LO after carry");
    rd_check(crd_addr + h("MQV_CTR_HI"), 32'h1, "CRD_WAKE HI after its LO read");

    // A LO read of the discharge group leaves the capture
    force dut.u_counters.g_ctr[CrdWakeIndex].count_q = 48'h0001_FFFF_FFFF;
    step(1);
    release dut.u_counters.g_ctr[CrdWakeIndex].count_q;
    rd_check(crd_addr + h("MQV_CTR_LO"), 32'hFFFF_FFFF, "CRD_WAKE LO before second carry");
    set_event(5, 3, 2, 1'b1);
    step(1);
    clear_events();
    step(1);
    rd(h("MQV_DIS_SLOTS_OFFSET") + h("MQV_CTR_LO"), data);
    rd_check(crd_addr + h("MQV_CTR_HI"), 32'h1, "CRD_WAKE HI kept over a discharge LO read");

    // A LO read of another counter of the group ends it
    rd(ecs_addr + h("MQV_CTR_LO"), data);
    rd_check(crd_addr + h("MQV_CTR_HI"), 32'h2, "CRD_WAKE HI live after an ECS LO read");
    wr(h("MQV_IRQ_STATUS_OFFSET"), h("MQV_IRQ_ALL"));
  endtask

  // Interrupt bit 9 on any stale request or grant field, and on nothing else
  task automatic test_irq_crd();
    logic [31:0] data;
    wr(h("MQV_IRQ_STATUS_OFFSET"), h("MQV_IRQ_ALL"));
    wr(h("MQV_IRQ_ENABLE_OFFSET"), 32'h0);
    check(h("MQV_IRQ_CRD_STALE") == 32'h200, "header IRQ bit 9");
    crd_ev.grant_rx = 8'hFF;
    crd_ev.wake     = 8'hFF;
    ecs_ev.grants   = 8'hFF;
    ecs_ev.lent     = 8'hFF;
    ecs_ev.no_space = 8'hFF;
    ecs_ev.wake     = 8'hFF;
    step(1);
    clear_events();
    step(2);
    rd_check(h("MQV_IRQ_STATUS_OFFSET"), 32'h0, "other credit events raise no interrupt");
    for (int n = 0; n < 16; n++) begin
      if (n < 8) begin
        crd_ev.stale_rx[n] = 1'b1;
      end else begin
        ecs_ev.stale_rx[n-8] = 1'b1;
      end
      step(1);
      clear_events();
      step(2);
      rd_check(h("MQV_IRQ_STATUS_OFFSET"), h("MQV_IRQ_CRD_STALE"), $sformatf(
               "stale %s field %0d raises bit 9", n < 8 ? "grant" : "request", n % 8));
      check(!irq, "irq_o low while bit 9 is disabled");
      wr(h("MQV_IRQ_STATUS_OFFSET"), h("MQV_IRQ_CRD_STALE"));
      rd_check(h("MQV_IRQ_STATUS_OFFSET"), 32'h0, "bit 9 cleared");
    end
    ecs_ev.stale_rx[4] = 1'b1;
    step(1);
    clear_events();
    step(2);
    wr(h("MQV_IRQ_ENABLE_OFFSET"), h("MQV_IRQ_CRD_STALE"));
    step(1);
    check(irq, "irq_o for bit 9");
    wr(h("MQV_IRQ_ENABLE_OFFSET"), ~h("MQV_IRQ_CRD_STALE"));
    step(1);
    check(!irq, "irq_o masked by other enables");
    wr(h("MQV_IRQ_ENABLE_OFFSET"), h("MQV_IRQ_CRD_STALE"));

    // A stale field in the cycle of the clear keeps the bit set
    start_write_access(h("MQV_IRQ_STATUS_OFFSET"), h("MQV_IRQ_CRD_STALE"));
    crd_ev.stale_rx[6] = 1'b1;
    step(1);
    clear_events();
    apb_req = '0;
    rd_check(h("MQV_IRQ_STATUS_OFFSET"), h("MQV_IRQ_CRD_STALE"), "stale field wins over clear");
    wr(h("MQV_IRQ_STATUS_OFFSET"), h("MQV_IRQ_ALL"));
    step(1);
    check(!irq, "irq_o low after clearing bit 9");
    rd(h("MQV_IRQ_STATUS_OFFSET"), data);
    check(data == 32'h0, "IRQ_STATUS clear after bit 9");
    wr(h("MQV_IRQ_ENABLE_OFFSET"), 32'h0);
  endtask

  // With 512 cells the share may be at most 512 / 8 - 40 = 24. The build
  // resets it to 16 and A to 0, so its reset values commit.
  task automatic test_crd_small_buffer();
    int shares [4] = '{0, 24, 25, 64};
    bit refused[4] = '{0, 0, 1, 1};
    small_addr  = 12'(h("MQV_EGR_PORT_MIN_OFFSET"));
    small_write = 1'b0;
    step(1);
    check(!small_refuse && small_cfg == spec_crd_reset(512), "small buffer: reset values accepted");
    check(small_hit && small_rdata == 32'd16, "small buffer: EGR_PORT_MIN reads 16");
    foreach (shares[n]) begin
      small_wdata = 32'(shares[n]);
      small_write = 1'b1;
      step(1);
      small_write = 1'b0;
      step(1);
      check(small_refuse == refused[n], $sformatf(
            "small buffer: share %0d %s", shares[n], refused[n] ? "refused" : "accepted"));
    end
  endtask

  task automatic test_crd_unmapped();
    logic [11:0] holes[6] = '{12'h31C, 12'h3F8, 12'h91C, 12'h9F8, 12'hA80, 12'hAFC};
    logic [31:0] data;
    logic        err;
    foreach (holes[i]) begin
      apb_xfer(1'b0, holes[i], '0, data, err);
      check(err, $sformatf("read 0x%03x raises pslverr", holes[i]));
    end
  endtask

  // Reset with credit shadows, active values and counts set, then a credit
  // write in the second cycle after release
  task automatic test_crd_reset();
    mqv_credit_cfg_t value = random_crd_cfg();
    write_crd_shadows(value);
    align_phase(2'd1);
    wr(h("MQV_COMMIT_OFFSET"), 32'h0);
    step(8);
    check(crd_cfg == value, "credit configuration applied before reset");
    write_crd_shadows(random_crd_cfg());
    set_event(6, 2, 0, 1'b1);
    set_event(7, 5, 1, 1'b1);
    step(3);
    clear_events();
    reset_in_write(h("MQV_CTRL_WAIT_OFFSET"), 32'd77);
    check(crd_cfg == spec_crd_reset(), "credit configuration resets");
    release_reset("CTRL_WAIT write in the second cycle after reset");
    rd_check(h("MQV_CTRL_WAIT_OFFSET"), 32'd77, "CTRL_WAIT written in the second cycle");
    rd_check(h("MQV_CRD_WINDOW_OFFSET"), 32'd48, "CRD_WINDOW shadow reset");
    rd_check(h("MQV_EGR_RATE_BASE"), 32'd2083, "EGR_RATE shadow reset");
    rd_check(ctr_addr(6, 2, 0), 32'h0, "ECS_GRANTS reset");
    rd_check(ctr_addr(7, 5, 1), 32'h0, "ECS_WAKE reset");
    rd_check(h("MQV_IRQ_STATUS_OFFSET"), 32'h0, "IRQ_STATUS reset");
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    void'($urandom(32'd7));
    rst_n       = 1'b0;
    apb_req     = '0;
    core_id     = 3'd0;
    arbiter_en  = 1'b0;
    synced      = 1'b0;
    load_row    = '0;
    crd_free    = '0;
    small_addr  = '0;
    small_wdata = '0;
    small_write = 1'b0;
    clear_events();
    parse_header();
    repeat (3) @(posedge clk);
    #1;

    test_access_at_release();
    test_reset_values();
    test_arb_reset_values();
    test_header_map();
    test_shadow_rw();
    test_status();
    test_commit_unsynced();
    test_commit_next();
    test_commit_at_slot();
    test_irq();
    test_counters(0, FirstCrdGroup, NumMainCtrs, 69);
    test_late_burst();
    test_bursts(0, FirstCrdGroup);
    test_wide_carry();
    test_capture();
    test_arb_registers();
    test_commit_refused();
    test_dis_counters();
    test_irq_discharge();
    test_unmapped();
    test_reset_mid_operation();
    test_arb_reset();

    test_crd_reset_values();
    test_crd_registers();
    test_crd_commit();
    test_crd_refused();
    test_counters(FirstCrdGroup, NumCtrGroups, NumCrdCtrs, 40);
    test_bursts(FirstCrdGroup, NumCtrGroups);
    test_crd_capture();
    test_irq_crd();
    test_crd_small_buffer();
    test_crd_unmapped();
    test_crd_reset();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "register block test failed");
    end
    $finish;
  end

endmodule
