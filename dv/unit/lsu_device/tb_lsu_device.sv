// Device port testbench

module tb_lsu_device;

  import cor_pkg::*;

  localparam int unsigned NUM_MEM = 2;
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
  logic entry_wait = 1'b0;
  commit_t commit = '0;
  logic trap = 1'b0;
  logic stall;
  logic [NUM_MEM-1:0] cut;
  logic [NUM_MEM-1:0] cut_leaving;
  logic bus_wait;
  logic hold_irq;
  logic write_err;
  word_t write_err_addr;
  logic lost;

  // Head of the store buffer: older TCM entries and committed device stores in order
  typedef struct {
    bit    device;
    cw32_t addr_cw;
    cw32_t data_cw;
  } entry_t;

  entry_t buffer[$];
  logic sb_empty;
  logic head_valid;
  cw32_t head_addr;
  cw32_t head_data;
  logic head_pop;
  int unsigned tcm_drains = 0;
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
      .NUM_MEM  (NUM_MEM),
      .NUM_SLOTS(8)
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
      .step_i             (1'b1),
      .ex2_exc_slots_i    (exc_slots),
      .older_clear_i      (older_clear),
      .entry_wait_i       (entry_wait),
      .sb_empty_i         (sb_empty),
      .head_valid_i       (head_valid),
      .head_addr_i        (head_addr),
      .head_data_i        (head_data),
      .head_size_i        (SIZE_W),
      .head_machine_i     (1'b1),
      .head_pop_o         (head_pop),
      .commit_i           (commit),
      .trap_i             (trap),
      .ex2_device_o       (dev_main),
      .ex2_shadow_device_o(dev_shadow),
      .ex2_rsp_o          (rsp),
      .ex2_shadow_rsp_o   (shadow_rsp),
      .stall_o            (stall),
      .ex2_cut_o          (cut),
      .bus_wait_o         (bus_wait),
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
  logic next_read_err = 1'b0;
  bit store_open = 1'b0;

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
        ld_err  = next_read_err;
        ld_data = cor_secded_pkg::secded39_encode(value);
        @(posedge clk);
        #1;
        ld_done = 1'b0;
        ld_err  = 1'b0;
      end
    end
  end

  initial begin
    forever begin
      @(negedge clk);
      if (st_valid && st_ready) begin
        writes++;
        store_open = 1'b1;
        last_write_addr = st_addr;
        last_write_data = st_data;
        repeat (3) @(posedge clk);
        #1;
        st_done = 1'b1;
        st_err  = next_write_err;
        @(posedge clk);
        #1 st_done = 1'b0;
        store_open = 1'b0;
      end
    end
  end

  // Store-buffer head: a TCM entry drains after a few cycles, a device store waits for its pop
  int unsigned bus_events = 0;
  int unsigned write_event = 0;
  int unsigned read_event = 0;

  function automatic void offer();
    sb_empty   = buffer.size() == 0;
    head_valid = 1'b0;
    head_addr  = '0;
    head_data  = '0;
    if (buffer.size() != 0 && buffer[0].device) begin
      head_valid = 1'b1;
      head_addr  = buffer[0].addr_cw;
      head_data  = buffer[0].data_cw;
    end
  endfunction

  initial begin
    int unsigned age;
    bit pop;
    age = 0;
    offer();
    forever begin
      @(negedge clk);
      pop = head_pop;
      if (st_valid && st_ready) begin
        bus_events++;
        write_event = bus_events;
      end
      if (ld_valid && ld_ready) begin
        bus_events++;
        read_event = bus_events;
      end
      @(posedge clk);
      #1;
      if (pop) begin
        void'(buffer.pop_front());
        age = 0;
      end else if (buffer.size() != 0 && !buffer[0].device) begin
        age++;
        if (age == 6) begin
          void'(buffer.pop_front());
          tcm_drains++;
          age = 0;
        end
      end
      offer();
    end
  end

  // Push right after an edge, as the buffer would, so the samplers see every handshake
  task automatic push_device(word_t addr, word_t data, cw32_t addr_flip, cw32_t data_flip);
    entry_t entry;
    @(posedge clk);
    #1;
    entry.device  = 1'b1;
    entry.addr_cw = cor_secded_pkg::secded39_encode(addr) ^ addr_flip;
    entry.data_cw = cor_secded_pkg::secded39_encode(data) ^ data_flip;
    buffer.push_back(entry);
    offer();
  endtask

  task automatic push_tcm();
    entry_t entry;
    @(posedge clk);
    #1;
    entry.device  = 1'b0;
    entry.addr_cw = '0;
    entry.data_cw = '0;
    buffer.push_back(entry);
    offer();
  endtask

  // Wait until the buffer is empty and the last write has its response
  task automatic wait_idle(int unsigned limit);
    repeat (limit) begin
      if (buffer.size() == 0 && !store_open) break;
      @(posedge clk);
    end
    #1;
  endtask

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

  // Returns the EX2 response of port 0 in the cycle the group leaves, and sets cut_leaving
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
    cut_leaving = cut;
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
    check(!bus_wait, "the port reports a bus wait with its response already held");
    run_group(access (1'b1, FIFO, 0, '0), '0, '0, got, shadow_got);
    check(reads == 1 && got.word == 32'h1234_5678, "a replay of the same load read the bus again");

    $display("phase: a flipped tag bit is corrected and the replay still reuses the response");
    u_dut.tag_cw_q[37] = !u_dut.tag_cw_q[37];
    run_group(access (1'b1, FIFO, 0, '0), '0, '0, got, shadow_got);
    check(reads == 1 && got.word == 32'h1234_5678,
          "a replay after a tag flip read the device again or got the wrong word");
    u_dut.tag_cw_q[3] = !u_dut.tag_cw_q[3];
    @(posedge clk);
    #1;
    commit_load(0);
    check(!hold_irq, "interrupts still held after the load committed");

    $display("phase: a double tag error drops the held response");
    run_group(access (1'b1, FIFO, 0, '0), '0, '0, got, shadow_got);
    check(reads == 2 && pops == 2 && got.word == 32'h1234_5679, "second load not read once");
    u_dut.tag_cw_q[1:0] = ~u_dut.tag_cw_q[1:0];
    @(posedge clk);
    #1;
    check(!hold_irq, "a held response with a double tag error was kept");

    $display("phase: shadow address disagrees");
    run_group(access (1'b1, FIFO, 0, '0), '0, 32'h100, got, shadow_got);
    check(reads == 2, "a load with a disagreeing shadow address reached the bus");
    check(got.exc_valid && got.exc_cause == EXC_DEVICE_RETRY && shadow_got.exc_valid,
          "a disagreeing load did not leave with the retry cause");
    run_group(access (1'b1, FIFO, 0, '0), '0, '0, got, shadow_got);
    check(reads == 3 && pops == 3 && got.word == 32'h1234_567a,
          "the replay of the disagreeing load did not read the FIFO exactly once");
    commit_load(0);

    $display("phase: operand ECC flag and older exception keep the load off the bus");
    ecc = 1'b1;
    run_group(access (1'b1, FIFO, 0, '0), '0, '0, got, shadow_got);
    ecc = 1'b0;
    check(reads == 3 && got.exc_cause == EXC_DEVICE_RETRY, "a load with an ECC flag issued");
    exc_slots = 8'b0000_0001;
    run_group('0, access (1'b1, FIFO, 1, '0), '0, got, shadow_got);
    exc_slots = '0;
    check(reads == 3, "a load behind an older exception issued");
    check(cut_leaving == '0,
          "a load deferred behind an older exception flagged the end of its pass");

    $display("phase: older store of the same group defers the load");
    run_group(access (1'b0, RAM, 0, 32'hcafe_f00d), access (1'b1, FIFO, 1, '0), '0, got,
              shadow_got);
    check(reads == 3, "a load behind a store of its own group issued");
    check(cut_leaving == '0, "a load deferred behind an older store flagged the end of its pass");

    $display("phase: device stores leave in order, one on the bus at a time");
    push_device(RAM, 32'hcafe_f00d, '0, '0);
    push_device(RAM + 4, 32'h1111_2222, '0, '0);
    repeat (2) @(posedge clk);
    check(writes == 1 && last_write_addr == RAM && last_write_data == 32'hcafe_f00d, $sformatf(
          "first store wrote %h to %h", last_write_data, last_write_addr));
    wait_idle(20);
    check(writes == 2 && last_write_addr == RAM + 4 && last_write_data == 32'h1111_2222, $sformatf(
          "second store wrote %h to %h", last_write_data, last_write_addr));

    $display("phase: a write error reports the store address despite a flipped record bit");
    next_write_err = 1'b1;
    push_device(RAM + 8, 32'h3333_4444, '0, '0);
    while (!store_open) @(posedge clk);
    check(bus_wait, "the port reports no bus wait while a store waits for its response");
    #1 u_dut.out_addr_q[6] = !u_dut.out_addr_q[6];
    begin
      bit seen;
      seen = 1'b0;
      repeat (10) begin
        @(negedge clk);
        if (write_err) begin
          seen = 1'b1;
          check(write_err_addr == RAM + 8, $sformatf(
                "write error reported at %h, store was at %h", write_err_addr, RAM + 8));
        end
      end
      check(seen && writes == 3, "a write error response was not reported");
    end
    next_write_err = 1'b0;

    $display("phase: a corrected head goes out clean, an uncorrectable one is dropped");
    push_device(RAM + 12, 32'h5555_6666, '0, cw32_t'(1) << 9);
    wait_idle(20);
    check(writes == 4 && last_write_data == 32'h5555_6666, $sformatf(
          "corrected store wrote %h", last_write_data));
    push_device(RAM + 16, 32'h7777_8888, '0, cw32_t'(3) << 20);
    begin
      bit seen;
      seen = 1'b0;
      repeat (6) begin
        @(negedge clk);
        if (lost) seen = 1'b1;
      end
      check(seen && writes == 4 && buffer.size() == 0,
            "an uncorrectable device store was not dropped without a bus access");
    end

    $display("phase: a load waits for older TCM stores and for the last write response");
    push_tcm();
    push_device(RAM + 20, 32'h9999_aaaa, '0, '0);
    fork
      run_group(access (1'b1, FIFO, 0, '0), '0, '0, got, shadow_got);
      begin
        repeat (3) @(posedge clk);
        check(reads == 3 && writes == 4, "the load or the store passed an older TCM entry");
      end
    join
    check(reads == 4 && writes == 5 && tcm_drains == 1, "the load or the store did not go out");
    check(read_event > write_event, "the load reached the bus before the older device store");
    check(got.word == 32'h1234_567b, $sformatf("load behind stores returned %h", got.word));
    #1 trap = 1'b1;
    @(posedge clk);
    #1 trap = 1'b0;
    check(!hold_irq, "a trap did not drop the held response");

    $display("phase: the next pass of a load reads the bus again once the last pass commits");
    run_group(access (1'b1, FIFO, 0, '0), '0, '0, got, shadow_got);
    check(reads == 5 && got.word == 32'h1234_567c, "first pass not read once");
    older_clear = 1'b0;
    fork
      run_group(access (1'b1, FIFO, 0, '0), '0, '0, got, shadow_got);
      begin
        repeat (3) @(posedge clk);
        check(reads == 5 && stall,
              "the next pass did not wait for its older pass to commit");
        commit_load(0);
        older_clear = 1'b1;
      end
    join
    check(reads == 6 && pops == 6 && got.word == 32'h1234_567d, $sformatf(
          "next pass read %0d times in all and returned %h", reads, got.word));
    commit_load(0);
    check(!hold_irq, "the next pass left its response held after its commit");

    $display("phase: a load not yet on the bus gives way to a waiting interrupt or halt");
    entry_wait  = 1'b1;
    older_clear = 1'b0;
    fork
      run_group(access (1'b1, FIFO, 0, '0), '0, '0, got, shadow_got);
      begin
        repeat (3) @(posedge clk);
        check(stall, "a load behind an older group did not wait for it");
        #1 older_clear = 1'b1;
      end
    join
    check(reads == 6, "a load issued while an entry waited");
    check(got.exc_valid && got.exc_cause == EXC_DEVICE_RETRY && shadow_got.exc_valid
          && shadow_got.exc_cause == EXC_DEVICE_RETRY,
          "a load that gave way did not leave with the retry cause");
    check(cut_leaving == 2'b01, "a load that gave way did not flag the end of its pass");
    check(!hold_irq, "a load that gave way held the entry off");
    entry_wait = 1'b0;
    run_group(access (1'b1, FIFO, 0, '0), '0, '0, got, shadow_got);
    check(reads == 7 && pops == 7 && got.word == 32'h1234_567e && !got.exc_valid,
          "the load did not read the FIFO once after the entry");
    check(cut_leaving == '0, "a load with a clean response flagged the end of its pass");
    commit_load(0);

    $display("phase: a load on the bus keeps its read when a request arrives");
    fork
      run_group(access (1'b1, FIFO, 0, '0), '0, '0, got, shadow_got);
      begin
        while (reads != 8) @(posedge clk);
        #1 entry_wait = 1'b1;
      end
    join
    check(reads == 8 && got.word == 32'h1234_567f && !got.exc_valid,
          "a load on the bus did not return its response");
    check(hold_irq, "the entry was not held off behind a load on the bus");
    run_group(access (1'b1, FIFO, 0, '0), '0, '0, got, shadow_got);
    check(reads == 8 && got.word == 32'h1234_567f && !got.exc_valid,
          "a replay under a waiting entry did not reuse the held response");
    commit_load(0);
    check(!hold_irq, "the entry still held off after the load committed");
    entry_wait = 1'b0;

    $display("phase: a load that gives way ends its pass unless its group is withheld");
    entry_wait = 1'b1;
    ecc = 1'b1;
    run_group(access (1'b1, FIFO, 0, '0), '0, '0, got, shadow_got);
    ecc = 1'b0;
    check(reads == 8 && got.exc_valid && cut_leaving == '0,
          "a load of a group with an ECC flag flagged the end of its pass");
    run_group(access (1'b1, FIFO, 0, '0), '0, 32'h100, got, shadow_got);
    check(reads == 8 && got.exc_valid && cut_leaving == '0,
          "a load with a disagreeing shadow address flagged the end of its pass");
    run_group('0, access (1'b1, FIFO, 1, '0), '0, got, shadow_got);
    check(reads == 8 && cut_leaving == 2'b10, $sformatf(
          "a slot-1 load that gave way flagged ports %b", cut_leaving));
    entry_wait = 1'b0;

    $display("phase: a load whose response is an error ends its pass unless withheld");
    next_read_err = 1'b1;
    run_group(access (1'b1, FIFO, 0, '0), '0, '0, got, shadow_got);
    next_read_err = 1'b0;
    check(reads == 9 && got.exc_valid && got.exc_cause == EXC_LOAD_ACCESS && shadow_got.exc_valid,
          "an error response did not leave as a load access fault");
    check(cut_leaving == 2'b01, "a load with an error response did not flag the end of its pass");
    ecc = 1'b1;
    run_group(access (1'b1, FIFO, 0, '0), '0, '0, got, shadow_got);
    ecc = 1'b0;
    check(reads == 9 && got.exc_valid && got.exc_cause == EXC_LOAD_ACCESS && cut_leaving == '0,
          "a held error response flagged the end of the pass of a group with an ECC flag");
    run_group(access (1'b1, FIFO, 0, '0), '0, 32'h100, got, shadow_got);
    check(reads == 9 && got.exc_valid && cut_leaving == '0,
          "a held error response flagged the end of the pass of a disagreeing load");
    run_group(access (1'b1, FIFO, 0, '0), '0, '0, got, shadow_got);
    check(reads == 9 && got.exc_valid && cut_leaving == 2'b01,
          "the replay of a load with a held error response did not flag the end of its pass");
    #1 trap = 1'b1;
    @(posedge clk);
    #1 trap = 1'b0;
    check(!hold_irq, "the trap did not drop the held error response");

    repeat (5) @(posedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
