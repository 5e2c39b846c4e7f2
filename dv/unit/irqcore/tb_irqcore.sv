// Interrupt entry and debug halts through the whole core

module tb_irqcore;
  import cor_pkg::*;
  import cor_sys_pkg::*;

  localparam int unsigned NUM_SLOTS = cor_cfg_pkg::NUM_SLOTS;
  localparam int unsigned BUNDLE_BYTES = 4 * NUM_SLOTS;
  localparam int unsigned MACRO_WORDS = 2048;
  localparam int unsigned FILL_BUNDLES = 128;
  localparam int unsigned NUM_TRIALS = 60;
  localparam int unsigned SOURCE = 5;
  localparam int unsigned HIGH_SOURCE = 12;
  localparam int unsigned DIV_SOURCE = 3;
  localparam word_t VECTOR_BASE = 32'h400;
  localparam word_t LOOP_PC = 32'h080;
  localparam int unsigned EXPECTED_ENTRY = 4;
  localparam int unsigned EXPECTED_HANDLER = 8;

  import "DPI-C" context function int tb_ram_write(
    input string tag,
    input int column,
    input int row,
    input int index,
    input longint unsigned codeword
  );

  logic clk = 1'b0;
  logic rst_n;
  logic tcm_init;
  always #5 clk = !clk;

  int unsigned errors = 0;
  int unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  logic fetch_enable;
  logic cfg_psel, cfg_penable, cfg_pwrite, cfg_pready, cfg_pslverr;
  logic [11:0] cfg_paddr;
  word_t cfg_pwdata, cfg_prdata;
  logic [NUM_IRQS-1:0] irq;
  logic dbg_rst_n;
  logic dbg_psel, dbg_penable, dbg_pwrite, dbg_pslverr;
  logic [11:0] dbg_paddr;
  word_t dbg_pwdata, dbg_prdata;

  // Only the configuration and debug ports, the interrupts and the trace are used here
  /* verilator lint_off PINCONNECTEMPTY */
  cor_top u_dut (
      .clk_i            (clk),
      .bus_rst_ni       (rst_n),
      .rst_ni           (rst_n),
      .dbg_rst_ni       (dbg_rst_n),
      .boot_addr_i      (32'h0),
      .fetch_enable_i   (fetch_enable),
      .tcm_init_i       (tcm_init),
      .m_axi_awid_o     (),
      .m_axi_awaddr_o   (),
      .m_axi_awlen_o    (),
      .m_axi_awsize_o   (),
      .m_axi_awburst_o  (),
      .m_axi_awlock_o   (),
      .m_axi_awcache_o  (),
      .m_axi_awprot_o   (),
      .m_axi_awvalid_o  (),
      .m_axi_awready_i  (1'b0),
      .m_axi_wdata_o    (),
      .m_axi_wstrb_o    (),
      .m_axi_wlast_o    (),
      .m_axi_wvalid_o   (),
      .m_axi_wready_i   (1'b0),
      .m_axi_bid_i      ('0),
      .m_axi_bresp_i    ('0),
      .m_axi_bvalid_i   (1'b0),
      .m_axi_bready_o   (),
      .m_axi_arid_o     (),
      .m_axi_araddr_o   (),
      .m_axi_arlen_o    (),
      .m_axi_arsize_o   (),
      .m_axi_arburst_o  (),
      .m_axi_arlock_o   (),
      .m_axi_arcache_o  (),
      .m_axi_arprot_o   (),
      .m_axi_arvalid_o  (),
      .m_axi_arready_i  (1'b0),
      .m_axi_rid_i      ('0),
      .m_axi_rdata_i    ('0),
      .m_axi_rresp_i    ('0),
      .m_axi_rlast_i    (1'b0),
      .m_axi_rvalid_i   (1'b0),
      .m_axi_rready_o   (),
      .s_axi_awid_i     ('0),
      .s_axi_awaddr_i   ('0),
      .s_axi_awlen_i    ('0),
      .s_axi_awsize_i   ('0),
      .s_axi_awburst_i  ('0),
      .s_axi_awvalid_i  (1'b0),
      .s_axi_awready_o  (),
      .s_axi_wdata_i    ('0),
      .s_axi_wstrb_i    ('0),
      .s_axi_wlast_i    (1'b0),
      .s_axi_wvalid_i   (1'b0),
      .s_axi_wready_o   (),
      .s_axi_bid_o      (),
      .s_axi_bresp_o    (),
      .s_axi_bvalid_o   (),
      .s_axi_bready_i   (1'b0),
      .s_axi_arid_i     ('0),
      .s_axi_araddr_i   ('0),
      .s_axi_arlen_i    ('0),
      .s_axi_arsize_i   ('0),
      .s_axi_arburst_i  ('0),
      .s_axi_arvalid_i  (1'b0),
      .s_axi_arready_o  (),
      .s_axi_rid_o      (),
      .s_axi_rdata_o    (),
      .s_axi_rresp_o    (),
      .s_axi_rlast_o    (),
      .s_axi_rvalid_o   (),
      .s_axi_rready_i   (1'b0),
      .cfg_psel_i       (cfg_psel),
      .cfg_penable_i    (cfg_penable),
      .cfg_pwrite_i     (cfg_pwrite),
      .cfg_paddr_i      (cfg_paddr),
      .cfg_pwdata_i     (cfg_pwdata),
      .cfg_pstrb_i      (4'hf),
      .cfg_prdata_o     (cfg_prdata),
      .cfg_pready_o     (cfg_pready),
      .cfg_pslverr_o    (cfg_pslverr),
      .dbg_psel_i       (dbg_psel),
      .dbg_penable_i    (dbg_penable),
      .dbg_pwrite_i     (dbg_pwrite),
      .dbg_paddr_i      (dbg_paddr),
      .dbg_pwdata_i     (dbg_pwdata),
      .dbg_pstrb_i      (4'hf),
      .dbg_prdata_o     (dbg_prdata),
      .dbg_pready_o     (),
      .dbg_pslverr_o    (dbg_pslverr),
      .irq_i            (irq),
      .fault_corrected_o(),
      .fault_fatal_o    (),
      .fault_pairs_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  trace_t trace;
  assign trace = u_dut.trace;

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $display("ERROR at cycle %0d: %s", cycle, what);
    end
  endtask

  // Encode the few operations the program needs
  function automatic word_t op_i(input int rd, input int rs1, input int funct3, input int imm,
                                 input logic [6:0] opcode);
    return {12'(imm), 5'(rs1), 3'(funct3), 5'(rd), opcode};
  endfunction

  function automatic word_t addi(input int rd, input int rs1, input int imm);
    return op_i(rd, rs1, 0, imm, OPC_OP_IMM);
  endfunction

  function automatic word_t slli(input int rd, input int rs1, input int shamt);
    return op_i(rd, rs1, 1, shamt, OPC_OP_IMM);
  endfunction

  // REM and DIVU
  function automatic word_t rem(input int rd, input int rs1, input int rs2);
    return {7'h01, 5'(rs2), 5'(rs1), 3'd6, 5'(rd), OPC_OP};
  endfunction

  function automatic word_t divu(input int rd, input int rs1, input int rs2);
    return {7'h01, 5'(rs2), 5'(rs1), 3'd5, 5'(rd), OPC_OP};
  endfunction

  function automatic word_t csr_op(input int rd, input int funct3, input int rs1,
                                   input logic [11:0] csr);
    return {csr, 5'(rs1), 3'(funct3), 5'(rd), OPC_SYSTEM};
  endfunction

  function automatic word_t jal(input int rd, input int offset);
    logic [20:0] imm;
    imm = 21'(offset);
    return {imm[20], imm[10:1], imm[11], imm[19:12], 5'(rd), OPC_JAL};
  endfunction

  localparam word_t MRET = 32'h3020_0073;
  localparam word_t LOOP_SETUP_PC = 32'h600;
  localparam word_t DIV_LOOP_PC = 32'h700;
  localparam int unsigned LOOP_PASSES = 50;

  // Set up hardware loop 0 with its count in rs1 and a body of imm6 + 1 bundles
  function automatic word_t lpsetup(input int rs1, input int imm6);
    return {F7_LPSETUP, 6'(imm6), 6'(rs1), 6'(0), OPC_CUSTOM1};
  endfunction

  // Place one word as a codeword in its ITCM column
  task automatic put(input word_t addr, input word_t word);
    int unsigned bundle;
    bundle = addr / BUNDLE_BYTES;
    if (tb_ram_write(
            "itcm",
            int'((addr / 4) % NUM_SLOTS),
            int'(bundle / MACRO_WORDS),
            int'(bundle % MACRO_WORDS),
            64'(cor_secded_pkg::secded39_encode(
                word))
        ) == 0) begin
      $fatal(1, "no ITCM macro holds %h", addr);
    end
  endtask

  // Slot address of a bundle
  function automatic word_t at(input word_t bundle_pc, input int slot);
    return bundle_pc + word_t'(4 * slot);
  endfunction

  task automatic load_program();
    for (int b = 0; b < FILL_BUNDLES; b++) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        put(at(word_t'(b * BUNDLE_BYTES), s), NOP_WORD);
      end
    end

    // Set the vector base and enable external interrupts
    put(at(32'h000, 0), addi(5, 0, int'(VECTOR_BASE)));
    put(at(32'h000, 1), addi(6, 0, 1));
    put(at(32'h020, 0), slli(6, 6, 11));
    put(at(32'h020, NUM_SLOTS - 1), csr_op(0, 1, 5, CSR_MTVEC));
    put(at(32'h040, NUM_SLOTS - 1), csr_op(0, 2, 6, CSR_MIE));
    put(at(32'h060, NUM_SLOTS - 1), csr_op(0, 6, 8, CSR_MSTATUS));

    // Main loop, whose first bundle splits in mandatory mode
    put(at(LOOP_PC, 0), addi(10, 10, 1));
    put(at(LOOP_PC, NUM_SLOTS / 2), addi(11, 11, 1));
    put(at(LOOP_PC + 32'h20, 0), addi(12, 12, 1));
    put(at(LOOP_PC + 32'h20, 1), addi(13, 13, 1));
    put(at(LOOP_PC + 32'h40, 0), addi(14, 14, 1));
    put(at(LOOP_PC + 32'h40, NUM_SLOTS - 1), jal(
        0, int'(LOOP_PC) - int'(at(LOOP_PC + 32'h40, NUM_SLOTS - 1))));

    // Hardware loop of two bundles, the second split in mandatory mode, reached over the debug
    // port and left in a loop of its own
    put(at(LOOP_SETUP_PC, 0), addi(15, 0, 0));
    put(at(LOOP_SETUP_PC, 1), addi(16, 0, int'(LOOP_PASSES)));
    put(at(LOOP_SETUP_PC + 32'h20, NUM_SLOTS - 1), lpsetup(16, 1));
    put(at(LOOP_SETUP_PC + 32'h40, 0), addi(15, 15, 1));
    put(at(LOOP_SETUP_PC + 32'h60, 0), addi(17, 17, 1));
    put(at(LOOP_SETUP_PC + 32'h60, NUM_SLOTS / 2), addi(18, 18, 1));
    put(at(LOOP_SETUP_PC + 32'h80, NUM_SLOTS - 1), jal(0, -4 * int'(NUM_SLOTS - 1)));

    // Exception entry: stop in a loop
    put(at(VECTOR_BASE, NUM_SLOTS - 1), jal(0, 0));

    // Handler of the low source: count, read the cause and return
    put(at(VECTOR_BASE + SOURCE * BUNDLE_BYTES, 0), addi(20, 20, 1));
    put(at(VECTOR_BASE + SOURCE * BUNDLE_BYTES, NUM_SLOTS - 1), csr_op(21, 2, 0, CSR_MCAUSE));
    put(at(VECTOR_BASE + SOURCE * BUNDLE_BYTES + 32'h20, NUM_SLOTS - 1), MRET);

    // Handler of the high source
    put(at(VECTOR_BASE + HIGH_SOURCE * BUNDLE_BYTES, 0), addi(22, 22, 1));
    put(at(VECTOR_BASE + HIGH_SOURCE * BUNDLE_BYTES, NUM_SLOTS - 1), MRET);

    // Loop whose first bundle divides in slot 1, and a handler that divides in the same slot
    put(at(DIV_LOOP_PC, 0), addi(23, 23, 1));
    put(at(DIV_LOOP_PC, 1), rem(24, 25, 26));
    put(at(DIV_LOOP_PC + 32'h20, NUM_SLOTS - 1), jal(
        0, int'(DIV_LOOP_PC) - int'(at(DIV_LOOP_PC + 32'h20, NUM_SLOTS - 1))));
    put(at(VECTOR_BASE + DIV_SOURCE * BUNDLE_BYTES, 1), divu(27, 28, 26));
    put(at(VECTOR_BASE + DIV_SOURCE * BUNDLE_BYTES + 32'h20, NUM_SLOTS - 1), MRET);
  endtask

  // Run one APB transfer on the configuration port
  task automatic apb_write(input logic [11:0] addr, input word_t data);
    @(negedge clk);
    cfg_psel = 1'b1;
    cfg_penable = 1'b0;
    cfg_pwrite = 1'b1;
    cfg_paddr = addr;
    cfg_pwdata = data;
    @(negedge clk);
    cfg_penable = 1'b1;
    #1;
    check(!cfg_pslverr, $sformatf("configuration write to %h failed", addr));
    @(negedge clk);
    cfg_psel = 1'b0;
    cfg_penable = 1'b0;
  endtask

  task automatic apb_read(input logic [11:0] addr, output word_t data);
    @(negedge clk);
    cfg_psel = 1'b1;
    cfg_penable = 1'b0;
    cfg_pwrite = 1'b0;
    cfg_paddr = addr;
    @(negedge clk);
    cfg_penable = 1'b1;
    #1;
    check(!cfg_pslverr, $sformatf("configuration read of %h failed", addr));
    data = cfg_prdata;
    @(negedge clk);
    cfg_psel = 1'b0;
    cfg_penable = 1'b0;
  endtask

  // Run one transfer on the debug port
  task automatic dbg_access(input bit write, input logic [11:0] addr, input word_t wdata,
                            output word_t rdata, output bit error);
    @(negedge clk);
    dbg_psel = 1'b1;
    dbg_penable = 1'b0;
    dbg_pwrite = write;
    dbg_paddr = addr;
    dbg_pwdata = wdata;
    @(negedge clk);
    dbg_penable = 1'b1;
    #1;
    rdata = dbg_prdata;
    error = dbg_pslverr;
    @(negedge clk);
    dbg_psel = 1'b0;
    dbg_penable = 1'b0;
  endtask

  task automatic dbg_write(input logic [11:0] addr, input word_t wdata);
    word_t unused;
    bit error;
    dbg_access(1'b1, addr, wdata, unused, error);
    check(!error, $sformatf("debug write to %h failed", addr));
  endtask

  task automatic dbg_read(input logic [11:0] addr, output word_t rdata);
    bit error;
    dbg_access(1'b0, addr, '0, rdata, error);
    check(!error, $sformatf("debug read of %h failed", addr));
  endtask

  // Poll the status until the halted bit reaches a value
  task automatic dbg_wait_halted(input bit halted, input string what);
    word_t status;
    for (int tries = 0; tries < 100; tries++) begin
      dbg_read(DBG_STATUS, status);
      if (status[0] == halted) break;
    end
    check(status[0] == halted, $sformatf("%s: status %h", what, status));
  endtask

  // Count bundle ends and check that a halt never lands inside a bundle
  int unsigned bundle_ends = 0;
  int unsigned withholds = 0;
  int unsigned loop_upsets_seen = 0;
  int unsigned halts = 0;
  logic halted_seen = 1'b0;

  always @(negedge clk) begin
    if (rst_n && trace.withhold) begin
      withholds++;
    end
    if (rst_n && trace.commit.valid) begin
      check(!trace.halted, $sformatf("commit at %h while halted", trace.commit.bundle_pc));
      if (trace.commit.next_pc[$clog2(BUNDLE_BYTES)-1:0] == '0) begin
        bundle_ends++;
      end
    end
    if (rst_n && trace.halted && !halted_seen) begin
      halts++;
      check(u_dut.u_core.u_check_commit.u_gate.arch_pc[$clog2(BUNDLE_BYTES)-1:0] == '0, $sformatf(
            "halt inside a bundle at %h", u_dut.u_core.u_check_commit.u_gate.arch_pc));
      check(!replay_open, "halt before the replay of a withheld group committed");
    end
    halted_seen = rst_n && trace.halted;
  end

  // Watch every entry and every commit
  int unsigned entries = 0;
  int unsigned entry_cycle = 0;
  int unsigned handler_cycle = 0;
  word_t entry_epc = '0;
  int unsigned last_source = 0;
  logic returned = 1'b0;
  logic replay_open = 1'b0;
  int unsigned replays_first = 0;

  // An entry must wait for the commit of a withheld group's replay
  always @(negedge clk) begin
    if (rst_n && trace.withhold) begin
      replay_open = 1'b1;
    end
    if (rst_n && trace.irq_taken) begin
      check(!replay_open, "entry before the replay of a withheld group committed");
    end
    if (rst_n && trace.commit.valid) begin
      if (replay_open) begin
        replays_first++;
      end
      replay_open = 1'b0;
    end
  end

  // Every entry into the divide loop's handler follows a pass of the loop's divide bundle, and
  // takes the place of the bundle after it
  logic div_pass_seen = 1'b0;
  logic div_returned = 1'b0;
  int unsigned div_entries = 0;

  always @(negedge clk) begin
    if (rst_n && trace.commit.valid && trace.commit.bundle_pc == DIV_LOOP_PC) begin
      div_pass_seen = 1'b1;
    end
    if (rst_n && trace.commit.valid && trace.commit.slot[NUM_SLOTS-1].valid
        && trace.commit.bundle_pc == VECTOR_BASE + DIV_SOURCE * BUNDLE_BYTES + 32'h20) begin
      div_returned = 1'b1;
    end
    if (rst_n && trace.irq_taken && trace.irq_source == DIV_SOURCE) begin
      div_entries++;
      check(div_pass_seen, $sformatf("entry %0d without a pass of the divide bundle", div_entries));
      check(u_dut.u_core.u_check_commit.u_gate.arch_pc == DIV_LOOP_PC + 32'h20, $sformatf(
            "entry %0d at %h", div_entries, u_dut.u_core.u_check_commit.u_gate.arch_pc));
      div_pass_seen = 1'b0;
    end
  end

  always @(negedge clk) begin
    if (rst_n && trace.irq_taken) begin
      entries++;
      entry_cycle = cycle;
      entry_epc = u_dut.u_core.u_check_commit.u_gate.arch_pc;
      last_source = trace.irq_source;
      returned = 1'b0;
      check(entry_epc[$clog2(BUNDLE_BYTES)-1:0] == '0, $sformatf(
            "entry inside a bundle at %h", entry_epc));
      check(u_dut.u_core.trap.cause == {1'b1, 31'(16 + trace.irq_source)}, $sformatf(
            "entry cause %h", u_dut.u_core.trap.cause));
    end
    if (rst_n && trace.commit.valid) begin
      check(!trace.commit.trap, $sformatf(
            "unexpected exception %0d at %h", trace.commit.cause, trace.commit.bundle_pc));
      if (trace.commit.bundle_pc == VECTOR_BASE + last_source * BUNDLE_BYTES
          && handler_cycle < entry_cycle) begin
        handler_cycle = cycle;
      end
      if (!returned && handler_cycle >= entry_cycle && trace.commit.bundle_pc == entry_epc) begin
        returned = 1'b1;
      end
    end
  end

  int unsigned entry_min = 1000, entry_max = 0, handler_min = 1000, handler_max = 0;
  word_t data;

  initial begin
    fetch_enable = 1'b0;
    cfg_psel = 1'b0;
    cfg_penable = 1'b0;
    cfg_pwrite = 1'b0;
    cfg_paddr = '0;
    cfg_pwdata = '0;
    irq = '0;
    dbg_psel = 1'b0;
    dbg_penable = 1'b0;
    dbg_pwrite = 1'b0;
    dbg_paddr = '0;
    dbg_pwdata = '0;
    tcm_init = 1'b1;
    rst_n = 1'b1;
    dbg_rst_n = 1'b1;
    // Check nothing until the synchronized resets have reached every flop, because the
    // flops power up at random and the resets take three edges to arrive
    $assertoff;
    #1 rst_n = 1'b0;
    dbg_rst_n = 1'b0;
    repeat (6) @(posedge clk);
    $asserton;
    #1 rst_n = 1'b1;
    dbg_rst_n = 1'b1;

    // Zero both TCMs, then place the program
    repeat (4) @(posedge clk);
    wait (!u_dut.u_core.dtcm_init_busy && !u_dut.u_core.u_front.u_fetch.u_itcm.init_busy_o);
    load_program();
    repeat (4) @(posedge clk);

    $display("IRQCORE: configure an edge source and a level source");
    apb_write(12'h800, (32'h1 << SOURCE) | (32'h1 << HIGH_SOURCE));
    apb_write(12'h810, 32'h1 << SOURCE);
    apb_write(12'h820, 32'h3 << (4 * SOURCE));
    apb_write(12'h824, 32'h7 << (4 * (HIGH_SOURCE - 8)));
    apb_read(12'h800, data);
    check(data == ((32'h1 << SOURCE) | (32'h1 << HIGH_SOURCE)), "IRQ_ENABLE0 reads back");
    fetch_enable = 1'b1;
    repeat (200) @(negedge clk);
    check(u_dut.u_core.u_system.u_csr.state_q.meie && u_dut.u_core.u_system.u_csr.state_q.mie,
          "program enabled interrupts");

    $display("IRQCORE: edge pulses at random points of the loop");
    for (int trial = 0; trial < NUM_TRIALS; trial++) begin
      int unsigned raise_cycle;
      int unsigned entries_before;
      entries_before = entries;
      repeat ($urandom_range(1, 13)) @(negedge clk);
      irq[SOURCE] = 1'b1;
      raise_cycle = cycle;
      @(negedge clk);
      irq[SOURCE] = 1'b0;
      for (
          int wait_cycles = 0;
          wait_cycles < 100 && !(entries > entries_before && returned);
          wait_cycles++
      ) begin
        @(negedge clk);
      end
      check(entries == entries_before + 1, $sformatf(
            "trial %0d: %0d entries for one pulse", trial, entries - entries_before));
      check(returned, $sformatf("trial %0d: MRET did not resume at %h", trial, entry_epc));
      check(last_source == SOURCE, "source of the entry");
      entry_min = (entry_cycle - raise_cycle < entry_min) ? entry_cycle - raise_cycle : entry_min;
      entry_max = (entry_cycle - raise_cycle > entry_max) ? entry_cycle - raise_cycle : entry_max;
      handler_min = (handler_cycle - entry_cycle < handler_min) ? handler_cycle - entry_cycle
                                                                : handler_min;
      handler_max = (handler_cycle - entry_cycle > handler_max) ? handler_cycle - entry_cycle
                                                                : handler_max;
    end
    $display("IRQCORE: input to entry %0d to %0d cycles, entry to handler commit %0d to %0d",
             entry_min, entry_max, handler_min, handler_max);
    check(entry_min == EXPECTED_ENTRY, $sformatf(
          "shortest entry latency %0d expected %0d", entry_min, EXPECTED_ENTRY));
    check(
        handler_min == EXPECTED_HANDLER && handler_max == EXPECTED_HANDLER, $sformatf(
        "handler commit latency %0d to %0d expected %0d", handler_min, handler_max, EXPECTED_HANDLER
        ));
    check(u_dut.u_core.u_system.u_csr.state_q.level == 0, "level restored after the handlers");

    $display("IRQCORE: a level source at a higher priority enters until it drops");
    begin
      int unsigned entries_before;
      entries_before   = entries;
      irq[HIGH_SOURCE] = 1'b1;
      repeat (60) @(negedge clk);
      irq[HIGH_SOURCE] = 1'b0;
      repeat (60) @(negedge clk);
      check(entries > entries_before + 1, "a held level source enters again after MRET");
      check(last_source == HIGH_SOURCE, "source of the level entries");
      check(returned, "the level handler returned");
    end

    $display("IRQCORE: an entry that meets a withheld group waits for the replay");
    for (int trial = 0; trial < 20; trial++) begin
      int unsigned entries_before;
      entries_before = entries;
      repeat ($urandom_range(1, 13)) @(negedge clk);
      irq[SOURCE] = 1'b1;
      @(negedge clk);
      irq[SOURCE] = 1'b0;
      for (
          int wait_cycles = 0;
          wait_cycles < 20 && !u_dut.u_core.u_check_commit.u_gate.irq_take;
          wait_cycles++
      ) begin
        @(negedge clk);
      end
      check(u_dut.u_core.u_check_commit.u_gate.irq_take, "no entry to meet with a mismatch");
      // Plant a registered result mismatch of pair 0 for the group in WB
      force u_dut.u_core.u_check_commit.u_checker.mask_q = 'h8;
      force u_dut.u_core.u_check_commit.u_checker.ck_fail_q = 1'b1;
      #1;
      check(!u_dut.u_core.u_check_commit.u_gate.irq_take && trace.withhold,
            "the mismatch did not withhold");
      @(posedge clk);
      release u_dut.u_core.u_check_commit.u_checker.mask_q;
      release u_dut.u_core.u_check_commit.u_checker.ck_fail_q;
      for (
          int wait_cycles = 0;
          wait_cycles < 100 && !(entries > entries_before && returned);
          wait_cycles++
      ) begin
        @(negedge clk);
      end
      check(entries == entries_before + 1, "one entry after the replay");
    end
    $display("IRQCORE: %0d replays committed ahead of an entry", replays_first);
    check(replays_first >= 20, "too few replays ahead of an entry");

    $display("IRQCORE: no entry while interrupts are disabled in mie");
    begin
      int unsigned entries_before;
      force u_dut.u_core.u_system.meie = 1'b0;
      entries_before = entries;
      irq[SOURCE] = 1'b1;
      repeat (40) @(negedge clk);
      irq[SOURCE] = 1'b0;
      check(entries == entries_before, "entry with MEIE clear");
      release u_dut.u_core.u_system.meie;
      repeat (40) @(negedge clk);
      check(entries == entries_before + 1, "the kept edge enters once MEIE is set again");
    end

    $display("IRQCORE: debug halts at random points of the loop, each resumed");
    for (int trial = 0; trial < 30; trial++) begin
      word_t pc;
      repeat ($urandom_range(1, 13)) @(negedge clk);
      dbg_write(DBG_CTRL, 32'h1);
      dbg_wait_halted(1'b1, "halt request");
      dbg_read(DBG_PC, pc);
      check(pc == u_dut.u_core.u_check_commit.u_gate.arch_pc && pc[$clog2(BUNDLE_BYTES)-1:0] == '0,
            $sformatf("halted at %h", pc));
      dbg_write(DBG_CTRL, 32'h2);
      dbg_wait_halted(1'b0, "resume");
    end

    $display("IRQCORE: a halt that meets a withheld group waits for the replay");
    for (int trial = 0; trial < 20; trial++) begin
      repeat ($urandom_range(1, 13)) @(negedge clk);
      dbg_write(DBG_CTRL, 32'h1);
      for (
          int wait_cycles = 0;
          wait_cycles < 20 && !u_dut.u_core.u_check_commit.u_gate.dbg_take;
          wait_cycles++
      ) begin
        @(negedge clk);
      end
      check(u_dut.u_core.u_check_commit.u_gate.dbg_take, "no halt to meet with a mismatch");
      force u_dut.u_core.u_check_commit.u_checker.mask_q = 'h8;
      force u_dut.u_core.u_check_commit.u_checker.ck_fail_q = 1'b1;
      #1;
      check(!u_dut.u_core.u_check_commit.u_gate.dbg_take && trace.withhold,
            "the mismatch did not withhold");
      @(posedge clk);
      release u_dut.u_core.u_check_commit.u_checker.mask_q;
      release u_dut.u_core.u_check_commit.u_checker.ck_fail_q;
      dbg_wait_halted(1'b1, "halt after the replay");
      dbg_write(DBG_CTRL, 32'h2);
      dbg_wait_halted(1'b0, "resume after the replay");
    end

    $display("IRQCORE: single steps through split and single-group bundles");
    dbg_write(DBG_CTRL, 32'h1);
    dbg_wait_halted(1'b1, "halt before the steps");
    for (int step = 0; step < 12; step++) begin
      int unsigned ends_before;
      word_t status;
      ends_before = bundle_ends;
      dbg_write(DBG_CTRL, 32'h6);
      dbg_wait_halted(1'b1, "step");
      dbg_read(DBG_STATUS, status);
      check(status[7:4] == 4'd2, $sformatf("step halt cause %0d", status[7:4]));
      check(bundle_ends == ends_before + 1, $sformatf(
            "step %0d ran %0d bundles", step, bundle_ends - ends_before));
    end

    $display("IRQCORE: register commands while halted");
    begin
      word_t status;
      word_t value;
      dbg_write(DBG_DATA0, 32'h1357_9bdf);
      dbg_write(DBG_CMD, 32'h0001_0000 | 32'(CSR_MSCRATCH) | (32'd2 << 12));
      dbg_read(DBG_STATUS, status);
      check(!status[1] && !status[2], $sformatf("CSR write status %h", status));
      check(u_dut.u_core.u_system.u_csr.state_q.mscratch == 32'h1357_9bdf, "mscratch written");
      dbg_write(DBG_DATA0, 32'h0);
      dbg_write(DBG_CMD, 32'(CSR_MSCRATCH) | (32'd2 << 12));
      dbg_read(DBG_DATA0, value);
      check(value == 32'h1357_9bdf, $sformatf("mscratch read %h", value));
      dbg_write(DBG_DATA0, 32'h0bad_cafe);
      dbg_write(DBG_CMD, 32'h0001_0007);
      dbg_write(DBG_DATA0, 32'h0);
      dbg_write(DBG_CMD, 32'h0000_0007);
      dbg_read(DBG_DATA0, value);
      check(value == 32'h0bad_cafe, $sformatf("x7 read %h", value));
      dbg_write(DBG_CMD, 32'h0000_2fff);
      dbg_read(DBG_STATUS, status);
      check(status[2], "a CSR that does not exist must set the error bit");
    end

    $display("IRQCORE: a debug reset alone while halted and while running");
    begin
      int unsigned ends_before;
      ends_before = bundle_ends;
      @(negedge clk);
      dbg_rst_n = 1'b0;
      repeat (6) @(negedge clk);
      dbg_rst_n = 1'b1;
      repeat (40) @(negedge clk);
      check(!trace.halted && bundle_ends > ends_before,
            "the core did not resume after a debug reset");
      ends_before = bundle_ends;
      dbg_rst_n   = 1'b0;
      repeat (20) @(negedge clk);
      check(bundle_ends > ends_before + 4, "the core stalled during a debug reset");
      dbg_rst_n = 1'b1;
      repeat (4) @(negedge clk);
      dbg_write(DBG_CTRL, 32'h1);
      dbg_wait_halted(1'b1, "halt in the first transfers after the debug reset");
      dbg_write(DBG_CTRL, 32'h2);
      dbg_wait_halted(1'b0, "resume after the debug reset");
    end
    $display("IRQCORE: %0d debug halts", halts);

    $display("IRQCORE: an upset in fetch's loop count withholds and the loop keeps its passes");
    loop_upsets_seen = 0;
    for (int trial = 0; trial < 8; trial++) begin
      word_t value;
      int unsigned withholds_before;
      int unsigned bit_pick;
      word_t flipped;
      dbg_write(DBG_CTRL, 32'h1);
      dbg_wait_halted(1'b1, "halt before the loop");
      dbg_write(DBG_PC, LOOP_SETUP_PC);
      dbg_write(DBG_CTRL, 32'h2);
      repeat (20 + 9 * trial) @(negedge clk);
      withholds_before = withholds;
      bit_pick = (trial % 2 == 0) ? trial / 2 : 31 - trial;
      flipped = u_dut.u_core.u_front.u_fetch.u_hwloop.count_q[0] ^ (word_t'(1) << bit_pick);
      force u_dut.u_core.u_front.u_fetch.u_hwloop.count_q[0] = flipped;
      @(posedge clk);
      release u_dut.u_core.u_front.u_fetch.u_hwloop.count_q[0];
      repeat (400) @(negedge clk);
      check(
          (u_dut.u_core.u_check_commit.u_gate.arch_pc & ~word_t'(BUNDLE_BYTES - 1)) == LOOP_SETUP_PC + 32'h80,
          $sformatf(
          "trial %0d: loop not left, at %h", trial, u_dut.u_core.u_check_commit.u_gate.arch_pc));
      if (withholds > withholds_before) begin
        loop_upsets_seen++;
      end
      dbg_write(DBG_CTRL, 32'h1);
      dbg_wait_halted(1'b1, "halt after the loop");
      dbg_write(DBG_CMD, 32'd15);
      dbg_read(DBG_DATA0, value);
      check(value == LOOP_PASSES, $sformatf(
            "trial %0d: %0d passes after an upset in bit %0d", trial, value, bit_pick));
      dbg_write(DBG_CTRL, 32'h2);
      dbg_wait_halted(1'b0, "resume after the loop");
    end
    $display("IRQCORE: %0d of 8 loop-count upsets withheld a group", loop_upsets_seen);
    check(loop_upsets_seen >= 4, "too few loop-count upsets reached the commit gate");

    $display("IRQCORE: a divide loop passes under an interrupt whose handler divides");
    apb_write(12'h800, (32'h1 << SOURCE) | (32'h1 << HIGH_SOURCE) | (32'h1 << DIV_SOURCE));
    apb_write(12'h810, (32'h1 << SOURCE) | (32'h1 << DIV_SOURCE));
    apb_write(12'h820, (32'h3 << (4 * SOURCE)) | (32'h2 << (4 * DIV_SOURCE)));
    begin
      word_t passes;
      dbg_write(DBG_CTRL, 32'h1);
      dbg_wait_halted(1'b1, "halt before the divide loop");
      dbg_write(DBG_DATA0, 32'd0);
      dbg_write(DBG_CMD, 32'h0001_0000 | 32'd23);
      dbg_write(DBG_DATA0, 32'd100);
      dbg_write(DBG_CMD, 32'h0001_0000 | 32'd25);
      dbg_write(DBG_DATA0, 32'd7);
      dbg_write(DBG_CMD, 32'h0001_0000 | 32'd26);
      dbg_write(DBG_DATA0, 32'd9000);
      dbg_write(DBG_CMD, 32'h0001_0000 | 32'd28);
      dbg_write(DBG_PC, DIV_LOOP_PC);
      dbg_write(DBG_CTRL, 32'h2);
      dbg_wait_halted(1'b0, "resume into the divide loop");
      div_entries = 0;

      // Raise the source a fixed time after each return of its handler, while the loop's divide
      // runs again
      for (int trial = 0; trial < 20; trial++) begin
        int unsigned entries_before;
        entries_before = entries;
        div_returned = 1'b0;
        repeat (12 + 8 * (trial % 3)) @(negedge clk);
        irq[DIV_SOURCE] = 1'b1;
        @(negedge clk);
        irq[DIV_SOURCE] = 1'b0;
        for (
            int wait_cycles = 0;
            wait_cycles < 200 && !(entries > entries_before && div_returned);
            wait_cycles++
        ) begin
          @(negedge clk);
        end
        check(entries == entries_before + 1 && div_returned, $sformatf(
              "divide trial %0d: %0d entries", trial, entries - entries_before));
      end
      dbg_write(DBG_CTRL, 32'h1);
      dbg_wait_halted(1'b1, "halt after the divide loop");
      dbg_write(DBG_CMD, 32'd23);
      dbg_read(DBG_DATA0, passes);
      $display("IRQCORE: %0d passes of the divide loop under %0d entries", passes, div_entries);
      check(div_entries == 20, "every pulse entered the divide loop's handler");
      check(passes >= div_entries, $sformatf("%0d passes under %0d entries", passes, div_entries));
      dbg_write(DBG_CTRL, 32'h2);
      dbg_wait_halted(1'b0, "resume in the divide loop");
    end

    $display("IRQCORE: a halt takes the place of a divide bundle");
    for (int trial = 0; trial < 4; trial++) begin
      word_t pc;
      word_t passes_before;
      word_t passes;
      int unsigned entries_before;
      dbg_write(DBG_CTRL, 32'h1);
      dbg_wait_halted(1'b1, "halt before the divide bundle");
      dbg_write(DBG_CMD, 32'd23);
      dbg_read(DBG_DATA0, passes_before);
      dbg_write(DBG_PC, DIV_LOOP_PC);
      dbg_write(DBG_CTRL, 32'h2);
      dbg_wait_halted(1'b0, "resume at the divide bundle");

      // Keep an interrupt waiting in every second trial, which the halt takes priority over. The
      // step lets the divide bundle go ahead of it, and the entry follows the resume.
      entries_before = entries;
      irq[DIV_SOURCE] = trial[0];
      @(negedge clk);
      irq[DIV_SOURCE] = 1'b0;
      dbg_write(DBG_CTRL, 32'h1);
      dbg_wait_halted(1'b1, "halt at the divide bundle");
      dbg_read(DBG_PC, pc);
      dbg_write(DBG_CMD, 32'd23);
      dbg_read(DBG_DATA0, passes);
      check(pc == DIV_LOOP_PC && passes == passes_before, $sformatf(
            "halt trial %0d at %h after %0d passes", trial, pc, passes - passes_before));
      dbg_write(DBG_CTRL, 32'h6);
      dbg_wait_halted(1'b1, "step over the divide bundle");
      dbg_read(DBG_PC, pc);
      check(pc == DIV_LOOP_PC + 32'h20, $sformatf("step from the divide bundle halted at %h", pc));
      dbg_write(DBG_CTRL, 32'h2);
      dbg_wait_halted(1'b0, "resume after the step");
      for (
          int wait_cycles = 0;
          wait_cycles < 200 && trial[0] && !(entries > entries_before && returned);
          wait_cycles++
      ) begin
        @(negedge clk);
      end
      check(entries == entries_before + int'(trial[0]), $sformatf(
            "halt trial %0d: %0d entries", trial, entries - entries_before));
    end

    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "core interrupt test failed");
    end
    $display("TEST PASSED");
    $finish;
  end

  // Stop a run that hangs
  initial begin
    #2ms;
    $display("TEST FAILED: timeout");
    $fatal(1, "core interrupt test timed out");
  end

endmodule
