// Local register window testbench

module tb_lrw;

  import cor_pkg::*;

  localparam int unsigned DTCM_BYTES = 16 * 1024;
  localparam int unsigned WATCHDOG = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  int unsigned errors = 0;

  // Load-store unit
  mem_req_t [1:0] ex1_req;
  mem_rsp_t [1:0] ex2_rsp;
  mem_rsp_t [1:0] ex2_shadow_rsp;
  logic stall_ex2;
  logic clear = 1'b0;
  logic lrw_rd, lrw_rd_write, lrw_rd_gnt, lrw_rd_err;
  logic [REG_ADDR_W-1:0] lrw_rd_addr;
  word_t lrw_rd_data;

  cor_lsu #(
      .NUM_MEM   (2),
      .DTCM_BYTES(DTCM_BYTES)
  ) u_lsu (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .ex1_req_i       (ex1_req),
      .ex1_shadow_req_i(ex1_req),
      .hold_ex1_i      (stall_ex2),
      .kill_ex1_i      (1'b0),
      .hold_ex2_i      (stall_ex2),
      .kill_ex2_i      (1'b0),
      .stall_ex2_o     (stall_ex2),
      .ex2_rsp_o       (ex2_rsp),
      .ex2_shadow_rsp_o(ex2_shadow_rsp),
      .commit_st_i     ('0),
      .flush_i         (1'b0),
      .step_i          (1'b1),
      .drain_pause_i   (1'b0),
      .replay_window_i (1'b0),
      .sb_stall_o      (),
      .sb_empty_o      (),
      .sb_uncommitted_o(),
      .sb_fatal_o      (),
      .tcm_init_i      (1'b0),
      .tcm_block_i     (1'b0),
      .dtcm_init_busy_o(),
      .dma_valid_i     (1'b0),
      .dma_beat_i      ('0),
      .dma_ready_o     (),
      .dma_done_valid_o(),
      .dma_done_o      (),
      .dma_idle_o      (),
      .lrw_clear_i     (clear && !core_wr_busy),
      .lrw_rd_o        (lrw_rd),
      .lrw_rd_write_o  (lrw_rd_write),
      .lrw_rd_addr_o   (lrw_rd_addr),
      .lrw_rd_gnt_i    (lrw_rd_gnt),
      .lrw_rd_data_i   (lrw_rd_data),
      .lrw_rd_err_i    (lrw_rd_err),
      .ex1_pc_i        ('0),
      .ex1_ecc_i       (1'b0),
      .machine_i       (1'b1),
      .ex2_exc_slots_i ('0),
      .older_clear_i   (1'b1),
      .entry_wait_i    (1'b0),
      .commit_dev_st_i ('0),
      .commit_i        ('0),
      .trap_i          (1'b0),
      .dev_cut_o       (),
      .dev_hold_irq_o  (),
      .dev_write_err_o (),
      .dev_err_addr_o  (),
      .dev_req_o       (),
      .dev_rsp_i       ('0)
  );

  // Check that the shadow load path returns the main path's response
  always @(posedge clk) begin
    if (rst_n) begin
      for (int m = 0; m < 2; m++) begin
        if (ex2_shadow_rsp[m] != ex2_rsp[m]) begin
          $error("shadow load response differs on port %0d", m);
          errors++;
        end
      end
    end
  end

  // Configuration registers with a model of one register target
  logic core_wr_busy;
  logic psel = 1'b0, penable = 1'b0, pwrite = 1'b0;
  logic [11:0] paddr = '0;
  word_t pwdata = '0, prdata;
  logic pready, pslverr;
  mode_e default_mode;
  reg_req_t [NUM_REG_TARGETS-1:0] reg_req;
  reg_rsp_t [NUM_REG_TARGETS-1:0] reg_rsp;
  logic [NUM_MEM_PORTS-1:0] core_wr = '0;
  logic [NUM_MEM_PORTS-1:0][REG_ADDR_W-1:0] core_wr_addr = '0;
  word_t [NUM_MEM_PORTS-1:0] core_wr_data = '0;
  logic copy_err;
  word_t safe_limits = 32'h0000_0803;
  word_t replays = 32'd5;
  logic clear_q = 1'b0;

  cor_cfg u_cfg (
      .clk_i         (clk),
      .bus_rst_ni    (rst_n),
      .raw_bus_rst_ni(rst_n),
      .rst_ni        (rst_n),
      .bus_block_i   (1'b0),
      .core_block_i  (1'b0),
      .psel_i        (psel),
      .penable_i     (penable),
      .pwrite_i      (pwrite),
      .paddr_i       (paddr),
      .pwdata_i      (pwdata),
      .pstrb_i       (4'hf),
      .prdata_o      (prdata),
      .pready_o      (pready),
      .pslverr_o     (pslverr),
      .default_mode_o(default_mode),
      .reg_req_o     (reg_req),
      .reg_rsp_i     (reg_rsp),
      .core_rd_i     (lrw_rd),
      .core_rd_write_i(lrw_rd_write),
      .core_rd_addr_i(lrw_rd_addr),
      .core_rd_gnt_o (lrw_rd_gnt),
      .core_rd_data_o(lrw_rd_data),
      .core_rd_err_o (lrw_rd_err),
      .core_wr_i     (core_wr),
      .core_wr_addr_i(core_wr_addr),
      .core_wr_data_i(core_wr_data),
      .core_wr_busy_o(core_wr_busy),
      .copy_err_o    (copy_err)
  );

  // The safety target holds SAFE_LIMITS, SAFE_CLEAR and CNT_REPLAY
  // Its clear lands one cycle after the write, as in the safety manager.
  always_comb begin
    logic [11:0] addr;
    addr = reg_req[RT_SAFETY].addr;
    reg_rsp = '0;
    for (int t = 0; t < NUM_REG_TARGETS; t++) reg_rsp[t].err = 1'b1;
    reg_rsp[RT_SAFETY].err = !(addr inside {12'hc00, 12'hc08, 12'hc50})
        || (reg_req[RT_SAFETY].write && addr == 12'hc50);
    if (!reg_req[RT_SAFETY].write) begin
      if (addr == 12'hc00) reg_rsp[RT_SAFETY].rdata = safe_limits;
      if (addr == 12'hc50) reg_rsp[RT_SAFETY].rdata = replays;
    end
  end

  always @(posedge clk) begin
    clear_q <= reg_req[RT_SAFETY].commit && reg_req[RT_SAFETY].addr == 12'hc08
        && reg_req[RT_SAFETY].wdata[1];
    if (clear_q) replays <= '0;
    if (reg_req[RT_SAFETY].commit && reg_req[RT_SAFETY].addr == 12'hc00) begin
      safe_limits <= reg_req[RT_SAFETY].wdata;
    end
  end

  // Check that the window never writes a register before commit
  always @(posedge clk) begin
    if (rst_n && lrw_rd_gnt && lrw_rd_write) begin
      for (int t = 0; t < NUM_REG_TARGETS; t++) begin
        if (reg_req[t].commit) begin
          $error("a window store wrote its register from EX2");
          errors++;
        end
      end
    end
  end

  task automatic check(bit ok, string what);
    if (!ok) begin
      $error("%s", what);
      errors++;
    end
  endtask

  // Issue one group of window accesses and wait for it to leave EX2
  task automatic window_group(logic [1:0] ports, logic [1:0] stores, logic [11:0] off0,
                              logic [11:0] off1, int clear_after, output word_t data[2],
                              output logic [1:0] fault, output exc_e cause[2]);
    int held = 0;
    #1;
    for (int m = 0; m < 2; m++) begin
      ex1_req[m]       = '0;
      ex1_req[m].valid = ports[m];
      ex1_req[m].load  = !stores[m];
      ex1_req[m].store = stores[m];
      ex1_req[m].size  = SIZE_W;
      ex1_req[m].addr  = LRW_BASE + word_t'(m == 0 ? off0 : off1);
    end
    clear = 1'b0;
    @(posedge clk);
    #1 ex1_req = '0;
    // The group sits in EX2 until the pipe ahead is clear
    do begin
      if (held == clear_after) clear = 1'b1;
      @(posedge clk);
      held++;
    end while (stall_ex2);
    for (int m = 0; m < 2; m++) begin
      data[m]  = ex2_rsp[m].word;
      fault[m] = ex2_rsp[m].exc_valid;
      cause[m] = ex2_rsp[m].exc_cause;
      if (ports[m]) begin
        check(ex2_rsp[m].valid, "window access gives no response");
      end
      if (ports[m] && !stores[m]) begin
        // The word carries the check bits of its word offset, as a DTCM word would
        check(ex2_rsp[m].bank_cw == cor_secded_pkg::dtcm_encode(
              ex2_rsp[m].word, cor_secded_pkg::dtcm_addr_t'((m == 0 ? off0 : off1) >> 2)),
              "window word is not a clean codeword");
      end
    end
    check(held > clear_after, "window access left EX2 before the pipe ahead was clear");
    #1 clear = 1'b0;
  endtask

  task automatic window_loads(logic [1:0] ports, logic [11:0] off0, logic [11:0] off1,
                              int clear_after, output word_t data[2], output logic [1:0] fault);
    exc_e cause[2];
    window_group(ports, 2'b00, off0, off1, clear_after, data, fault, cause);
    for (int m = 0; m < 2; m++) begin
      check(!(ports[m] && fault[m]) || cause[m] == EXC_LOAD_ACCESS, $sformatf(
            "window load fault on port %0d has cause %0d", m, cause[m]));
    end
  endtask

  // Commit window stores on the given ports
  task automatic core_write(logic [1:0] ports, logic [11:0] off0, word_t data0,
                            logic [11:0] off1, word_t data1);
    #1;
    core_wr = ports;
    core_wr_addr[0] = off0;
    core_wr_data[0] = data0;
    core_wr_addr[1] = off1;
    core_wr_data[1] = data1;
    @(posedge clk);
    #1 core_wr = '0;
  endtask

  // One APB transfer
  task automatic apb(bit write, logic [11:0] addr, word_t data, output word_t rdata,
                     output logic err);
    #1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    @(posedge clk);
    #1 penable = 1'b1;
    @(posedge clk);
    rdata = prdata;
    err   = pslverr;
    check(pready, "APB transfer took a wait state");
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog expired");
  end

  initial begin
    word_t data[2];
    logic [1:0] fault;
    word_t rdata;
    logic err;

    ex1_req = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (3) @(posedge clk);

    $display("phase: window loads");
    window_loads(2'b01, 12'h000, 12'h000, 2, data, fault);
    check(!fault[0] && data[0] == 32'd2, $sformatf("CFG_MODE reads %h", data[0]));
    window_loads(2'b11, 12'hc00, 12'h000, 0, data, fault);
    check(fault == 2'b00 && data[0] == 32'h0803 && data[1] == 32'd2, $sformatf(
          "two window loads read %h %h", data[0], data[1]));
    window_loads(2'b10, 12'h000, 12'h0c4, 1, data, fault);
    check(fault[1], "window load of an undecoded offset raises no fault");

    $display("phase: core writes after APB writes");
    // Both ports commit in one cycle, slot 1 lands last
    #1;
    core_wr = 2'b11;
    core_wr_addr[0] = 12'hc00;
    core_wr_data[0] = 32'h0000_0405;
    core_wr_addr[1] = 12'hc00;
    core_wr_data[1] = 32'h0000_0506;
    @(posedge clk);
    #1 core_wr = '0;
    while (core_wr_busy) @(posedge clk);
    check(safe_limits == 32'h0506, $sformatf(
          "SAFE_LIMITS holds %h after two core writes", safe_limits));

    // An APB write and a core write in one cycle: the APB goes first, the core value stands
    fork
      apb(1'b1, 12'h000, 32'd0, rdata, err);
      begin
        @(posedge clk);
        #1;
        core_wr = 2'b01;
        core_wr_addr[0] = 12'h000;
        core_wr_data[0] = 32'd1;
        @(posedge clk);
        #1 core_wr = '0;
      end
    join
    while (core_wr_busy) @(posedge clk);
    @(posedge clk);
    check(default_mode == MODE_OPPORTUNISTIC, $sformatf(
          "CFG_MODE is %0d, the core wrote 1", default_mode));

    // A committed write to a read-only register, which EX2 would have refused, is dropped
    #1;
    core_wr = 2'b01;
    core_wr_addr[0] = 12'h004;
    core_wr_data[0] = 32'hffff_ffff;
    @(posedge clk);
    #1 core_wr = '0;
    while (core_wr_busy) @(posedge clk);
    apb(1'b0, 12'h004, 32'd0, rdata, err);
    check(!err && rdata != 32'hffff_ffff, "core write changed CFG_ID");

    // The window reads back what the APB wrote
    apb(1'b1, 12'hc00, 32'h0000_0707, rdata, err);
    window_loads(2'b01, 12'hc00, 12'h000, 0, data, fault);
    check(data[0] == 32'h0707, $sformatf("window reads %h after an APB write", data[0]));

    $display("phase: window store faults");
    begin
      exc_e cause[2];
      word_t limits_before;
      limits_before = safe_limits;
      window_group(2'b11, 2'b11, 12'hc00, 12'h004, 0, data, fault, cause);
      check(fault == 2'b10 && cause[1] == EXC_STORE_ACCESS, $sformatf(
            "stores to SAFE_LIMITS and CFG_ID raise faults %b, cause %0d", fault, cause[1]));
      check(safe_limits == limits_before, "window store wrote SAFE_LIMITS in EX2");
      window_group(2'b01, 2'b01, 12'h0c4, 12'h000, 1, data, fault, cause);
      check(fault[0] && cause[0] == EXC_STORE_ACCESS, "store to an undecoded offset raises no fault");
      window_group(2'b01, 2'b01, 12'hc50, 12'h000, 0, data, fault, cause);
      check(fault[0] && cause[0] == EXC_STORE_ACCESS, "store to CNT_REPLAY raises no fault");
      window_group(2'b11, 2'b10, 12'hc08, 12'hc00, 0, data, fault, cause);
      check(fault == 2'b00, "load of SAFE_CLEAR or store to SAFE_LIMITS raises a fault");
      check(data[0] == 32'd0, $sformatf("SAFE_CLEAR reads %h", data[0]));

      $display("phase: window load behind a window store of its group");
      window_group(2'b11, 2'b01, 12'hc08, 12'hc50, 0, data, fault, cause);
      check(fault == 2'b10 && cause[1] == EXC_DEVICE_RETRY, $sformatf(
            "load behind a store gives faults %b, cause %0d", fault, cause[1]));

      $display("phase: window load right behind a clear");
      check(replays == 32'd5, "CNT_REPLAY model lost its start value");
      fork
        core_write(2'b01, 12'hc08, 32'd2, 12'h000, 32'd0);
        window_loads(2'b01, 12'hc50, 12'h000, 0, data, fault);
      join
      check(!fault[0] && data[0] == 32'd0, $sformatf(
            "window load after the clear reads CNT_REPLAY %h", data[0]));
    end

    $display("phase: copy disagreement in the core-side state");
    @(negedge clk);
    force u_cfg.u_core_state.copy_q[1][0] = !u_cfg.u_core_state.copy_q[1][0];
    #1;
    check(copy_err, "flipped copy raises no copy error");
    check(default_mode == MODE_OPPORTUNISTIC, "flipped copy changed the mode");
    @(posedge clk);
    #1 release u_cfg.u_core_state.copy_q[1][0];
    @(posedge clk);
    #1;
    check(!copy_err, "flipped copy is not rewritten");

    repeat (5) @(posedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
