// Gate-level testbench of cor_top

`timescale 1ns / 1ps

module tb_gl;

  localparam real PERIOD = 2.5;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned KNOWN_CYCLES = 16;
  localparam logic [11:0] DBG_CTRL = 12'h000;
  localparam logic [11:0] DBG_STATUS = 12'h004;
  localparam logic [11:0] DBG_PC = 12'h008;
  localparam logic [11:0] DBG_CMD = 12'h020;
  localparam logic [11:0] DBG_DATA0 = 12'h024;
  localparam int unsigned EXIT_SYSCALL = 93;

  logic clk = 1'b0;
  logic bus_rst_n;
  logic rst_n;
  logic dbg_rst_n;
  logic fetch_enable;

  logic [3:0] m_axi_awid;
  logic [31:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awlock;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic [127:0] m_axi_wdata;
  logic [15:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_bready;
  logic [3:0] m_axi_arid;
  logic [31:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arlock;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_arvalid;
  logic m_axi_rready;
  logic s_axi_awready;
  logic s_axi_wready;
  logic [3:0] s_axi_bid;
  logic [1:0] s_axi_bresp;
  logic s_axi_bvalid;
  logic s_axi_arready;
  logic [3:0] s_axi_rid;
  logic [127:0] s_axi_rdata;
  logic [1:0] s_axi_rresp;
  logic s_axi_rlast;
  logic s_axi_rvalid;

  logic cfg_psel;
  logic cfg_penable;
  logic cfg_pwrite;
  logic [11:0] cfg_paddr;
  logic [31:0] cfg_pwdata;
  logic [31:0] cfg_prdata;
  logic cfg_pready;
  logic cfg_pslverr;
  logic dbg_psel;
  logic dbg_penable;
  logic dbg_pwrite;
  logic [11:0] dbg_paddr;
  logic [31:0] dbg_pwdata;
  logic [31:0] dbg_prdata;
  logic dbg_pready;
  logic dbg_pslverr;

  logic fault_corrected;
  logic fault_fatal;
  logic [3:0] fault_pairs;

  int unsigned errors = 0;

  always #(PERIOD / 2) clk = !clk;

  // Netlist under test, with both AXI ports idle
  cor_top dut (
      .clk_i            (clk),
      .bus_rst_ni       (bus_rst_n),
      .rst_ni           (rst_n),
      .dbg_rst_ni       (dbg_rst_n),
      .boot_addr_i      (32'h0),
      .fetch_enable_i   (fetch_enable),
      .tcm_init_i       (1'b0),
      .m_axi_awid_o     (m_axi_awid),
      .m_axi_awaddr_o   (m_axi_awaddr),
      .m_axi_awlen_o    (m_axi_awlen),
      .m_axi_awsize_o   (m_axi_awsize),
      .m_axi_awburst_o  (m_axi_awburst),
      .m_axi_awlock_o   (m_axi_awlock),
      .m_axi_awcache_o  (m_axi_awcache),
      .m_axi_awprot_o   (m_axi_awprot),
      .m_axi_awvalid_o  (m_axi_awvalid),
      .m_axi_awready_i  (1'b0),
      .m_axi_wdata_o    (m_axi_wdata),
      .m_axi_wstrb_o    (m_axi_wstrb),
      .m_axi_wlast_o    (m_axi_wlast),
      .m_axi_wvalid_o   (m_axi_wvalid),
      .m_axi_wready_i   (1'b0),
      .m_axi_bid_i      (4'h0),
      .m_axi_bresp_i    (2'b00),
      .m_axi_bvalid_i   (1'b0),
      .m_axi_bready_o   (m_axi_bready),
      .m_axi_arid_o     (m_axi_arid),
      .m_axi_araddr_o   (m_axi_araddr),
      .m_axi_arlen_o    (m_axi_arlen),
      .m_axi_arsize_o   (m_axi_arsize),
      .m_axi_arburst_o  (m_axi_arburst),
      .m_axi_arlock_o   (m_axi_arlock),
      .m_axi_arcache_o  (m_axi_arcache),
      .m_axi_arprot_o   (m_axi_arprot),
      .m_axi_arvalid_o  (m_axi_arvalid),
      .m_axi_arready_i  (1'b0),
      .m_axi_rid_i      (4'h0),
      .m_axi_rdata_i    (128'h0),
      .m_axi_rresp_i    (2'b00),
      .m_axi_rlast_i    (1'b0),
      .m_axi_rvalid_i   (1'b0),
      .m_axi_rready_o   (m_axi_rready),
      .s_axi_awid_i     (4'h0),
      .s_axi_awaddr_i   (32'h0),
      .s_axi_awlen_i    (8'h0),
      .s_axi_awsize_i   (3'h0),
      .s_axi_awburst_i  (2'b00),
      .s_axi_awvalid_i  (1'b0),
      .s_axi_awready_o  (s_axi_awready),
      .s_axi_wdata_i    (128'h0),
      .s_axi_wstrb_i    (16'h0),
      .s_axi_wlast_i    (1'b0),
      .s_axi_wvalid_i   (1'b0),
      .s_axi_wready_o   (s_axi_wready),
      .s_axi_bid_o      (s_axi_bid),
      .s_axi_bresp_o    (s_axi_bresp),
      .s_axi_bvalid_o   (s_axi_bvalid),
      .s_axi_bready_i   (1'b1),
      .s_axi_arid_i     (4'h0),
      .s_axi_araddr_i   (32'h0),
      .s_axi_arlen_i    (8'h0),
      .s_axi_arsize_i   (3'h0),
      .s_axi_arburst_i  (2'b00),
      .s_axi_arvalid_i  (1'b0),
      .s_axi_arready_o  (s_axi_arready),
      .s_axi_rid_o      (s_axi_rid),
      .s_axi_rdata_o    (s_axi_rdata),
      .s_axi_rresp_o    (s_axi_rresp),
      .s_axi_rlast_o    (s_axi_rlast),
      .s_axi_rvalid_o   (s_axi_rvalid),
      .s_axi_rready_i   (1'b1),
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
      .dbg_pready_o     (dbg_pready),
      .dbg_pslverr_o    (dbg_pslverr),
      .irq_i            (64'h0),
      .fault_corrected_o(fault_corrected),
      .fault_fatal_o    (fault_fatal),
      .fault_pairs_o    (fault_pairs)
  );

  // Control outputs, which must be known whenever reset is not asserted
  localparam int unsigned CONTROLS = 18;
  localparam int unsigned QUALIFIERS = 4;
  localparam int unsigned DATA_BITS = 454;

  wire [CONTROLS-1:0] controls = {
    m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready, s_axi_awready,
    s_axi_wready, s_axi_bvalid, s_axi_arready, s_axi_rvalid, cfg_pready, dbg_pready,
    fault_corrected, fault_fatal, fault_pairs
  };
  string control_names[CONTROLS] = '{
    "fault_pairs_o[0]", "fault_pairs_o[1]", "fault_pairs_o[2]", "fault_pairs_o[3]",
    "fault_fatal_o", "fault_corrected_o", "dbg_pready_o", "cfg_pready_o", "s_axi_rvalid_o",
    "s_axi_arready_o", "s_axi_bvalid_o", "s_axi_wready_o", "s_axi_awready_o", "m_axi_rready_o",
    "m_axi_arvalid_o", "m_axi_bready_o", "m_axi_wvalid_o", "m_axi_awvalid_o"
  };

  // Control outputs that qualify a transfer, which must be known while it is valid
  wire [QUALIFIERS-1:0] qualifiers = {m_axi_wlast, s_axi_rlast, cfg_pslverr, dbg_pslverr};
  wire [QUALIFIERS-1:0] qualified = {m_axi_wvalid, s_axi_rvalid, cfg_pready, dbg_pready};
  string qualifier_names[QUALIFIERS] = '{
    "dbg_pslverr_o", "cfg_pslverr_o", "s_axi_rlast_o", "m_axi_wlast_o"
  };
  int unsigned idle_unknown[QUALIFIERS];

  // Data outputs, which may stay unknown while their valid is low
  wire [DATA_BITS-1:0] data_outputs = {
    m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awlock, m_axi_awcache, m_axi_awprot,
    m_axi_wdata, m_axi_wstrb, m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arlock,
    m_axi_arcache, m_axi_arprot, s_axi_bid, s_axi_rid, s_axi_rdata, cfg_prdata, dbg_prdata
  };

  function automatic void fail(string text);
    errors++;
    $display("gl: FAIL: %s", text);
  endfunction

  // Drive between the edges
  task automatic cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  // Name every unknown control output
  task automatic check_controls(string when);
    for (int bit_index = 0; bit_index < CONTROLS; bit_index++) begin
      if ($isunknown(controls[bit_index])) fail($sformatf("%s is unknown %s", control_names[bit_index], when));
    end
    for (int bit_index = 0; bit_index < QUALIFIERS; bit_index++) begin
      if (!$isunknown(qualifiers[bit_index])) continue;
      if (qualified[bit_index] === 1'b1) begin
        fail($sformatf("%s is unknown with its transfer valid %s", qualifier_names[bit_index], when));
      end else begin
        idle_unknown[bit_index]++;
      end
    end
  endtask

  // One APB transfer on the configuration port
  task automatic cfg_write(logic [11:0] address, logic [31:0] data);
    int unsigned waited;
    cfg_paddr = address;
    cfg_pwdata = data;
    cfg_pwrite = 1'b1;
    cfg_psel = 1'b1;
    cycles(1);
    cfg_penable = 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (cfg_pready !== 1'b1 && waited < 100);
    if (cfg_pready !== 1'b1) fail($sformatf("configuration write of %h got no response", address));
    else if (cfg_pslverr !== 1'b0) fail($sformatf("configuration write of %h answered with an error", address));
    @(negedge clk);
    cfg_psel = 1'b0;
    cfg_penable = 1'b0;
    cfg_pwrite = 1'b0;
  endtask

  // One APB transfer on the debug port
  task automatic dbg_access(logic write, logic [11:0] address, logic [31:0] data, output logic [31:0] rdata);
    int unsigned waited;
    dbg_paddr = address;
    dbg_pwdata = data;
    dbg_pwrite = write;
    dbg_psel = 1'b1;
    cycles(1);
    dbg_penable = 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (dbg_pready !== 1'b1 && waited < 100);
    rdata = dbg_prdata;
    if (dbg_pready !== 1'b1) fail($sformatf("debug access of %h got no response", address));
    else if (dbg_pslverr !== 1'b0) fail($sformatf("debug access of %h answered with an error", address));
    @(negedge clk);
    dbg_psel = 1'b0;
    dbg_penable = 1'b0;
    dbg_pwrite = 1'b0;
  endtask

  // Poll the debug status until the masked bits match
  task automatic dbg_poll(logic [31:0] mask, logic [31:0] value, int unsigned tries, string what);
    logic [31:0] status;
    for (int unsigned attempt = 0; attempt < tries; attempt++) begin
      dbg_access(1'b0, DBG_STATUS, 32'h0, status);
      if ((status & mask) === value) return;
    end
    fail($sformatf("debug status %h never showed %s", status, what));
  endtask

  // Read a GPR with a register command
  task automatic dbg_read_gpr(int unsigned index, output logic [31:0] value);
    logic [31:0] unused;
    dbg_access(1'b1, DBG_CMD, 32'(index), unused);
    dbg_poll(32'h2, 32'h0, 100, "the register command done");
    dbg_access(1'b0, DBG_DATA0, 32'h0, value);
  endtask

  // Values of expect.txt, one "NAME HEX" a line
  logic [31:0] expect_value[string];

  task automatic read_expect(string path);
    int file;
    string name;
    logic [31:0] value;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "gl: cannot read %s", path);
    while ($fscanf(file, "%s %h\n", name, value) == 2) expect_value[name] = value;
    $fclose(file);
  endtask

  // Run a program to its end and compare the core's state with the model's
  task automatic run_program();
    logic [31:0] value;
    logic [31:0] pc;
    int unsigned run_cycles;
    int unsigned registers;

    read_expect({gl_pkg::image_dir, "/expect.txt"});
    foreach (expect_value[name]) begin
      if ($isunknown(expect_value[name])) $fatal(1, "gl: unreadable value of %s in expect.txt", name);
    end
    run_cycles = expect_value["cycles"];
    registers = expect_value["registers"];

    $display("gl: checking mode %0d over the configuration port", expect_value["mode"]);
    cfg_write(12'h000, expect_value["mode"]);

    $display("gl: running for %0d cycles", run_cycles);
    fetch_enable = 1'b1;
    for (int unsigned cycle = 0; cycle < run_cycles; cycle++) begin
      cycles(1);
      check_controls($sformatf("at cycle %0d of the program", cycle));
      if (fault_fatal === 1'b1) begin
        fail($sformatf("fatal fault raised at cycle %0d", cycle));
        return;
      end
      if (errors > 20) return;
    end

    $display("gl: halting over the debug port");
    dbg_access(1'b1, DBG_CTRL, 32'h1, value);
    dbg_poll(32'h1, 32'h1, 200, "the core halted");
    dbg_access(1'b0, DBG_PC, 32'h0, pc);
    $display("gl: halted at %h", pc);
    if (!(pc >= expect_value["loop_low"] && pc < expect_value["loop_high"])) begin
      fail($sformatf("halted at %h, outside the end loop %h to %h", pc, expect_value["loop_low"],
                     expect_value["loop_high"]));
    end

    // Every GPR but t5 and t6, which the end loop's trap handler rewrites
    for (int unsigned index = 1; index < registers; index++) begin
      if (index == 30 || index == 31) continue;
      dbg_read_gpr(index, value);
      if (value !== expect_value[$sformatf("gpr_%0d", index)]) begin
        fail($sformatf("x%0d is %h, the model has %h", index, value, expect_value[$sformatf("gpr_%0d", index)]));
      end
    end
    dbg_read_gpr(17, value);
    if (value !== EXIT_SYSCALL) fail($sformatf("a7 is %h, not the exit call", value));
    dbg_read_gpr(10, value);
    $display("gl: exit code %0d", value);
    if (value !== expect_value["exit_code"] || value !== 32'h0) fail($sformatf("exit code %h", value));

    // The data TCM against the model
    gl_pkg::compare_count++;
    #1;
    $display("gl: %0d DTCM words compared, %0d differ", gl_pkg::words_compared, gl_pkg::word_mismatches);
    if (gl_pkg::words_compared == 0) fail("no DTCM word was compared");
    if (gl_pkg::word_mismatches != 0) fail("the DTCM differs from the model");
    if (fault_corrected !== 1'b0 || fault_fatal !== 1'b0) fail("a fault output is raised");
  endtask

  initial begin
    string test;
    string dir;
    int unsigned unknown_data;

    if (!$value$plusargs("test=%s", test)) test = "reset";
    if ($value$plusargs("image_dir=%s", dir)) gl_pkg::image_dir = dir;

    // Every input known, every reset asserted, from a state of unknowns
    bus_rst_n = 1'b0;
    rst_n = 1'b0;
    dbg_rst_n = 1'b0;
    fetch_enable = 1'b0;
    cfg_psel = 1'b0;
    cfg_penable = 1'b0;
    cfg_pwrite = 1'b0;
    cfg_paddr = '0;
    cfg_pwdata = '0;
    dbg_psel = 1'b0;
    dbg_penable = 1'b0;
    dbg_pwrite = 1'b0;
    dbg_paddr = '0;
    dbg_pwdata = '0;
    $display("gl: %s test, reset held for %0d cycles", test, RESET_CYCLES);
    cycles(RESET_CYCLES);

    // Load the TCMs once the reset has reached the core
    if (test == "program") begin
      gl_pkg::load_count++;
      #1;
      $display("gl: %0d TCM images loaded from %s", gl_pkg::images_loaded, gl_pkg::image_dir);
      if (gl_pkg::images_loaded == 0) fail("no TCM image was loaded");
    end

    // Release the bus side first, then the core and debug
    bus_rst_n = 1'b1;
    cycles(1);
    rst_n = 1'b1;
    dbg_rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < KNOWN_CYCLES; cycle++) begin
      cycles(1);
      check_controls($sformatf("%0d cycles after reset", cycle + 1));
    end
    unknown_data = 0;
    for (int bit_index = 0; bit_index < DATA_BITS; bit_index++) begin
      if ($isunknown(data_outputs[bit_index])) unknown_data++;
    end
    $display("gl: %0d control outputs known for %0d cycles after reset, %0d data output bits unknown",
             CONTROLS, KNOWN_CYCLES, unknown_data);
    for (int bit_index = 0; bit_index < QUALIFIERS; bit_index++) begin
      if (idle_unknown[bit_index] != 0) begin
        $display("gl: %s unknown in %0d idle cycles, with no transfer valid", qualifier_names[bit_index],
                 idle_unknown[bit_index]);
      end
    end

    if (test == "program") run_program();
    else if (test != "reset") fail({"unknown test ", test});

    if (errors == 0) begin
      $display("gl: TEST PASSED");
    end else begin
      $error("gl: TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
