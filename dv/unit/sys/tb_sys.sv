// Machine CSR and configuration slave unit testbench

module tb_sys;
  import cor_pkg::*;
  import cor_sys_pkg::*;

  localparam int unsigned NUM_SLOTS = 4;
  localparam int unsigned BUNDLE_BYTES = 4 * NUM_SLOTS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic bus_rst_n = 1'b0;
  always #5 clk = !clk;

  int unsigned errors = 0;

  // CSR ports
  logic [CSR_W-1:0] raddr;
  logic rd, will_write;
  logic debug = 1'b0;
  word_t rdata;
  logic illegal;
  logic we;
  logic [CSR_W-1:0] waddr;
  word_t wdata;
  logic trap;
  logic [XLEN-1:0] cause;
  word_t epc, tval;
  logic mret;
  logic [3:0] instret_inc;
  logic bundle_done = 1'b1;
  word_t mtvec, mepc;
  logic mie;
  priv_e priv;
  logic tmr_err;
  logic irq_take;
  prio_t irq_prio;
  logic meip;
  logic meie;
  prio_t level;
  logic loop_setup = 1'b0;
  logic [CSR_W-1:0] loop_field = '0;
  word_t loop_count = '0;
  word_t loop_pc = '0;
  logic [NUM_LOOPS-1:0] loop_counted = '0;
  loop_regs_t loop_regs;
  loop_regs_t loop_fetch;
  priv_e priv_fetch;
  csr_event_t event_q;

  // APB ports
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite;
  logic [11:0] paddr;
  word_t pwdata, prdata;
  logic [3:0] pstrb;
  logic pready, pslverr;
  mode_e default_mode;

  // Register targets and the window read port
  reg_req_t [NUM_REG_TARGETS-1:0] reg_req;
  reg_rsp_t [NUM_REG_TARGETS-1:0] reg_rsp;
  logic core_rd = 1'b0;
  logic [REG_ADDR_W-1:0] core_rd_addr = '0;
  logic core_rd_gnt, core_rd_err;
  word_t core_rd_data;

  cor_csr #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_csr (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .raddr_i           (raddr),
      .rd_i              (rd),
      .will_write_i      (will_write),
      .debug_i           (debug),
      .rdata_o           (rdata),
      .illegal_o         (illegal),
      .mpu_hit_i         (1'b0),
      .mpu_rdata_i       ('0),
      .event_i           (event_q),
      .loop_setup_i      (loop_setup),
      .loop_setup_field_i(loop_field),
      .loop_setup_count_i(loop_count),
      .loop_setup_pc_i   (loop_pc),
      .loop_counted_i    (loop_counted),
      .loop_o            (loop_regs),
      .loop_fetch_o      (loop_fetch),
      .meip_i            (meip),
      .meie_o            (meie),
      .level_o           (level),
      .mtvec_o           (mtvec),
      .mepc_o            (mepc),
      .mie_o             (mie),
      .priv_o            (priv),
      .priv_fetch_o      (priv_fetch),
      .tmr_err_o         (tmr_err)
  );

  cor_cfg #(
      .NUM_SLOTS (NUM_SLOTS),
      .SCHEME    (SCHEME_DEDICATED),
      .NUM_REGS  (32),
      .ITCM_BYTES(32 * 1024),
      .DTCM_BYTES(64 * 1024)
  ) u_cfg (
      .clk_i          (clk),
      .bus_rst_ni     (bus_rst_n),
      .raw_bus_rst_ni (bus_rst_n),
      .rst_ni         (rst_n),
      .bus_block_i    (1'b0),
      .core_block_i   (1'b0),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .default_mode_o (default_mode),
      .reg_req_o      (reg_req),
      .reg_rsp_i      (reg_rsp),
      .core_rd_i      (core_rd),
      .core_rd_write_i(1'b0),
      .core_rd_addr_i (core_rd_addr),
      .core_rd_gnt_o  (core_rd_gnt),
      .core_rd_data_o (core_rd_data),
      .core_rd_err_o  (core_rd_err),
      .core_wr_i      ('0),
      .core_wr_addr_i ('0),
      .core_wr_data_i ('0),
      .core_wr_busy_o (),
      .copy_err_o     ()
  );

  // Configuration slave behind reset synchronizers, wired as in the top level
  logic bus_pin = 1'b0;
  logic core_pin = 1'b0;
  logic pin_bus_rst_n, pin_bus_block;
  logic pin_core_rst_n, pin_core_block;
  word_t pin_prdata;
  logic pin_pready, pin_pslverr;
  mode_e pin_mode;
  reg_req_t [NUM_REG_TARGETS-1:0] pin_reg_req;
  reg_rsp_t [NUM_REG_TARGETS-1:0] pin_reg_rsp;

  cor_rst_sync u_bus_sync (
      .clk_i  (clk),
      .rst_ni (bus_pin),
      .rst_no (pin_bus_rst_n),
      .block_o(pin_bus_block)
  );

  cor_rst_sync u_core_sync (
      .clk_i  (clk),
      .rst_ni (core_pin),
      .rst_no (pin_core_rst_n),
      .block_o(pin_core_block)
  );

  cor_cfg #(
      .NUM_SLOTS (NUM_SLOTS),
      .SCHEME    (SCHEME_DEDICATED),
      .NUM_REGS  (32),
      .ITCM_BYTES(32 * 1024),
      .DTCM_BYTES(64 * 1024)
  ) u_cfg_pin (
      .clk_i          (clk),
      .bus_rst_ni     (pin_bus_rst_n),
      .raw_bus_rst_ni (bus_pin),
      .rst_ni         (pin_core_rst_n),
      .bus_block_i    (pin_bus_block),
      .core_block_i   (pin_core_block),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .prdata_o       (pin_prdata),
      .pready_o       (pin_pready),
      .pslverr_o      (pin_pslverr),
      .default_mode_o (pin_mode),
      .reg_req_o      (pin_reg_req),
      .reg_rsp_i      (pin_reg_rsp),
      .core_rd_i      (1'b0),
      .core_rd_write_i(1'b0),
      .core_rd_addr_i ('0),
      .core_rd_gnt_o  (),
      .core_rd_data_o (),
      .core_rd_err_o  (),
      .core_wr_i      ('0),
      .core_wr_addr_i ('0),
      .core_wr_data_i ('0),
      .core_wr_busy_o (),
      .copy_err_o     ()
  );

  // Register the commit events as the system block does, with the loop targets decoded
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
    end else begin
      event_q <= '0;
      event_q.we <= we;
      event_q.addr <= waddr;
      event_q.data <= wdata;
      event_q.trap <= trap;
      event_q.cause_irq <= cause[XLEN-1];
      event_q.cause_code <= cause[TRAP_CODE_W-1:0];
      event_q.epc <= epc;
      event_q.tval <= tval;
      event_q.irq_take <= irq_take;
      event_q.irq_prio <= irq_prio;
      event_q.mret <= mret;
      event_q.instret <= instret_inc;
      event_q.bundle_done <= bundle_done;
      for (int i = 0; i < NUM_LOOPS; i++) begin
        event_q.start_we[i] <= we && waddr == CSR_LPSTART0 + CSR_W'(i);
        event_q.last_we[i]  <= we && waddr == CSR_LPEND0 + CSR_W'(i);
        event_q.count_we[i] <= we && waddr == CSR_LPCOUNT0 + CSR_W'(i);
      end
    end
  end

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $display("ERROR at %0t: %s", $time, what);
    end
  endtask

  // Read a CSR in the EX1 port
  task automatic csr_read(input logic [CSR_W-1:0] addr, input bit writes, output word_t value,
                          output bit bad);
    @(negedge clk);
    raddr = addr;
    rd = 1'b1;
    will_write = writes;
    #1;
    value = rdata;
    bad = illegal;
    rd = 1'b0;
    will_write = 1'b0;
  endtask

  // Write a CSR at commit for one cycle, and wait for the cycle in which the write applies
  task automatic csr_write(input logic [CSR_W-1:0] addr, input word_t value);
    @(negedge clk);
    we = 1'b1;
    waddr = addr;
    wdata = value;
    @(negedge clk);
    we = 1'b0;
    @(negedge clk);
  endtask

  // Look at a CSR without waiting for a clock edge
  task automatic peek(input logic [CSR_W-1:0] addr, output word_t value);
    raddr = addr;
    #1;
    value = rdata;
  endtask

  task automatic expect_csr(input logic [CSR_W-1:0] addr, input word_t expected, input string what);
    word_t value;
    peek(addr, value);
    check(value == expected, $sformatf("%s: %h expected %h", what, value, expected));
  endtask

  // Run one APB transfer with zero wait states
  task automatic apb(input bit write, input logic [11:0] addr, input word_t data,
                     input logic [3:0] strb, output word_t read_data, output bit error);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = strb;
    @(negedge clk);
    penable = 1'b1;
    #1;
    check(pready, "PREADY low in the access phase");
    read_data = prdata;
    error = pslverr;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // Read one register through the window port while the APB is idle
  task automatic core_read(input logic [11:0] addr, output word_t read_data, output bit error);
    @(negedge clk);
    core_rd = 1'b1;
    core_rd_addr = addr;
    #1;
    check(core_rd_gnt, $sformatf("window read of %h not granted with the APB idle", addr));
    read_data = core_rd_data;
    error = core_rd_err;
    @(posedge clk);
    #1;
    core_rd = 1'b0;
  endtask

  // Answer every target read with the target number and the offset
  function automatic word_t target_word(int unsigned target, logic [11:0] addr);
    return {4'(target), 16'd0, addr};
  endfunction

  for (genvar target = 0; target < NUM_REG_TARGETS; target++) begin : g_target
    assign reg_rsp[target].rdata = target_word(target, reg_req[target].addr);
    assign reg_rsp[target].err   = 1'b0;
  end

  for (genvar target = 0; target < NUM_REG_TARGETS; target++) begin : g_pin_target
    assign pin_reg_rsp[target].rdata = target_word(target, pin_reg_req[target].addr);
    assign pin_reg_rsp[target].err   = 1'b0;
  end

  // Count the target writes of the slave behind the synchronizers
  int unsigned pin_commits = 0;

  always @(posedge clk) begin
    for (int target = 0; target < NUM_REG_TARGETS; target++) begin
      if (pin_reg_req[target].commit === 1'b1) begin
        pin_commits++;
      end
    end
  end

  // Count target writes, which may only land in the access phase of an APB write
  int unsigned target_commits[NUM_REG_TARGETS];

  always @(posedge clk) begin
    for (int target = 0; target < NUM_REG_TARGETS; target++) begin
      if (rst_n && reg_req[target].commit === 1'b1) begin
        target_commits[target]++;
        check(reg_req[target].sel && reg_req[target].write && psel && penable && pwrite, $sformatf(
              "target %0d written outside the access phase of its APB write", target));
      end
    end
  end

  localparam int unsigned STATE_W = $bits(csr_state_t);

  // Flip one bit of one copy of the CSR state until the next clock edge
  task automatic flip_copy(input int copy, input int unsigned position);
    logic [STATE_W-1:0] flipped;
    flipped = u_csr.u_state.copy_q[copy];
    flipped[position] = !flipped[position];
    case (copy)
      0: force u_csr.u_state.copy_q[0] = flipped;
      1: force u_csr.u_state.copy_q[1] = flipped;
      default: force u_csr.u_state.copy_q[2] = flipped;
    endcase
    @(posedge clk);
    case (copy)
      0: release u_csr.u_state.copy_q[0];
      1: release u_csr.u_state.copy_q[1];
      default: release u_csr.u_state.copy_q[2];
    endcase
  endtask

  // State without the counters, which move every cycle
  function automatic csr_state_t still_state(csr_state_t state);
    state.mcycle   = '0;
    state.minstret = '0;
    return state;
  endfunction

  word_t value;
  bit bad;
  word_t data;
  bit error;
  word_t id_expected;
  logic [11:0] target_addr[NUM_REG_TARGETS] = '{12'h410, 12'h804, 12'hc10, 12'he00};
  logic [CSR_W-1:0] list[5] = '{CSR_MVENDORID, CSR_MARCHID, CSR_MIMPID, CSR_MHARTID, CSR_MIP};

  function automatic string domain_name(bit core_domain);
    string name;
    if (core_domain) name = "core";
    else name = "bus";
    return name;
  endfunction

  // Run one transfer on the slave behind the synchronizers, driven just after the rising edges
  task automatic pin_apb(input bit write, input logic [11:0] addr, input word_t data,
                         output word_t read_data, output bit error);
    @(posedge clk);
    #1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = 4'hf;
    @(posedge clk);
    #1;
    penable = 1'b1;
    #1;
    check(pin_pready, "PREADY low in the access phase");
    read_data = pin_prdata;
    error = pin_pslverr;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  localparam int unsigned PIN_FALL = 2;
  localparam int unsigned PIN_LOW = 6;

  // Pulse one reset pin and place one transfer around the pulse, with PSEL held throughout
  // Counted in falling edges of the trial, the pin falls at PIN_FALL, rises at PIN_FALL + PIN_LOW
  // and the setup phase starts at start. The reset edge table gives the answer of every start
  // but the one whose setup phase lies between the second and third edges that see the pin high,
  // which may be either answer.
  task automatic pin_trial(input bit core_domain, input int unsigned start, input int unsigned kind);
    bit write;
    logic [11:0] addr;
    word_t read_data;
    bit error;
    bit took;
    int unsigned commits;
    string what;

    write = kind != 2;
    addr = (kind == 0) ? 12'h000 : (kind == 1) ? 12'h420 : 12'h004;
    what = $sformatf("%s reset: read of %h with its setup phase at falling edge %0d",
                     domain_name(core_domain), addr, start);
    if (write) begin
      what = $sformatf("%s reset: write of %h with its setup phase at falling edge %0d",
                       domain_name(core_domain), addr, start);
    end
    commits = pin_commits;
    fork
      begin
        repeat (PIN_FALL + 1) @(negedge clk);
        if (core_domain) core_pin = 1'b0;
        else bus_pin = 1'b0;
        repeat (PIN_LOW) @(negedge clk);
        if (core_domain) core_pin = 1'b1;
        else bus_pin = 1'b1;
      end
      begin
        repeat (start) @(negedge clk);
        pin_apb(write, addr, (kind == 0) ? 32'd1 : 32'h0000_2000, read_data, error);
        if (kind == 0) took = pin_mode == MODE_OPPORTUNISTIC;
        else if (kind == 1) took = pin_commits == commits + 1;
        else took = read_data == id_expected;
      end
    join

    // Check the answer against the effect, then against the table
    if (error) begin
      check(!took && (write || read_data == '0), $sformatf("%s: refused with an effect", what));
    end else begin
      check(took, $sformatf("%s: OKAY without its effect", what));
    end
    if (start > PIN_FALL && start <= PIN_FALL + PIN_LOW + 1) begin
      check(error, $sformatf("%s: taken while the domain is blocked", what));
    end
    if (start <= PIN_FALL || start > PIN_FALL + PIN_LOW + 2) begin
      check(!error, $sformatf("%s: refused while the domain is live", what));
    end

    // Restore the mode once both domains are live
    repeat (4) @(negedge clk);
    pin_apb(1'b1, 12'h000, 32'd0, read_data, error);
    check(!error && pin_mode == MODE_OFF, $sformatf("%s: mode not restored", what));
  endtask

  initial begin
    raddr = '0;
    rd = 1'b0;
    will_write = 1'b0;
    we = 1'b0;
    waddr = '0;
    wdata = '0;
    trap = 1'b0;
    @(negedge clk);
    cause = '0;
    epc   = '0;
    tval  = '0;
    mret  = 1'b0;
    @(negedge clk);
    instret_inc = '0;
    irq_take = 1'b0;
    irq_prio = '0;
    meip = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
    bus_rst_n = 1'b1;
    repeat (2) @(posedge clk);

    $display("CSR: reset values and read-only registers");
    csr_read(CSR_MISA, 1'b0, value, bad);
    check(value == 32'h4080_1100 && !bad, "misa");
    csr_read(CSR_MISA, 1'b1, value, bad);
    check(bad, "write to misa must be illegal");
    csr_read(CSR_MSTATUS, 1'b0, value, bad);
    check(value == 32'h0000_1800 && !bad, "mstatus reset");
    for (int i = 0; i < 5; i++) begin
      csr_read(list[i], 1'b0, value, bad);
      check(value == '0 && !bad, $sformatf("read-only %h", list[i]));
      csr_read(list[i], 1'b1, value, bad);
      check(bad, $sformatf("write to read-only %h must be illegal", list[i]));
    end
    csr_read(12'h7f0, 1'b0, value, bad);
    check(bad, "unknown CSR must be illegal");

    $display("CSR: read and write");
    csr_write(CSR_MSCRATCH, 32'hdead_beef);
    csr_read(CSR_MSCRATCH, 1'b0, value, bad);
    check(value == 32'hdead_beef, "mscratch");
    csr_write(CSR_MTVEC, 32'h0000_1237);
    check(mtvec == (32'h0000_1237 & ~word_t'(BUNDLE_BYTES - 1)), "mtvec alignment");
    csr_write(CSR_MEPC, 32'h0000_2003);
    check(mepc == 32'h0000_2000, "mepc alignment");
    csr_write(CSR_MIE, 32'hffff_ffff);
    csr_read(CSR_MIE, 1'b0, value, bad);
    check(value == 32'h0000_0800 && !bad && meie, "mie holds MEIE only");
    meip = 1'b1;
    csr_read(CSR_MIP, 1'b0, value, bad);
    check(value == 32'h0000_0800 && !bad, "mip shows MEIP");
    meip = 1'b0;
    csr_read(CSR_MIP, 1'b0, value, bad);
    check(value == '0, "mip clear");
    csr_write(CSR_MINTLEVEL, 32'hffff_ff5a);
    csr_read(CSR_MINTLEVEL, 1'b0, value, bad);
    check(value == 32'h0000_005a && !bad && level == 4'ha, "mintlevel fields");
    csr_write(CSR_MSTATUS, 32'hffff_ffff);
    csr_read(CSR_MSTATUS, 1'b0, value, bad);
    check(value == 32'h0000_1888 && mie, "mstatus write");

    $display("CSR: trap entry and return");
    @(negedge clk);
    trap  = 1'b1;
    cause = 32'd2;
    epc   = 32'h0000_0108;
    tval  = 32'h1234_5678;
    @(negedge clk);
    trap = 1'b0;
    @(negedge clk);
    expect_csr(CSR_MEPC, 32'h0000_0108, "mepc on trap");
    expect_csr(CSR_MCAUSE, 32'd2, "mcause on trap");
    expect_csr(CSR_MTVAL, 32'h1234_5678, "mtval on trap");
    expect_csr(CSR_MSTATUS, 32'h0000_1880, "mstatus on trap");
    mret = 1'b1;
    @(negedge clk);
    mret = 1'b0;
    @(negedge clk);
    expect_csr(CSR_MSTATUS, 32'h0000_0088, "mstatus on return clears MPP");
    check(priv == PRIV_M, "return with MPP machine stays in machine mode");

    $display("CSR: interrupt levels on entry, exception and return");
    csr_write(CSR_MINTLEVEL, 32'h0000_0003);
    @(negedge clk);
    trap = 1'b1;
    irq_take = 1'b1;
    irq_prio = 4'd9;
    cause = 32'h8000_0015;
    epc = 32'h0000_0400;
    @(negedge clk);
    trap = 1'b0;
    irq_take = 1'b0;
    @(negedge clk);
    expect_csr(CSR_MINTLEVEL, 32'h0000_0039, "interrupt entry saves and raises the level");
    expect_csr(CSR_MCAUSE, 32'h8000_0015, "interrupt cause");
    trap  = 1'b1;
    cause = 32'd2;
    @(negedge clk);
    trap = 1'b0;
    @(negedge clk);
    expect_csr(CSR_MINTLEVEL, 32'h0000_0099, "exception entry saves the level and keeps it");
    csr_write(CSR_MINTLEVEL, 32'h0000_0039);
    csr_write(CSR_MSTATUS, 32'h0000_1800);
    mret = 1'b1;
    @(negedge clk);
    mret = 1'b0;
    @(negedge clk);
    expect_csr(CSR_MINTLEVEL, 32'h0000_0033, "MRET restores the saved level");
    check(level == 4'd3, "level output");

    $display("CSR: user mode");
    csr_write(CSR_MSTATUS, 32'h0000_1000);
    expect_csr(CSR_MSTATUS, 32'h0000_0000, "MPP 2 is stored as user");
    csr_write(CSR_MSTATUS, 32'h0000_0800);
    expect_csr(CSR_MSTATUS, 32'h0000_0000, "MPP 1 is stored as user");
    csr_write(CSR_MSTATUS, 32'h0000_1880);
    expect_csr(CSR_MSTATUS, 32'h0000_1880, "MPP 3 is stored as machine");
    csr_write(CSR_MSTATUS, 32'h0000_0080);
    @(negedge clk);
    mret = 1'b1;
    @(negedge clk);
    mret = 1'b0;
    @(negedge clk);
    check(priv == PRIV_U && mie, "MRET with MPP user enters user mode");
    for (int i = 0; i < 4; i++) begin
      logic [CSR_W-1:0] addr;
      addr = (i == 0) ? CSR_MSCRATCH : (i == 1) ? CSR_MSTATUS : (i == 2) ? CSR_MCYCLE : CSR_MISA;
      csr_read(addr, 1'b0, value, bad);
      check(bad, $sformatf("user-mode read of %h must be illegal", addr));
      csr_read(addr, 1'b1, value, bad);
      check(bad, $sformatf("user-mode write of %h must be illegal", addr));
    end

    // Give a debug command every CSR in user mode, and keep the other refusals
    debug = 1'b1;
    csr_read(CSR_MSCRATCH, 1'b1, value, bad);
    check(!bad, "a debug write of mscratch in user mode is allowed");
    csr_write(CSR_MSCRATCH, 32'h0bad_cafe);
    expect_csr(CSR_MSCRATCH, 32'h0bad_cafe, "a debug write of mscratch in user mode lands");
    csr_read(CSR_MSTATUS, 1'b0, value, bad);
    check(!bad && value[3], "a debug read of mstatus in user mode is allowed");
    csr_read(CSR_MISA, 1'b1, value, bad);
    check(bad, "a debug write of misa in user mode is still illegal");
    csr_read(12'h7f0, 1'b0, value, bad);
    check(bad, "a debug read of an unknown CSR in user mode is still illegal");
    debug = 1'b0;
    check(priv == PRIV_U, "debug access leaves the mode alone");
    @(negedge clk);
    trap  = 1'b1;
    cause = 32'd8;
    epc   = 32'h0000_0344;
    tval  = '0;
    @(negedge clk);
    trap = 1'b0;
    @(negedge clk);
    check(priv == PRIV_M && !mie, "a trap from user mode enters machine mode");
    expect_csr(CSR_MSTATUS, 32'h0000_0080, "a trap from user mode saves MPP user");
    csr_read(CSR_MSCRATCH, 1'b0, value, bad);
    check(!bad, "machine-mode read is legal again");
    mret = 1'b1;
    @(negedge clk);
    mret = 1'b0;
    @(negedge clk);
    check(priv == PRIV_U, "MRET returns to user mode");
    @(negedge clk);
    trap = 1'b1;
    @(negedge clk);
    trap = 1'b0;
    @(negedge clk);
    csr_write(CSR_MSTATUS, 32'h0000_1800);
    mret = 1'b1;
    @(negedge clk);
    mret = 1'b0;
    @(negedge clk);
    check(priv == PRIV_M, "MRET with MPP machine from a user trap handler");

    $display("CSR: counters");
    begin
      word_t first, second;
      peek(CSR_MCYCLE, first);
      @(negedge clk);
      peek(CSR_MCYCLE, second);
      check(second == first + 1, "mcycle counts cycles");
      peek(CSR_MINSTRET, first);
      instret_inc = 4'd5;
      @(negedge clk);
      instret_inc = 4'd3;
      @(negedge clk);
      instret_inc = 4'd0;
      expect_csr(CSR_MINSTRET, first + 8, "minstret counts retired operations");
      we = 1'b1;
      waddr = CSR_MINSTRETH;
      wdata = 32'h0000_0007;
      instret_inc = 4'd2;
      @(negedge clk);
      we = 1'b1;
      waddr = CSR_MINSTRET;
      wdata = 32'hffff_fffe;
      @(negedge clk);
      we = 1'b0;
      instret_inc = 4'd3;
      @(negedge clk);
      instret_inc = 4'd0;
      expect_csr(CSR_MINSTRETH, 32'h0000_0008, "minstret carry into the high word");
      expect_csr(CSR_MINSTRET, 32'd1, "minstret write replaces the increment");
      csr_write(CSR_MCYCLEH, 32'h0000_00aa);
      expect_csr(CSR_MCYCLEH, 32'h0000_00aa, "mcycleh write");
    end

    $display("CSR: a counter write drops the earlier groups of its own bundle");
    begin
      // Write minstreth in the second group of a split bundle
      csr_write(CSR_MINSTRETH, 32'h0000_0003);
      csr_write(CSR_MINSTRET, 32'h0000_0100);
      @(negedge clk);
      bundle_done = 1'b0;
      instret_inc = 4'd2;
      @(negedge clk);
      bundle_done = 1'b1;
      we = 1'b1;
      waddr = CSR_MINSTRETH;
      wdata = 32'h0000_0005;
      instret_inc = 4'd2;
      @(negedge clk);
      we = 1'b0;
      instret_inc = 4'd0;
      @(negedge clk);
      expect_csr(CSR_MINSTRET, 32'h0000_0100, "minstreth write in a split bundle, low word");
      expect_csr(CSR_MINSTRETH, 32'h0000_0005, "minstreth write in a split bundle, high word");

      // Write minstret after a first group that carried into the high word
      csr_write(CSR_MINSTRETH, 32'h0000_0007);
      csr_write(CSR_MINSTRET, 32'hffff_fffe);
      @(negedge clk);
      bundle_done = 1'b0;
      instret_inc = 4'd3;
      @(negedge clk);
      bundle_done = 1'b1;
      we = 1'b1;
      waddr = CSR_MINSTRET;
      wdata = 32'h0000_0010;
      instret_inc = 4'd1;
      @(negedge clk);
      we = 1'b0;
      instret_inc = 4'd0;
      @(negedge clk);
      expect_csr(CSR_MINSTRET, 32'h0000_0010, "minstret write after a carry, low word");
      expect_csr(CSR_MINSTRETH, 32'h0000_0007, "minstret write after a carry, high word");

      // Write minstreth in the last of three groups
      csr_write(CSR_MINSTRET, 32'h0000_0200);
      @(negedge clk);
      bundle_done = 1'b0;
      instret_inc = 4'd1;
      @(negedge clk);
      instret_inc = 4'd2;
      @(negedge clk);
      bundle_done = 1'b1;
      we = 1'b1;
      waddr = CSR_MINSTRETH;
      wdata = 32'h0000_0009;
      instret_inc = 4'd1;
      @(negedge clk);
      we = 1'b0;
      instret_inc = 4'd0;
      @(negedge clk);
      expect_csr(CSR_MINSTRET, 32'h0000_0200, "minstreth write in a third group, low word");
      expect_csr(CSR_MINSTRETH, 32'h0000_0009, "minstreth write in a third group, high word");

      // Count a split bundle without a write in full, then write alone
      @(negedge clk);
      bundle_done = 1'b0;
      instret_inc = 4'd2;
      @(negedge clk);
      bundle_done = 1'b1;
      instret_inc = 4'd3;
      @(negedge clk);
      we = 1'b1;
      waddr = CSR_MINSTRETH;
      wdata = 32'h0000_000a;
      instret_inc = 4'd1;
      @(negedge clk);
      we = 1'b0;
      instret_inc = 4'd0;
      @(negedge clk);
      expect_csr(CSR_MINSTRET, 32'h0000_0205, "a split bundle before a write counts in full");
      expect_csr(CSR_MINSTRETH, 32'h0000_000a, "minstreth write alone");
    end

    $display("CSR: a flip in one copy is outvoted and scrubbed");
    csr_write(CSR_MTVEC, 32'h0000_4440);
    csr_write(CSR_MSCRATCH, 32'h5a5a_0ff0);
    csr_write(CSR_MCAUSE, 32'h8000_0013);
    csr_write(CSR_MTVAL, 32'h0bad_cafe);
    for (int trial = 0; trial < 200; trial++) begin
      csr_state_t saved;
      dword_t cycles_before;
      int unsigned position;
      int copy;
      position = $urandom_range(STATE_W - 1);
      copy = $urandom_range(2);
      @(negedge clk);
      saved = u_csr.state_q;
      cycles_before = u_csr.state_q.mcycle;
      fork
        flip_copy(copy, position);
      join_none
      #1;
      check(tmr_err, $sformatf("copy %0d bit %0d flip not flagged", copy, position));
      check(still_state(u_csr.state_q) == still_state(saved), $sformatf(
            "copy %0d bit %0d flip reached the vote", copy, position));
      @(negedge clk);
      check(!tmr_err, $sformatf("copy %0d bit %0d flip not scrubbed", copy, position));
      check(still_state(u_csr.state_q) == still_state(saved), $sformatf(
            "copy %0d bit %0d flip changed the state", copy, position));
      check(u_csr.state_q.mcycle == cycles_before + 1, $sformatf(
            "copy %0d bit %0d flip disturbed mcycle", copy, position));
    end
    expect_csr(CSR_MTVAL, 32'h0bad_cafe, "mtval after the flips");
    check(mtvec == 32'h0000_4440 && !tmr_err, "mtvec after the flips");

    $display("CSR: fetch sees a return, a trap and a loop write in the cycle they apply");
    csr_write(CSR_MSTATUS, 32'h0000_0000);
    @(negedge clk);
    mret = 1'b1;
    @(negedge clk);
    mret = 1'b0;
    check(priv == PRIV_M && priv_fetch == PRIV_U, "fetch takes the mode of a return at once");
    @(negedge clk);
    check(priv == PRIV_U && priv_fetch == PRIV_U, "return applied");
    trap = 1'b1;
    @(negedge clk);
    trap = 1'b0;
    check(priv == PRIV_U && priv_fetch == PRIV_M, "fetch takes the mode of a trap at once");
    @(negedge clk);
    check(priv == PRIV_M && priv_fetch == PRIV_M, "trap applied");
    @(negedge clk);
    we = 1'b1;
    waddr = CSR_LPEND0 + 1;
    wdata = 32'h0000_7777;
    @(negedge clk);
    we = 1'b0;
    check(loop_fetch.last[1] == 32'h0000_7774 && loop_regs.last[1] != 32'h0000_7774,
          "fetch sees a loop write at once, the gate one cycle later");
    @(negedge clk);
    check(loop_regs.last[1] == 32'h0000_7774 && loop_fetch == loop_regs, "loop write applied");

    $display("APB: reset value, identification and mode register");
    apb(1'b0, 12'h000, '0, 4'h0, data, error);
    check(!error && data == 32'd2 && default_mode == MODE_MANDATORY, "CFG_MODE reset value");
    id_expected = {3'd0, 5'd16, 3'd0, 5'd15, 4'd0, 4'd1, 3'd0, 1'b1, 4'd4};
    apb(1'b0, 12'h004, '0, 4'h0, data, error);
    check(!error && data == id_expected, $sformatf("CFG_ID %h expected %h", data, id_expected));
    apb(1'b1, 12'h000, 32'd0, 4'h1, data, error);
    check(!error && default_mode == MODE_OFF, "CFG_MODE write off");
    apb(1'b1, 12'h000, 32'd1, 4'h0, data, error);
    check(!error && default_mode == MODE_OFF, "write without strobe has no effect");
    apb(1'b1, 12'h000, 32'd3, 4'h1, data, error);
    apb(1'b0, 12'h000, '0, 4'h0, data, error);
    check(data == 32'd3 && default_mode == MODE_MANDATORY, "reserved mode reads 3, acts mandatory");

    $display("APB: errors");
    apb(1'b0, 12'h008, '0, 4'h0, data, error);
    check(error && data == '0, "unmapped read must fail");
    apb(1'b1, 12'h004, 32'd0, 4'h1, data, error);
    check(error, "write to CFG_ID must fail");
    apb(1'b1, 12'h100, 32'd1, 4'h1, data, error);
    check(error && default_mode == MODE_MANDATORY, "unmapped write must fail with no effect");

    $display("APB: core reset alone");
    apb(1'b1, 12'h000, 32'd1, 4'h1, data, error);
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    check(default_mode == MODE_MANDATORY, "core reset restores the mode");
    apb(1'b1, 12'h000, 32'd0, 4'h1, data, error);
    check(error && default_mode == MODE_MANDATORY, "write during core reset must fail");
    apb(1'b0, 12'h000, '0, 4'h0, data, error);
    check(error, "read during core reset must fail");
    @(negedge clk);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = 12'h000;
    pwdata = 32'd0;
    pstrb  = 4'h1;
    @(posedge clk);
    #1 rst_n = 1'b1;
    @(negedge clk);
    penable = 1'b1;
    #1;
    check(pslverr, "access in the first cycle after core reset must fail");
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    check(default_mode == MODE_MANDATORY, "failed access has no effect");
    apb(1'b1, 12'h000, 32'd1, 4'h1, data, error);
    check(!error && default_mode == MODE_OPPORTUNISTIC, "second cycle after core reset works");

    $display("APB: bus reset alone in mid-transfer");
    @(negedge clk);
    psel   = 1'b1;
    pwrite = 1'b0;
    paddr  = 12'h004;
    @(negedge clk);
    bus_rst_n = 1'b0;
    psel = 1'b0;
    @(negedge clk);
    bus_rst_n = 1'b1;
    check(default_mode == MODE_OPPORTUNISTIC, "bus reset keeps the core's mode");
    apb(1'b0, 12'h000, '0, 4'h0, data, error);
    check(!error && data == 32'd1, "read in the first cycle after bus reset");

    $display("Loops: CSR access and reset values");
    for (int loop = 0; loop < NUM_LOOPS; loop++) begin
      csr_read(CSR_LPCOUNT0 + loop, 1'b1, value, bad);
      check(value == '0 && !bad, $sformatf("lpcount%0d reset", loop));
      csr_write(CSR_LPSTART0 + loop, 32'h0000_1233 + loop * 16);
      csr_write(CSR_LPEND0 + loop, 32'h0000_1347 + loop * 16);
      csr_write(CSR_LPCOUNT0 + loop, 32'hffff_fff0 + loop);
      expect_csr(CSR_LPSTART0 + loop, 32'h0000_1230 + loop * 16, "lpstart keeps the word address");
      expect_csr(CSR_LPEND0 + loop, 32'h0000_1344 + loop * 16, "lpend keeps the word address");
      expect_csr(CSR_LPCOUNT0 + loop, 32'hffff_fff0 + loop, "lpcount keeps every bit");
    end

    $display("Loops: setup from a bundle and count-down");
    @(negedge clk);
    loop_setup = 1'b1;
    loop_field = CSR_W'({1'b1, 6'd5});
    loop_count = 32'd3;
    loop_pc = 32'h0000_2040;
    @(negedge clk);
    loop_setup = 1'b0;
    check(loop_regs.start[1] == 32'h0000_2040 + BUNDLE_BYTES, "setup start is the next bundle");
    check(loop_regs.last[1] == 32'h0000_2040 + 6 * BUNDLE_BYTES, "setup end is imm6 bundles on");
    check(loop_regs.count[1] == 32'd3, "setup count");
    check(loop_regs.count[0] == 32'hffff_fff0, "setup of loop 1 left loop 0 alone");
    loop_counted = 2'b10;
    @(negedge clk);
    loop_counted = 2'b11;
    @(negedge clk);
    loop_counted = '0;
    check(loop_regs.count[1] == 32'd1 && loop_regs.count[0] == 32'hffff_ffef, "count-down");
    expect_csr(CSR_LPCOUNT0 + 1, 32'd1, "lpcount1 read after the count-down");

    $display("Loops: a flip in one copy is voted out");
    for (int copy = 0; copy < 3; copy++) begin
      loop_regs_t held;
      loop_regs_t flipped;
      held = loop_regs;
      flipped = held;
      flipped.count[copy%NUM_LOOPS][copy*7] ^= 1'b1;
      @(negedge clk);
      case (copy)
        0: force u_csr.u_loop.copy_q[0] = flipped;
        1: force u_csr.u_loop.copy_q[1] = flipped;
        default: force u_csr.u_loop.copy_q[2] = flipped;
      endcase
      #1;
      check(loop_regs == held, $sformatf("loop copy %0d flip reached the vote", copy));
      check(tmr_err, $sformatf("loop copy %0d flip not reported", copy));
      @(posedge clk);
      case (copy)
        0: release u_csr.u_loop.copy_q[0];
        1: release u_csr.u_loop.copy_q[1];
        default: release u_csr.u_loop.copy_q[2];
      endcase
      repeat (2) @(negedge clk);
      check(!tmr_err && loop_regs == held, $sformatf("loop copy %0d not rewritten", copy));
    end

    $display("APB: register targets");
    foreach (target_addr[target]) begin
      int unsigned expected_commits[NUM_REG_TARGETS];
      expected_commits = target_commits;
      apb(1'b0, target_addr[target], '0, 4'h0, data, error);
      check(!error && data == target_word(target, target_addr[target]), $sformatf(
            "target %0d read %h", target, data));
      check(target_commits == expected_commits, $sformatf(
            "read of target %0d wrote a target", target));
      apb(1'b1, target_addr[target], 32'h1234_5678, 4'hf, data, error);
      check(!error, $sformatf("write to target %0d failed", target));
      expected_commits[target]++;
      check(target_commits == expected_commits, $sformatf(
            "write to target %0d did not land exactly once", target));
    end

    $display("Window: core reads");
    core_read(12'h004, data, error);
    check(!error && data == id_expected, $sformatf("window read of CFG_ID %h", data));
    core_read(12'h000, data, error);
    check(!error && data == 32'd1, $sformatf("window read of CFG_MODE %h", data));
    core_read(12'h008, data, error);
    check(error, "window read of an unmapped offset must fail");
    foreach (target_addr[target]) begin
      int unsigned expected_commits[NUM_REG_TARGETS];
      expected_commits = target_commits;
      core_read(target_addr[target], data, error);
      check(!error && data == target_word(target, target_addr[target]), $sformatf(
            "window read of target %0d %h", target, data));
      check(target_commits == expected_commits, $sformatf(
            "window read of target %0d wrote a target", target));
    end

    $display("APB: transfers placed around a bus reset and a core reset at the pins");
    bus_pin  = 1'b1;
    core_pin = 1'b1;
    repeat (6) @(negedge clk);
    pin_apb(1'b1, 12'h000, 32'd0, data, error);
    check(!error && pin_mode == MODE_OFF, "mode write behind the synchronizers");
    for (int domain = 0; domain < 2; domain++) begin
      $display("APB: %s reset at the pin", domain_name(domain == 1));
      for (int unsigned start = 0; start <= PIN_FALL + PIN_LOW + 4; start++) begin
        for (int unsigned kind = 0; kind < 3; kind++) begin
          pin_trial(domain == 1, start, kind);
        end
      end
    end

    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "system unit test failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
