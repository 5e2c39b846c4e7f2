// Device port testbench

module tb_lsu_device;

  import cor_pkg::*;

  localparam int unsigned NUM_MEM = 2;
  localparam int unsigned SB_ENTRIES = 16;
  localparam word_t FIFO = 32'h8001_0000;
  localparam word_t RAM = 32'h8000_0100;
  localparam word_t PC = 32'h0000_0460;
  localparam int unsigned WATCHDOG = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  int unsigned errors = 0;

  task automatic check(bit ok, string what);
    if (!ok) begin
      $error("%s", what);
      errors++;
    end
  endtask

  // Pipeline side
  mem_req_t [NUM_MEM-1:0] req = '0;
  mem_req_t [NUM_MEM-1:0] shadow_req = '0;
  word_t [NUM_MEM-1:0] pc = '0;
  logic ecc = 1'b0;
  logic leave = 1'b0;
  logic kill = 1'b0;
  logic [MAX_SLOTS-1:0] exc_slots = '0;
  logic older_clear = 1'b1;
  logic [SB_ENTRIES-1:0] sb_valid = '0;
  logic [NUM_MEM-1:0] commit_st = '0;
  logic flush = 1'b0;
  commit_t commit = '0;
  logic trap = 1'b0;
  logic stall;
  logic empty;
  logic hold_irq;
  logic write_err;
  word_t write_err_addr;
  logic drain_block;
  logic lost;
  logic [NUM_MEM-1:0] dev_main;
  logic [NUM_MEM-1:0] dev_shadow;
  mem_rsp_t [NUM_MEM-1:0] rsp;
  mem_rsp_t [NUM_MEM-1:0] shadow_rsp;

  // Master side
  logic ld_valid, ld_machine, st_valid, st_machine;
  word_t ld_addr, st_addr, st_data;
  mem_size_e ld_size, st_size;
  logic ld_ready = 1'b1, ld_done = 1'b0, ld_err = 1'b0;
  cw32_t ld_data = '0;
  logic st_ready = 1'b1, st_done = 1'b0, st_err = 1'b0;

  cor_lsu_device #(
      .NUM_MEM   (NUM_MEM),
      .NUM_SLOTS (8),
      .SB_ENTRIES(SB_ENTRIES)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .ex1_req_i          (req),
      .ex1_shadow_req_i   (shadow_req),
      .ex1_pc_i           (pc),
      .ex1_ecc_i          (ecc),
      .ex1_leave_i        (leave),
      .hold_ex2_i         (stall),
      .kill_ex2_i         (kill),
      .machine_i          (1'b1),
      .ex2_exc_slots_i    (exc_slots),
      .older_clear_i      (older_clear),
      .sb_valid_i         (sb_valid),
      .sb_tail_i          ('0),
      .sb_alloc_i         ('0),
      .sb_drain_block_o   (drain_block),
      .commit_st_i        (commit_st),
      .flush_i            (flush),
      .commit_i           (commit),
      .trap_i             (trap),
      .ex2_device_o       (dev_main),
      .ex2_shadow_device_o(dev_shadow),
      .ex2_rsp_o          (rsp),
      .ex2_shadow_rsp_o   (shadow_rsp),
      .stall_o            (stall),
      .empty_o            (empty),
      .hold_irq_o         (hold_irq),
      .write_err_o        (write_err),
      .write_err_addr_o   (write_err_addr),
      .lost_o             (lost),
      .ld_valid_o         (ld_valid),
      .ld_addr_o          (ld_addr),
      .ld_size_o          (ld_size),
      .ld_machine_o       (ld_machine),
      .ld_ready_i         (ld_ready),
      .ld_done_i          (ld_done),
      .ld_data_i          (ld_data),
      .ld_err_i           (ld_err),
      .st_valid_o         (st_valid),
      .st_addr_o          (st_addr),
      .st_data_o          (st_data),
      .st_size_o          (st_size),
      .st_machine_o       (st_machine),
      .st_ready_i         (st_ready),
      .st_done_i          (st_done),
      .st_err_i           (st_err)
  );

  // Device: a FIFO that pops on every read taken, answered a few cycles later
  int unsigned pops = 0;
  int unsigned reads = 0;
  int unsigned writes = 0;
  word_t last_write_addr;
  word_t last_write_data;
  logic next_write_err = 1'b0;

  // Sample each handshake before its edge, so the port's own update cannot hide it
  initial begin
    forever begin
      @(negedge clk);
      if (ld_valid && ld_ready) begin
        word_t value;
        reads++;
        value = (ld_addr == FIFO) ? 32'h1234_5678 + pops : ld_addr ^ 32'h5a5a_5a5a;
        if (ld_addr == FIFO) pops++;
        repeat (4) @(posedge clk);
        #1;
        ld_done = 1'b1;
        ld_data = cor_secded_pkg::secded39_encode(value);
        @(posedge clk);
        #1 ld_done = 1'b0;
      end
    end
  end

  initial begin
    forever begin
      @(negedge clk);
      if (st_valid && st_ready) begin
        writes++;
        last_write_addr = st_addr;
        last_write_data = st_data;
        repeat (3) @(posedge clk);
        #1;
        st_done = 1'b1;
        st_err  = next_write_err;
        @(posedge clk);
        #1 st_done = 1'b0;
      end
    end
  end

  // Put one group through EX1 and EX2: slot 0 and 1 requests, the shadow copy optionally wrong
  function automatic mem_req_t access (bit load, word_t addr, slot_t slot, word_t data);
    mem_req_t r;
    r = '0;
    r.valid = 1'b1;
    r.load = load;
    r.store = !load;
    r.size = SIZE_W;
    r.addr = addr;
    r.slot = slot;
    r.st_data = data;
    return r;
  endfunction

  // Returns the EX2 response of port 0 in the cycle the group leaves
  task automatic run_group(mem_req_t r0, mem_req_t r1, word_t shadow_flip, output mem_rsp_t leaving,
                           output mem_rsp_t shadow_leaving);
    #1;
    req[0] = r0;
    req[1] = r1;
    shadow_req = req;
    shadow_req[0].addr = req[0].addr ^ shadow_flip;
    pc[0] = PC + word_t'({r0.slot, 2'b00});
    pc[1] = PC + word_t'({r1.slot, 2'b00});
    leave = 1'b1;
    @(posedge clk);
    #1;
    leave = 1'b0;
    req = '0;
    shadow_req = '0;
    while (stall) @(posedge clk);
    leaving = rsp[0];
    shadow_leaving = shadow_rsp[0];
    @(posedge clk);
    #1;
  endtask

  // Commit record of a load in slot 0
  task automatic commit_load(slot_t slot);
    #1;
    commit = '0;
    commit.valid = 1'b1;
    commit.bundle_pc = PC;
    commit.slot[slot].valid = 1'b1;
    commit.slot[slot].ld_en = 1'b1;
    @(posedge clk);
    #1 commit = '0;
  endtask

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog expired");
  end

  initial begin
    mem_rsp_t got;
    mem_rsp_t shadow_got;
    cor_secded_pkg::secded32_res_t res;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    $display("phase: device load issued once, held and dropped at commit");
    run_group(access (1'b1, FIFO, 0, '0), '0, '0, got, shadow_got);
    res = cor_secded_pkg::dtcm_check(got.bank_cw, FIFO[18:2]);
    check(reads == 1 && pops == 1, $sformatf("%0d reads for one device load", reads));
    check(got.valid && !got.exc_valid && got.word == 32'h1234_5678 && !res.err, $sformatf(
          "device load returned %h, error %0b", got.word, res.err));
    check(hold_irq, "interrupts not held while the response is held");
    run_group(access (1'b1, FIFO, 0, '0), '0, '0, got, shadow_got);
    check(reads == 1 && got.word == 32'h1234_5678, "a replay of the same load read the bus again");
    commit_load(0);
    check(!hold_irq, "interrupts still held after the load committed");

    $display("phase: shadow address disagrees");
    run_group(access (1'b1, FIFO, 0, '0), '0, 32'h100, got, shadow_got);
    check(reads == 1, "a load with a disagreeing shadow address reached the bus");
    check(got.exc_valid && got.exc_cause == EXC_DEVICE_RETRY && shadow_got.exc_valid,
          "a disagreeing load did not leave with the retry cause");
    run_group(access (1'b1, FIFO, 0, '0), '0, '0, got, shadow_got);
    check(reads == 2 && pops == 2 && got.word == 32'h1234_5679,
          "the replay of the disagreeing load did not read the FIFO exactly once");
    commit_load(0);

    $display("phase: operand ECC flag and older exception keep the load off the bus");
    ecc = 1'b1;
    run_group(access (1'b1, FIFO, 0, '0), '0, '0, got, shadow_got);
    ecc = 1'b0;
    check(reads == 2 && got.exc_cause == EXC_DEVICE_RETRY, "a load with an ECC flag issued");
    exc_slots = 8'b0000_0001;
    run_group('0, access (1'b1, FIFO, 1, '0), '0, got, shadow_got);
    exc_slots = '0;
    check(reads == 2, "a load behind an older exception issued");

    $display("phase: older store of the same group defers the load");
    run_group(access (1'b0, RAM, 0, 32'hcafe_f00d), access (1'b1, FIFO, 1, '0), '0, got,
              shadow_got);
    check(reads == 2, "a load behind a store of its own group issued");
    check(!empty, "the device store was not queued");

    $display("phase: device store drains after commit");
    #1 commit_st = 2'b01;
    @(posedge clk);
    #1 commit_st = '0;
    repeat (8) @(posedge clk);
    check(writes == 1 && last_write_addr == RAM && last_write_data == 32'hcafe_f00d, $sformatf(
          "store wrote %h to %h", last_write_data, last_write_addr));
    check(empty, "the store queue did not drain");

    $display("phase: a flush drops uncommitted stores and a write error is reported");
    run_group(access (1'b0, RAM + 4, 0, 32'h1111_2222), '0, '0, got, shadow_got);
    #1 flush = 1'b1;
    @(posedge clk);
    #1 flush = 1'b0;
    repeat (6) @(posedge clk);
    check(writes == 1 && empty, "a flushed store reached the bus");
    next_write_err = 1'b1;
    run_group(access (1'b0, RAM + 8, 0, 32'h3333_4444), '0, '0, got, shadow_got);
    #1 commit_st = 2'b01;
    @(posedge clk);
    #1 commit_st = '0;
    begin
      bit seen;
      seen = 1'b0;
      repeat (10) begin
        @(posedge clk);
        if (write_err) begin
          seen = 1'b1;
          check(write_err_addr == RAM + 8, $sformatf(
                "write error reported at %h, store was at %h", write_err_addr, RAM + 8));
        end
      end
      check(seen && writes == 2, "a write error response was not reported");
    end

    $display("phase: younger TCM drains wait for a queued device store");
    next_write_err = 1'b0;
    st_ready = 1'b0;
    run_group(access (1'b0, RAM + 12, 0, 32'h5555_6666), '0, '0, got, shadow_got);
    check(drain_block, "an uncommitted device store with no older entry let TCM drains pass");
    #1 commit_st = 2'b01;
    @(posedge clk);
    #1 commit_st = '0;
    repeat (4) @(posedge clk);
    check(st_valid && drain_block, "a committed device store did not hold younger drains back");
    #1 st_ready = 1'b1;
    @(posedge clk);
    #1;
    check(!drain_block, "drains still held after the device store was handed over");
    repeat (6) @(posedge clk);
    check(writes == 3 && empty, "the device store did not reach the bus");

    $display("phase: a device store waits for older TCM entries and lets them drain");
    sb_valid = 16'h0030;
    run_group(access (1'b0, RAM + 16, 0, 32'h7777_8888), '0, '0, got, shadow_got);
    #1 commit_st = 2'b01;
    @(posedge clk);
    #1 commit_st = '0;
    repeat (4) @(posedge clk);
    check(!st_valid && !drain_block, "a device store passed older TCM entries, or held them");
    #1 sb_valid = 16'h0020;
    repeat (3) @(posedge clk);
    check(!st_valid && !drain_block, "a device store went out with an older entry still valid");
    #1 sb_valid = 16'h0000;
    @(posedge clk);
    #1;
    check(drain_block, "drains younger than the device store were not held");
    repeat (8) @(posedge clk);
    check(writes == 4 && empty && !drain_block, "the device store did not drain after the buffer");

    $display("phase: a load waits for older stores to drain");
    next_write_err = 1'b0;
    sb_valid = 16'h0001;
    fork
      run_group(access (1'b1, FIFO, 0, '0), '0, '0, got, shadow_got);
      begin
        repeat (5) @(posedge clk);
        check(reads == 2, "a load issued with a store-buffer entry valid");
        #1 sb_valid = '0;
      end
    join
    check(reads == 3 && pops == 3, "the load did not issue after the buffer drained");
    #1 trap = 1'b1;
    @(posedge clk);
    #1 trap = 1'b0;
    check(!hold_irq, "a trap did not drop the held response");

    repeat (5) @(posedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
