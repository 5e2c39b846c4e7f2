// Debug run control unit testbench

module tb_debug;
  import cor_pkg::*;
  import cor_sys_pkg::*;

  localparam int unsigned NUM_SLOTS = 4;
  localparam int unsigned BUNDLE_BYTES = 4 * NUM_SLOTS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  int unsigned errors = 0;

  logic block = 1'b1;
  logic core_block = 1'b0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  word_t pwdata = '0;
  logic [3:0] pstrb = 4'hf;
  word_t prdata;
  logic pready;
  logic pslverr;
  word_t arch_pc = 32'h0000_2000;
  logic halt_take = 1'b0;
  logic ebreak_take = 1'b0;
  logic bundle_done = 1'b0;
  logic commit = 1'b0;
  logic halt_req;
  logic halted;
  logic ebreak_en;
  logic pc_we;
  word_t pc_wdata;
  logic cmd_valid;
  dbg_cmd_t cmd;
  logic cmd_done = 1'b0;
  logic cmd_error = 1'b0;
  dword_t cmd_rdata = '0;

  cor_debug #(
      .NUM_SLOTS(NUM_SLOTS),
      .NUM_REGS (32)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .block_i      (block),
      .core_block_i (core_block),
      .psel_i       (psel),
      .penable_i    (penable),
      .pwrite_i     (pwrite),
      .paddr_i      (paddr),
      .pwdata_i     (pwdata),
      .pstrb_i      (pstrb),
      .prdata_o     (prdata),
      .pready_o     (pready),
      .pslverr_o    (pslverr),
      .arch_pc_i    (arch_pc),
      .halt_take_i  (halt_take),
      .ebreak_take_i(ebreak_take),
      .bundle_done_i(bundle_done),
      .commit_i     (commit),
      .halt_req_o   (halt_req),
      .halted_o     (halted),
      .ebreak_en_o  (ebreak_en),
      .pc_we_o      (pc_we),
      .pc_wdata_o   (pc_wdata),
      .cmd_valid_o  (cmd_valid),
      .cmd_o        (cmd),
      .cmd_done_i   (cmd_done),
      .cmd_error_i  (cmd_error),
      .cmd_rdata_i  (cmd_rdata)
  );

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $display("ERROR at %0t: %s", $time, what);
    end
  endtask

  // Run one APB transfer with zero wait states, watching the PC write strobe
  bit pc_write_seen;

  task automatic apb(input bit write, input logic [11:0] addr, input word_t data,
                     output word_t read_data, output bit error);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    #1;
    check(pready, "PREADY low in the access phase");
    read_data = prdata;
    error = pslverr;
    pc_write_seen = pc_we;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic status(output word_t value);
    bit error;
    apb(1'b0, DBG_STATUS, '0, value, error);
    check(!error, "status read answered an error");
  endtask

  task automatic write_reg(input logic [11:0] addr, input word_t data);
    word_t unused;
    bit error;
    apb(1'b1, addr, data, unused, error);
    check(!error, $sformatf("write to %h answered an error", addr));
  endtask

  // Take a halt at the next boundary, as the commit gate does
  task automatic take_halt();
    @(negedge clk);
    check(halt_req, "no halt request to take");
    halt_take = 1'b1;
    @(negedge clk);
    halt_take = 1'b0;
    check(halted, "not halted after the take");
  endtask

  task automatic expect_cause(input halt_cause_e cause, input string what);
    word_t value;
    status(value);
    check(value[0] && value[7:4] == cause, $sformatf(
          "%s: status %h, cause %0d expected", what, value, cause));
  endtask

  // Answer a register command like the core, a cycle after it is seen
  task automatic serve_command(input bit fail, input dword_t data, output dbg_cmd_t seen);
    int waited = 0;
    while (!cmd_valid && waited < 10) begin
      @(negedge clk);
      waited++;
    end
    check(cmd_valid, "no command reached the core");
    seen = cmd;
    @(negedge clk);
    cmd_done  = 1'b1;
    cmd_error = fail;
    cmd_rdata = data;
    @(negedge clk);
    cmd_done  = 1'b0;
    cmd_error = 1'b0;
    @(negedge clk);
    check(!cmd_valid, "command still offered after its answer");
  endtask

  word_t value;
  bit error;
  dbg_cmd_t seen;

  initial begin
    repeat (3) @(posedge clk);

    $display("debug: transfers in reset answer an error");
    apb(1'b1, DBG_CTRL, 32'h1, value, error);
    check(error, "write during the debug reset must fail");
    rst_n = 1'b1;
    @(negedge clk);
    block = 1'b0;
    status(value);
    check(value == '0, "status after reset");
    apb(1'b0, 12'h030, '0, value, error);
    check(error, "unknown offset must fail");

    $display("debug: halt request and resume");
    check(!halt_req, "halt requested out of reset");
    write_reg(DBG_CTRL, 32'h1);
    check(halt_req, "halt request not raised");
    take_halt();
    expect_cause(HALT_REQUEST, "halt request");
    check(!halt_req, "request held while halted");
    apb(1'b1, DBG_PC, 32'h0000_2047, value, error);
    check(pc_write_seen && pc_wdata == 32'h0000_2044, "PC write while halted");
    write_reg(DBG_CTRL, 32'h2);
    check(!halted, "resume did not clear halted");
    apb(1'b1, DBG_PC, 32'h0000_3000, value, error);
    check(!pc_write_seen, "PC write while running must be ignored");

    $display("debug: register commands and their errors");
    write_reg(DBG_CMD, 32'h0000_0008);
    status(value);
    check(value[2] && !value[1], "command while running must set the error bit");
    write_reg(DBG_CTRL, 32'h1);
    take_halt();
    write_reg(DBG_DATA0, 32'h1111_2222);
    write_reg(DBG_DATA1, 32'h3333_4444);
    fork
      write_reg(DBG_CMD, 32'h0001_1002);
      serve_command(1'b0, '0, seen);
    join
    check(
        seen.space == SPACE_ACC && seen.index == 2 && seen.write
          && seen.data == 64'h3333_4444_1111_2222,
        "accumulator write command");
    status(value);
    check(!value[2] && !value[1], "write command finished clean");
    fork
      write_reg(DBG_CMD, 32'h0000_0005);
      serve_command(1'b0, 64'h0000_0000_cafe_f00d, seen);
    join
    apb(1'b0, DBG_DATA0, '0, value, error);
    check(value == 32'hcafe_f00d, "GPR read result");
    fork
      write_reg(DBG_CMD, 32'h0000_2fff);
      serve_command(1'b1, '0, seen);
    join
    status(value);
    check(value[2], "CSR refused by the core sets the error bit");
    write_reg(DBG_CMD, 32'h0000_0020);
    status(value);
    check(value[2] && !value[1], "GPR beyond the build must fail");
    write_reg(DBG_CMD, 32'h0000_1004);
    status(value);
    check(value[2] && !value[1], "accumulator 4 must fail");
    write_reg(DBG_CMD, 32'h0000_3000);
    status(value);
    check(value[2] && !value[1], "space 3 must fail");

    $display("debug: single step");
    write_reg(DBG_CTRL, 32'h6);
    check(!halted && !halt_req, "step must run before halting");
    @(negedge clk);
    bundle_done = 1'b1;
    commit = 1'b1;
    @(negedge clk);
    bundle_done = 1'b0;
    commit = 1'b0;
    take_halt();
    expect_cause(HALT_STEP, "step");

    $display("debug: breakpoints");
    arch_pc = 32'h0000_2040;
    // Write all four breakpoint registers disabled and read each back
    for (int bp = 0; bp < 4; bp++) begin
      write_reg(DBG_BP0 + 12'(4 * bp), 32'h0000_3000 + 32'(64 * bp));
    end
    for (int bp = 0; bp < 4; bp++) begin
      apb(1'b0, DBG_BP0 + 12'(4 * bp), '0, value, error);
      check(value == 32'h0000_3000 + 32'(64 * bp), "breakpoint register read back");
      write_reg(DBG_BP0 + 12'(4 * bp), '0);
    end
    write_reg(DBG_BP0 + 12'd8, 32'h0000_2041);
    apb(1'b0, DBG_BP0 + 12'd8, '0, value, error);
    check(value == 32'h0000_2041, "breakpoint read back");
    write_reg(DBG_CTRL, 32'h2);
    check(!halt_req, "the resumed bundle halted at its own breakpoint");
    @(negedge clk);
    commit  = 1'b1;
    arch_pc = 32'h0000_2050;
    @(negedge clk);
    commit = 1'b0;
    check(!halt_req, "breakpoint matched another bundle");
    arch_pc = 32'h0000_2044;
    #1;
    check(!halt_req, "breakpoint matched inside a bundle");
    arch_pc = 32'h0000_2040;
    #1;
    check(halt_req, "breakpoint missed");
    take_halt();
    expect_cause(HALT_BREAK, "breakpoint");
    write_reg(DBG_BP0 + 12'd8, '0);

    $display("debug: EBREAK entry and halt-on-reset");
    write_reg(DBG_CTRL, 32'h12);
    check(ebreak_en, "EBREAK entry not enabled");
    @(negedge clk);
    ebreak_take = 1'b1;
    @(negedge clk);
    ebreak_take = 1'b0;
    expect_cause(HALT_EBREAK, "EBREAK");
    write_reg(DBG_CTRL, 32'h08);
    @(negedge clk);
    core_block = 1'b1;
    repeat (3) @(negedge clk);
    check(!halted, "core reset must end the halt");
    core_block = 1'b0;
    #1;
    check(halt_req, "halt-on-reset not requested");
    take_halt();
    expect_cause(HALT_RESET, "halt-on-reset");

    $display("debug: a flip in one copy is voted out");
    force u_dut.u_state.copy_q[1][$bits(dbg_state_t)-1] = 1'b0;
    #1;
    check(halted, "one copy changed the vote");
    @(posedge clk);
    release u_dut.u_state.copy_q[1][$bits(dbg_state_t)-1];
    repeat (2) @(negedge clk);
    check(halted && u_dut.u_state.copy_q[1] == u_dut.u_state.copy_q[0], "copy not rewritten");

    $display("debug: a debug reset alone releases the core");
    block = 1'b1;
    #1;
    check(!halted, "halted still driven while the debug domain enters reset");
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    block = 1'b0;
    status(value);
    check(value == '0, "status after the debug reset");

    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "debug unit test failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
