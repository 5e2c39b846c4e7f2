// AXI master testbench

module tb_axi_master;

  import cor_pkg::*;
  import cor_bus_pkg::*;

  localparam int unsigned ID_W = 4;
  localparam int unsigned REQUESTS = 3000;
  localparam int unsigned WATCHDOG = 400000;
  localparam word_t FIFO_ADDR = 32'h4000_0010;

  logic clk = 1'b0;
  logic bus_rst_n = 1'b0;
  logic core_rst_n = 1'b0;
  always #5 clk = !clk;

  int unsigned errors = 0;

  task automatic check(bit ok, string what);
    if (!ok) begin
      $error("%s", what);
      errors++;
    end
  endtask

  // Core side
  logic ld_valid = 1'b0, ld_ready, ld_done, ld_err;
  word_t ld_addr = '0;
  mem_size_e ld_size = SIZE_W;
  cw32_t ld_data;
  logic st_valid = 1'b0, st_ready, st_done, st_err;
  word_t st_addr = '0, st_data = '0;
  mem_size_e st_size = SIZE_W;
  logic rf_valid = 1'b0, rf_ready, rf_beat, rf_last, rf_err;
  word_t rf_addr = '0;
  logic [127:0] rf_data;

  // Port
  logic [ID_W-1:0] awid, arid, bid = '0, rid = '0;
  word_t awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize, awprot, arprot;
  logic [1:0] awburst, arburst, bresp = '0, rresp = '0;
  logic [3:0] awcache, arcache;
  logic awvalid, wvalid, wlast, bready, arvalid, rready;
  logic awready = 1'b0, wready = 1'b0, bvalid = 1'b0, arready = 1'b0, rvalid = 1'b0, rlast = 1'b0;
  logic [127:0] wdata, rdata = '0;
  logic [15:0] wstrb;

  // Synchronize both resets as the top level does, so each pin leads its domain's reset. The
  // synchronizer flops start unknown, so the first reset also reaches the master directly.
  logic bus_rst_sync_n, bus_block, core_rst_sync_n, core_block;
  logic bus_sync_n, core_sync_n;
  logic bus_down;
  logic powered = 1'b0;

  cor_rst_sync u_bus_rst_sync (
      .clk_i  (clk),
      .rst_ni (bus_rst_n),
      .rst_no (bus_sync_n),
      .block_o(bus_block)
  );

  cor_rst_sync u_core_rst_sync (
      .clk_i  (clk),
      .rst_ni (core_rst_n),
      .rst_no (core_sync_n),
      .block_o(core_block)
  );

  assign bus_rst_sync_n = bus_sync_n && powered;
  assign core_rst_sync_n = core_sync_n && powered;

  assign bus_down = bus_block || !bus_rst_sync_n;

  cor_axi_master #(
      .ID_W(ID_W)
  ) u_master (
      .clk_i         (clk),
      .bus_rst_ni    (bus_rst_sync_n),
      .raw_bus_rst_ni(bus_rst_n),
      .core_rst_ni   (core_rst_sync_n),
      .bus_block_i   (bus_block),
      .core_block_i  (core_block),
      .ld_valid_i    (ld_valid),
      .ld_addr_i     (ld_addr),
      .ld_size_i     (ld_size),
      .ld_machine_i  (1'b1),
      .ld_ready_o    (ld_ready),
      .ld_done_o     (ld_done),
      .ld_data_o     (ld_data),
      .ld_err_o      (ld_err),
      .st_valid_i    (st_valid),
      .st_addr_i     (st_addr),
      .st_data_i     (st_data),
      .st_size_i     (st_size),
      .st_machine_i  (1'b1),
      .st_ready_o    (st_ready),
      .st_done_o     (st_done),
      .st_err_o      (st_err),
      .rf_valid_i    (rf_valid),
      .rf_addr_i     (rf_addr),
      .rf_ready_o    (rf_ready),
      .rf_beat_o     (rf_beat),
      .rf_data_o     (rf_data),
      .rf_last_o     (rf_last),
      .rf_err_o      (rf_err),
      .awid_o        (awid),
      .awaddr_o      (awaddr),
      .awlen_o       (awlen),
      .awsize_o      (awsize),
      .awburst_o     (awburst),
      .awcache_o     (awcache),
      .awprot_o      (awprot),
      .awvalid_o     (awvalid),
      .awready_i     (awready),
      .wdata_o       (wdata),
      .wstrb_o       (wstrb),
      .wlast_o       (wlast),
      .wvalid_o      (wvalid),
      .wready_i      (wready),
      .bid_i         (bid),
      .bresp_i       (bresp),
      .bvalid_i      (bvalid),
      .bready_o      (bready),
      .arid_o        (arid),
      .araddr_o      (araddr),
      .arlen_o       (arlen),
      .arsize_o      (arsize),
      .arburst_o     (arburst),
      .arcache_o     (arcache),
      .arprot_o      (arprot),
      .arvalid_o     (arvalid),
      .arready_i     (arready),
      .rid_i         (rid),
      .rdata_i       (rdata),
      .rresp_i       (rresp),
      .rlast_i       (rlast),
      .rvalid_i      (rvalid),
      .rready_o      (rready)
  );

  // Device model: a receive FIFO whose read pops, plain registers elsewhere, random delays and
  // errors. It answers in the order it took the requests, per ID.
  typedef struct {
    logic [ID_W-1:0] id;
    word_t addr;
    int beats;
  } read_t;

  read_t reads[$];
  logic [ID_W-1:0] writes[$];
  word_t device_mem[word_t];
  int unsigned fifo_next = 1;
  int unsigned fifo_pops = 0;
  int unsigned aw_seen = 0, w_seen = 0;
  int unsigned error_percent = 5;
  logic device_reset = 1'b0;
  logic hold_aw = 1'b0;

  function automatic logic [127:0] line_word(word_t addr, int beat);
    logic [127:0] value;
    for (int k = 0; k < 4; k++) value[32*k+:32] = addr ^ word_t'(beat * 16 + k * 4) ^ 32'h5a5a_0000;
    return value;
  endfunction

  always @(posedge clk) begin
    if (device_reset) begin
      reads.delete();
      writes.delete();
      aw_seen <= 0;
      w_seen  <= 0;
      arready <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      rvalid  <= 1'b0;
      bvalid  <= 1'b0;
    end else begin
      arready <= $urandom_range(0, 2) != 0;
      awready <= !hold_aw && $urandom_range(0, 2) != 0;
      wready  <= $urandom_range(0, 2) != 0;
      if (arvalid && arready) begin
        reads.push_back('{id: arid, addr: araddr, beats: int'(arlen) + 1});
        check(arlen == ((arid == 0) ? 8'd3 : 8'd0) && arburst == BURST_INCR, "bad AR burst");
        check(arsize == ((arid == 0) ? 3'd4 : 3'd2), $sformatf(
              "AR size %0d for ID %0d", arsize, arid));
      end
      if (awvalid && awready) begin
        aw_seen <= aw_seen + 1;
        check(awlen == 8'd0 && awburst == BURST_INCR, "bad AW burst");
        check(awsize == 3'd2, $sformatf("AW size %0d for a word store", awsize));
      end
      if (wvalid && wready) begin
        w_seen <= w_seen + 1;
        check(wlast, "device write without WLAST");
        for (int b = 0; b < 16; b++) begin
          if (wstrb[b]) begin
            word_t a;
            a = (awaddr & ~word_t'(15)) + word_t'(b);
            device_mem[a&~word_t'(3)][8*(a%4)+:8] = wdata[8*b+:8];
          end
        end
        writes.push_back(awid);
      end

      // Read data, one beat at a time after a random wait
      if (rvalid && rready) begin
        rvalid <= 1'b0;
      end else if (!rvalid && reads.size() != 0 && $urandom_range(0, 3) == 0) begin
        read_t head;
        head = reads[0];
        rvalid <= 1'b1;
        rid    <= head.id;
        rresp  <= ($urandom_range(0, 99) < error_percent) ? RESP_SLVERR : RESP_OKAY;
        if (head.id == 0) begin
          rdata <= line_word(head.addr, 4 - head.beats);
        end else if (head.addr == FIFO_ADDR) begin
          rdata <= {4{word_t'(fifo_next)}};
          fifo_next++;
          fifo_pops++;
        end else begin
          rdata <= {4{device_mem.exists(head.addr & ~word_t'(3)) ?
                      device_mem[head.addr&~word_t'(3)] : 32'h0}};
        end
        rlast <= head.beats == 1;
        reads[0].beats--;
        if (reads[0].beats == 0) void'(reads.pop_front());
      end

      // Write responses once both address and data are in
      if (bvalid && bready) begin
        bvalid <= 1'b0;
      end else if (!bvalid && writes.size() != 0 && aw_seen > 0 && $urandom_range(0, 3) == 0) begin
        bvalid <= 1'b1;
        bid    <= writes.pop_front();
        bresp  <= ($urandom_range(0, 99) < error_percent) ? RESP_SLVERR : RESP_OKAY;
        aw_seen <= aw_seen - 1;
      end
    end
  end

  // Core-side scoreboard
  int unsigned ld_issued = 0, ld_answered = 0, st_issued = 0, st_answered = 0;
  int unsigned rf_issued = 0, rf_answered = 0, ld_errors = 0, st_errors = 0;
  int unsigned fifo_expected = 1;
  logic [1:0] ld_pending_fifo_q = '0;

  always @(posedge clk) begin
    if (ld_done) begin
      ld_answered++;
      if (ld_err) ld_errors++;
    end
    if (st_done) begin
      st_answered++;
      if (st_err) st_errors++;
    end
    if (rf_beat && rf_last) rf_answered++;
  end

  // Issue a random request and wait for its answer when it is a load or refill
  task automatic one_request();
    int kind = $urandom_range(0, 2);
    #1;
    if (kind == 0) begin
      bit fifo = $urandom_range(0, 1);
      ld_addr  = fifo ? FIFO_ADDR : 32'h4000_0100 + word_t'($urandom_range(0, 15) * 4);
      ld_size  = SIZE_W;
      ld_valid = 1'b1;
      do @(posedge clk); while (!ld_ready);
      ld_issued++;
      #1 ld_valid = 1'b0;
      while (!ld_done) @(posedge clk);
      if (!ld_err && bus_rst_n) begin
        cor_secded_pkg::secded32_res_t res = cor_secded_pkg::secded39_check(ld_data);
        check(!res.err && !res.fatal, "load response is not a clean codeword");
        if (fifo) begin
          check(res.data == fifo_expected, $sformatf(
                "FIFO read %0d, expected %0d", res.data, fifo_expected));
        end else begin
          word_t want = device_mem.exists(ld_addr) ? device_mem[ld_addr] : 32'h0;
          check(res.data == want, $sformatf(
                "device load %h read %h, expected %h", ld_addr, res.data, want));
        end
      end
      if (fifo) fifo_expected = fifo_next;
    end else if (kind == 1) begin
      st_addr  = 32'h4000_0100 + word_t'($urandom_range(0, 15) * 4);
      st_data  = $urandom;
      st_size  = SIZE_W;
      st_valid = 1'b1;
      do @(posedge clk); while (!st_ready);
      st_issued++;
      #1 st_valid = 1'b0;
      // Later loads of the address wait until the store is acknowledged
      while (!st_done) @(posedge clk);
    end else begin
      int beats = 0;
      rf_addr  = 32'h8000_0000 + word_t'($urandom_range(0, 255) * 64);
      rf_valid = 1'b1;
      do @(posedge clk); while (!rf_ready);
      rf_issued++;
      #1 rf_valid = 1'b0;
      do begin
        @(posedge clk);
        if (rf_beat) begin
          if (!rf_err && bus_rst_n) begin
            check(rf_data == line_word(rf_addr, beats), $sformatf("refill beat %0d wrong", beats));
          end
          beats++;
        end
      end while (!(rf_beat && rf_last));
    end
  endtask

  // Hand over a refill, a device load and a device store in the same cycle, each checked clean
  task automatic refill_once(output bit ok);
    word_t addr = 32'h8000_0000 + word_t'($urandom_range(0, 255) * 64);
    int beats = 0;
    ok = 1'b1;
    rf_addr = addr;
    rf_valid = 1'b1;
    do @(posedge clk); while (!rf_ready);
    #1 rf_valid = 1'b0;
    do begin
      @(posedge clk);
      if (rf_beat) begin
        if (rf_err || rf_data != line_word(addr, beats)) ok = 1'b0;
        beats++;
      end
    end while (!(rf_beat && rf_last));
    ok = ok && beats == 4;
  endtask

  task automatic load_once(output bit ok);
    int unsigned pops;
    int unsigned expected;
    cor_secded_pkg::secded32_res_t result;
    ld_addr  = FIFO_ADDR;
    ld_size  = SIZE_W;
    ld_valid = 1'b1;
    do @(posedge clk); while (!ld_ready);
    pops = fifo_pops;
    expected = fifo_next;
    #1 ld_valid = 1'b0;
    while (!ld_done) @(posedge clk);
    result = cor_secded_pkg::secded39_check(ld_data);
    ok = !ld_err && fifo_pops == pops + 1 && result.data == word_t'(expected);
    fifo_expected = fifo_next;
  endtask

  task automatic store_once(output bit ok);
    st_addr  = 32'h4000_0108;
    st_data  = $urandom;
    st_size  = SIZE_W;
    st_valid = 1'b1;
    do @(posedge clk); while (!st_ready);
    #1 st_valid = 1'b0;
    while (!st_done) @(posedge clk);
    ok = !st_err && device_mem[st_addr] == st_data;
  endtask

  task automatic all_three(string after);
    bit rf_ok, ld_ok, st_ok;
    fork
      refill_once(rf_ok);
      load_once(ld_ok);
      store_once(st_ok);
    join
    check(rf_ok, {"refill requested in the first cycle after the ", after, " failed"});
    check(ld_ok, {"load requested in the first cycle after the ", after, " failed"});
    check(st_ok, {"store requested in the first cycle after the ", after, " failed"});
  endtask

  // Hand the master a refill, a device load and a device store, and leave them outstanding
  task automatic start_all(output word_t refill_addr);
    #1;
    refill_addr = 32'h8000_0000 + word_t'($urandom_range(0, 255) * 64);
    rf_addr = refill_addr;
    rf_valid = 1'b1;
    do @(posedge clk); while (!rf_ready);
    #1 rf_valid = 1'b0;
    ld_addr  = FIFO_ADDR;
    ld_size  = SIZE_W;
    ld_valid = 1'b1;
    do @(posedge clk); while (!ld_ready);
    #1 ld_valid = 1'b0;
    st_addr  = 32'h4000_0104;
    st_data  = 32'h600d_f00d;
    st_size  = SIZE_W;
    st_valid = 1'b1;
    do @(posedge clk); while (!st_ready);
    #1 st_valid = 1'b0;
  endtask

  // A refill, a device load and a device store outstanding at a bus reset all end in errors,
  // and a load in the first cycle after the reset goes out normally. A request that the device
  // answers before the block reaches the master ends normally.
  task automatic bus_reset_all();
    word_t refill_addr;
    int unsigned loads, stores, refills, clean_late, store_errors;
    hold_aw = 1'b1;
    start_all(refill_addr);
    check(awvalid, "store not waiting on the write address channel");
    loads = 0;
    stores = 0;
    refills = 0;
    clean_late = 0;
    store_errors = 0;
    bus_rst_n = 1'b0;
    device_reset = 1'b1;
    #1;
    check(!arvalid && !awvalid && !wvalid, "master valid high after the bus reset pin fell");
    for (int n = 0; n < 5; n++) begin
      @(posedge clk);
      loads += ld_done;
      stores += st_done;
      store_errors += st_done && st_err;
      refills += rf_beat && rf_last;
      clean_late += bus_down && ((ld_done && !ld_err) || (st_done && !st_err)
                                 || (rf_beat && !rf_err));
      #1;
      check(!arvalid && !awvalid && !wvalid, "master valid high during the bus reset");
      check(!bus_down || !(ld_ready || st_ready || rf_ready),
            "master took a request during the bus reset");
    end
    check(loads == 1 && stores == 1 && refills == 1, $sformatf(
          "bus reset answered %0d loads, %0d stores, %0d refills, expected one each",
          loads,
          stores,
          refills
          ));
    check(clean_late == 0, "a request answered after the bus block had no error");
    check(store_errors == 1, "store cut on the write address channel not answered with an error");
    device_reset = 1'b0;
    hold_aw = 1'b0;

    // Requests in the first cycle after the reset ends
    bus_rst_n = 1'b1;
    all_three("bus reset");
    $display("bus reset: refill, load and store answered with errors, the next three clean");
  endtask

  // After a core reset with all three outstanding, the master drops their responses and takes
  // a request made in the first cycle after the reset only once they have returned
  task automatic core_reset_all();
    word_t refill_addr;
    int unsigned answered;
    int unsigned waited;
    start_all(refill_addr);
    core_rst_n = 1'b0;
    repeat (4) @(posedge clk);
    answered = ld_answered + st_answered + rf_answered;
    #1;
    core_rst_n = 1'b1;
    waited = 0;
    fork
      all_three("core reset");
      do begin
        @(posedge clk);
        waited++;
        if (rf_ready || ld_ready || st_ready) begin
          check(reads.size() == 0 && writes.size() == 0 && !rvalid && !bvalid,
                "master took a request before the old ones returned");
          check(ld_answered + st_answered + rf_answered == answered,
                "the core saw a response from before its reset");
        end
      end while (!(rf_ready || ld_ready || st_ready));
    join
    $display("core reset: old responses dropped, first request taken after %0d cycles", waited);
  endtask

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog expired");
  end

  initial begin
    repeat (4) @(posedge clk);
    #1;
    bus_rst_n  = 1'b1;
    core_rst_n = 1'b1;
    powered    = 1'b1;

    $display("phase: random loads, stores and refills with errors");
    for (int n = 0; n < REQUESTS; n++) one_request();
    repeat (2) @(posedge clk);
    check(ld_answered == ld_issued && st_answered == st_issued && rf_answered == rf_issued,
          $sformatf(
          "answers: loads %0d of %0d, stores %0d of %0d, refills %0d of %0d",
          ld_answered,
          ld_issued,
          st_answered,
          st_issued,
          rf_answered,
          rf_issued
          ));
    check(fifo_pops == fifo_next - 1, "FIFO count mismatch");
    $display("loads %0d (%0d errors), stores %0d (%0d errors), refills %0d", ld_issued, ld_errors,
             st_issued, st_errors, rf_issued);

    $display("phase: bus reset with a load outstanding");
    error_percent = 0;
    #1;
    ld_addr  = FIFO_ADDR;
    ld_valid = 1'b1;
    do @(posedge clk); while (!ld_ready);
    #1 ld_valid = 1'b0;
    bus_rst_n = 1'b0;
    device_reset = 1'b1;
    do @(posedge clk); while (!ld_done);
    check(ld_err || !bus_down, "load outstanding at a bus reset answered without an error");
    repeat (3) @(posedge clk);
    #1;
    bus_rst_n = 1'b1;
    device_reset = 1'b0;
    fifo_expected = fifo_next;
    one_request();

    $display("phase: core reset with a load outstanding");
    #1;
    ld_addr  = FIFO_ADDR;
    ld_valid = 1'b1;
    do @(posedge clk); while (!ld_ready);
    #1;
    ld_valid   = 1'b0;
    core_rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 core_rst_n = 1'b1;
    // Nothing new issues until the old response is back, and the core never sees it
    begin
      int unsigned answered;
      answered = ld_answered;
      for (int n = 0; n < 40; n++) begin
        check(!ld_ready || (reads.size() == 0 && !rvalid),
              "master took a request before the old one returned");
        @(posedge clk);
        #1;
      end
      check(ld_answered == answered, "the core saw a response from before its reset");
    end
    fifo_expected = fifo_next;
    for (int n = 0; n < 50; n++) one_request();

    $display("phase: bus reset with a refill, a load and a store outstanding");
    bus_reset_all();
    for (int n = 0; n < 20; n++) one_request();

    $display("phase: core reset with a refill, a load and a store outstanding");
    core_reset_all();
    for (int n = 0; n < 50; n++) one_request();

    repeat (5) @(posedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
