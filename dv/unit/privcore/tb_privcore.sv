// User mode and memory protection through the whole core

module tb_privcore;
  import cor_pkg::*;
  import cor_sys_pkg::*;

  localparam int unsigned NUM_SLOTS = cor_cfg_pkg::NUM_SLOTS;
  localparam int unsigned BUNDLE_BYTES = 4 * NUM_SLOTS;
  localparam int unsigned MACRO_WORDS = 2048;
  localparam int unsigned FILL_BUNDLES = 128;
  localparam word_t VECTOR_BASE = 32'h400;
  localparam word_t USER_PC = 32'h200;
  localparam word_t FAR_PC = 32'h1000;
  localparam word_t DTCM_BASE_ADDR = 32'h0010_0000;
  localparam int unsigned NUM_TRAPS = 6;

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

  // Only the configuration port, the interrupts and the trace are used here
  /* verilator lint_off PINCONNECTEMPTY */
  cor_top u_dut (
      .clk_i            (clk),
      .bus_rst_ni       (rst_n),
      .rst_ni           (rst_n),
      .dbg_rst_ni       (rst_n),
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
      .dbg_psel_i       (1'b0),
      .dbg_penable_i    (1'b0),
      .dbg_pwrite_i     (1'b0),
      .dbg_paddr_i      ('0),
      .dbg_pwdata_i     ('0),
      .dbg_pstrb_i      ('0),
      .dbg_prdata_o     (),
      .dbg_pready_o     (),
      .dbg_pslverr_o    (),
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

  function automatic word_t csr_op(input int rd, input int funct3, input int rs1,
                                   input logic [11:0] csr);
    return {csr, 5'(rs1), 3'(funct3), 5'(rd), OPC_SYSTEM};
  endfunction

  function automatic word_t jal(input int rd, input int offset);
    logic [20:0] imm;
    imm = 21'(offset);
    return {imm[20], imm[10:1], imm[11], imm[19:12], 5'(rd), OPC_JAL};
  endfunction

  function automatic word_t lui(input int rd, input logic [19:0] upper);
    return {upper, 5'(rd), OPC_LUI};
  endfunction

  function automatic word_t lw(input int rd, input int rs1, input int offset);
    return op_i(rd, rs1, 2, offset, OPC_LOAD);
  endfunction

  function automatic word_t sw(input int rs2, input int rs1, input int offset);
    logic [11:0] imm;
    imm = 12'(offset);
    return {imm[11:5], 5'(rs2), 5'(rs1), 3'd2, imm[4:0], OPC_STORE};
  endfunction

  localparam word_t MRET = 32'h3020_0073;
  localparam word_t ECALL = 32'h0000_0073;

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

  // Constants loaded by a bundle of LUIs and a bundle of ADDIs
  typedef struct {
    int    rd;
    word_t value;
  } constant_t;

  constant_t constants[8];

  task automatic load_constants(input word_t bundle_pc);
    for (int k = 0; k < 8; k++) begin
      word_t value;
      logic [11:0] low;
      logic [19:0] high;
      value = constants[k].value;
      low   = value[11:0];
      high  = value[31:12] + 20'(value[11]);
      put(at(bundle_pc, k), lui(constants[k].rd, high));
      put(at(bundle_pc + BUNDLE_BYTES, k), addi(constants[k].rd, constants[k].rd, int'($signed(low))
          ));
    end
  endtask

  // Region 0 is user code, region 1 user data, region 2 user read-only data
  task automatic load_program();
    for (int b = 0; b < FILL_BUNDLES; b++) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        put(at(word_t'(b * BUNDLE_BYTES), s), NOP_WORD);
      end
    end

    constants[0] = '{5, VECTOR_BASE};
    constants[1] = '{6, 32'h0000_0ffc};
    constants[2] = '{7, DTCM_BASE_ADDR};
    constants[3] = '{8, DTCM_BASE_ADDR + 32'h0fc};
    constants[4] = '{9, DTCM_BASE_ADDR + 32'h100};
    constants[5] = '{10, DTCM_BASE_ADDR + 32'h1fc};
    constants[6] = '{11, 32'h0009_0b0d};
    constants[7] = '{12, USER_PC};
    load_constants(32'h000);
    put(at(32'h040, 0), addi(13, 0, 3));
    put(at(32'h060, 0), slli(13, 13, 11));

    // Write the trap base and the regions, then drop to user mode
    put(at(32'h040, NUM_SLOTS - 1), csr_op(0, 1, 5, CSR_MTVEC));
    put(at(32'h060, NUM_SLOTS - 1), csr_op(0, 1, 6, CSR_MPULIMIT0));
    put(at(32'h080, NUM_SLOTS - 1), csr_op(0, 1, 7, CSR_MPUBASE0 + 1));
    put(at(32'h0a0, NUM_SLOTS - 1), csr_op(0, 1, 8, CSR_MPULIMIT0 + 1));
    put(at(32'h0c0, NUM_SLOTS - 1), csr_op(0, 1, 9, CSR_MPUBASE0 + 2));
    put(at(32'h0e0, NUM_SLOTS - 1), csr_op(0, 1, 10, CSR_MPULIMIT0 + 2));
    put(at(32'h100, NUM_SLOTS - 1), csr_op(0, 1, 11, CSR_MPUCFG0));
    put(at(32'h120, NUM_SLOTS - 1), csr_op(0, 1, 12, CSR_MEPC));
    put(at(32'h140, NUM_SLOTS - 1), csr_op(0, 3, 13, CSR_MSTATUS));
    put(at(32'h160, NUM_SLOTS - 1), MRET);

    // User code: one access or operation per bundle
    put(at(USER_PC, 0), lw(20, 7, 0));
    put(at(USER_PC + 32'h020, 0), sw(0, 7, 32'h100));
    put(at(USER_PC + 32'h040, 0), lw(22, 7, 32'h100));
    put(at(USER_PC + 32'h060, 0), lw(23, 7, 32'h200));
    put(at(USER_PC + 32'h080, NUM_SLOTS - 1), csr_op(24, 2, 0, CSR_MSCRATCH));
    put(at(USER_PC + 32'h0a0, NUM_SLOTS - 1), MRET);
    put(at(USER_PC + 32'h0c0, NUM_SLOTS - 1), ECALL);
    put(at(USER_PC + 32'h0e0, NUM_SLOTS - 1), jal(
        0, int'(FAR_PC) - int'(at(USER_PC + 32'h0e0, NUM_SLOTS - 1))));

    // Trap handler: step over the trapping slot and return
    put(at(VECTOR_BASE, NUM_SLOTS - 1), csr_op(21, 2, 0, CSR_MEPC));
    put(at(VECTOR_BASE + 32'h020, 0), addi(21, 21, 4));
    put(at(VECTOR_BASE + 32'h040, NUM_SLOTS - 1), csr_op(0, 1, 21, CSR_MEPC));
    put(at(VECTOR_BASE + 32'h060, NUM_SLOTS - 1), MRET);
  endtask

  // Expected traps of the user code, in order
  typedef struct {
    word_t cause;
    word_t epc;
    word_t tval;
  } trap_t;

  trap_t expected[NUM_TRAPS];
  int unsigned traps = 0;
  int unsigned user_commits = 0;
  int unsigned loads_done = 0;

  always @(negedge clk) begin
    if (rst_n && trace.commit.valid) begin
      if (trace.commit.bundle_pc >= USER_PC && trace.commit.bundle_pc < VECTOR_BASE) begin
        user_commits++;
        check(trace.priv == PRIV_U, $sformatf(
              "user code at %h runs in machine mode", trace.commit.bundle_pc));
      end
      if (trace.commit.bundle_pc >= VECTOR_BASE && trace.commit.bundle_pc < VECTOR_BASE + 32'h80)
      begin
        check(trace.priv == PRIV_M, "the trap handler runs in user mode");
      end
      if (trace.commit.slot[0].valid && trace.commit.slot[0].ld_en) begin
        loads_done++;
      end
      if (trace.commit.trap) begin
        if (traps < NUM_TRAPS) begin
          check(
              trace.commit.cause == expected[traps].cause
                && trace.commit.epc == expected[traps].epc
                && trace.commit.tval == expected[traps].tval,
              $sformatf(
              "trap %0d: cause %0d epc %h tval %h, expected %0d %h %h",
              traps,
              trace.commit.cause,
              trace.commit.epc,
              trace.commit.tval,
              expected[traps].cause,
              expected[traps].epc,
              expected[traps].tval
              ));
        end
        traps++;
      end
    end
  end

  initial begin
    expected[0] = '{32'd7, USER_PC + 32'h020, DTCM_BASE_ADDR + 32'h100};
    expected[1] = '{32'd5, USER_PC + 32'h060, DTCM_BASE_ADDR + 32'h200};
    expected[2] = '{32'd2, USER_PC + 32'h09c, csr_op(24, 2, 0, CSR_MSCRATCH)};
    expected[3] = '{32'd2, USER_PC + 32'h0bc, MRET};
    expected[4] = '{32'd8, USER_PC + 32'h0dc, 32'h0};
    expected[5] = '{32'd1, FAR_PC, FAR_PC};
    fetch_enable = 1'b0;
    cfg_psel = 1'b0;
    cfg_penable = 1'b0;
    cfg_pwrite = 1'b0;
    cfg_paddr = '0;
    cfg_pwdata = '0;
    irq = '0;
    tcm_init = 1'b1;
    rst_n = 1'b1;
    // Check nothing until the synchronized resets have reached every flop, because the
    // flops power up at random and the resets take three edges to arrive
    $assertoff;
    #1 rst_n = 1'b0;
    repeat (6) @(posedge clk);
    $asserton;
    #1 rst_n = 1'b1;

    // Zero both TCMs, then place the program
    repeat (4) @(posedge clk);
    wait (!u_dut.u_core.dtcm_init_busy && !u_dut.u_core.u_front.u_fetch.u_itcm.init_busy_o);
    load_program();
    repeat (4) @(posedge clk);

    $display("PRIVCORE: set the regions and run user code");
    fetch_enable = 1'b1;
    for (int wait_cycles = 0; wait_cycles < 3000 && traps < NUM_TRAPS; wait_cycles++) begin
      @(negedge clk);
    end
    $display("PRIVCORE: %0d traps, %0d user commits, %0d loads", traps, user_commits, loads_done);
    check(traps >= NUM_TRAPS, $sformatf("%0d traps seen, expected %0d", traps, NUM_TRAPS));
    check(loads_done == 2, $sformatf("%0d user loads committed, expected 2", loads_done));
    check(u_dut.u_core.u_system.u_mpu.region_q[1].perm == 5'b01011, "region 1 fields");

    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "core privilege test failed");
    end
    $display("TEST PASSED");
    $finish;
  end

  // Stop a run that hangs
  initial begin
    #2ms;
    $display("TEST FAILED: timeout");
    $fatal(1, "core privilege test timed out");
  end

endmodule
