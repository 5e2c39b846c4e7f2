// AXI slave testbench

module tb_axi_slave;

  import cor_pkg::*;
  import cor_bus_pkg::*;

  parameter int unsigned NUM_SLOTS = 8;
  parameter int unsigned ITCM_BYTES = 16 * 1024;
  parameter int unsigned DTCM_BYTES = 16 * 1024;
  parameter int unsigned ROUNDS = 12;
  parameter int unsigned BURSTS = 40;

  localparam int unsigned ID_W = 4;
  localparam int unsigned WATCHDOG = 2_000_000;
  localparam int unsigned DMA_WAIT_LIMIT = 24;
  // Lowest bit of the address in the slave's burst record, below it len, size, burst, count, tcm
  // and resp
  localparam int unsigned BURST_ADDR_LSB = 24;
  localparam int unsigned FLIP_RUNS = 400;
  localparam int unsigned FLIP_TARGETS = 20;
  localparam int unsigned FLIP_BOUND = 4000;

  import "DPI-C" context function int tb_axi_peek(
    input string tag,
    input int column,
    input int row,
    input int index,
    output longint unsigned codeword
  );
  import "DPI-C" context function int tb_axi_poke(
    input string tag,
    input int column,
    input int row,
    input int index,
    input longint unsigned codeword
  );

  logic clk = 1'b0;
  logic bus_rst_n = 1'b0;
  logic core_rst_n = 1'b0;
  always #5 clk = !clk;

  int unsigned errors = 0;
  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // AXI slave port
  logic [ID_W-1:0] awid, arid, bid, rid;
  word_t awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic awvalid, awready, wvalid, wready, wlast, bvalid, bready;
  logic arvalid, arready, rvalid, rready, rlast;
  logic [127:0] wdata, rdata;
  logic [15:0] wstrb;

  // Core side
  logic tcm_init = 1'b1;
  logic step = 1'b1;
  logic replay_window = 1'b0;
  logic traffic = 1'b0;
  logic itcm_busy, dtcm_busy;
  logic core_live;
  logic [NUM_DMA_TCMS-1:0] beat_valid, beat_ready, done_valid, idle;
  dma_beat_t [NUM_DMA_TCMS-1:0] beat;
  dma_done_t [NUM_DMA_TCMS-1:0] done;

  assign core_live = core_rst_n && !itcm_busy && !dtcm_busy;

  // Synchronize the bus reset as the top level does, so the pin leads the slave's reset. The
  // synchronizer flops start unknown, so the first reset also reaches the slave directly.
  logic bus_rst_sync_n;
  logic sync_rst_n;
  logic bus_block;
  logic powered = 1'b0;

  cor_rst_sync u_bus_rst_sync (
      .clk_i  (clk),
      .rst_ni (bus_rst_n),
      .rst_no (sync_rst_n),
      .block_o(bus_block)
  );

  assign bus_rst_sync_n = sync_rst_n && powered;

  // Check that no handshake completes while the pin is low
  always @(posedge clk) begin
    if (!bus_rst_n && (awready || wready || arready)) begin
      $error("a READY output is high while the bus reset pin is low");
      errors++;
    end
  end

  cor_axi_slave #(
      .ID_W      (ID_W),
      .ITCM_BYTES(ITCM_BYTES),
      .DTCM_BYTES(DTCM_BYTES)
  ) u_slave (
      .clk_i       (clk),
      .rst_ni      (bus_rst_sync_n),
      .raw_rst_ni  (bus_rst_n),
      .bus_block_i (bus_block),
      .core_live_i (core_live),
      .awid_i      (awid),
      .awaddr_i    (awaddr),
      .awlen_i     (awlen),
      .awsize_i    (awsize),
      .awburst_i   (awburst),
      .awvalid_i   (awvalid),
      .awready_o   (awready),
      .wdata_i     (wdata),
      .wstrb_i     (wstrb),
      .wlast_i     (wlast),
      .wvalid_i    (wvalid),
      .wready_o    (wready),
      .bid_o       (bid),
      .bresp_o     (bresp),
      .bvalid_o    (bvalid),
      .bready_i    (bready),
      .arid_i      (arid),
      .araddr_i    (araddr),
      .arlen_i     (arlen),
      .arsize_i    (arsize),
      .arburst_i   (arburst),
      .arvalid_i   (arvalid),
      .arready_o   (arready),
      .rid_o       (rid),
      .rdata_o     (rdata),
      .rresp_o     (rresp),
      .rlast_o     (rlast),
      .rvalid_o    (rvalid),
      .rready_i    (rready),
      .beat_valid_o(beat_valid),
      .beat_o      (beat),
      .beat_ready_i(beat_ready),
      .done_valid_i(done_valid),
      .done_i      (done),
      .idle_i      (idle)
  );

  // ITCM with a fetch stream that competes for its port
  localparam int unsigned ITCM_ROWS = ITCM_BYTES / (4 * NUM_SLOTS);
  localparam int unsigned ITCM_ROW_W = $clog2(ITCM_ROWS);

  logic fetch_ready, fetch_want, itcm_dma_req, itcm_dma_we, itcm_dma_lock, itcm_dma_gnt;
  logic [ITCM_ROW_W-1:0] fetch_row, itcm_dma_row;
  logic [NUM_SLOTS-1:0] itcm_dma_columns;
  cw32_t [NUM_SLOTS-1:0] itcm_dma_wdata, itcm_rdata;

  cor_itcm #(
      .NUM_SLOTS (NUM_SLOTS),
      .ITCM_BYTES(ITCM_BYTES)
  ) u_itcm (
      .clk_i        (clk),
      .rst_ni       (core_rst_n),
      .tcm_init_i   (tcm_init),
      .init_busy_o  (itcm_busy),
      .block_i      (1'b0),
      .fetch_ready_o(fetch_ready),
      .fetch_req_i  (fetch_want && fetch_ready),
      .fetch_row_i  (fetch_row),
      .rdata_o      (itcm_rdata),
      .fix_valid_i  (1'b0),
      .fix_addr_i   ('0),
      .dma_hold_i   (replay_window),
      .dma_req_i    (itcm_dma_req),
      .dma_we_i     (itcm_dma_we),
      .dma_lock_i   (itcm_dma_lock),
      .dma_row_i    (itcm_dma_row),
      .dma_columns_i(itcm_dma_columns),
      .dma_wdata_i  (itcm_dma_wdata),
      .dma_gnt_o    (itcm_dma_gnt)
  );

  cor_itcm_dma #(
      .NUM_SLOTS (NUM_SLOTS),
      .ITCM_BYTES(ITCM_BYTES)
  ) u_itcm_dma (
      .clk_i       (clk),
      .rst_ni      (core_rst_n),
      .beat_valid_i(beat_valid[DMA_ITCM]),
      .beat_i      (beat[DMA_ITCM]),
      .beat_ready_o(beat_ready[DMA_ITCM]),
      .done_valid_o(done_valid[DMA_ITCM]),
      .done_o      (done[DMA_ITCM]),
      .idle_o      (idle[DMA_ITCM]),
      .req_o       (itcm_dma_req),
      .we_o        (itcm_dma_we),
      .lock_o      (itcm_dma_lock),
      .row_o       (itcm_dma_row),
      .columns_o   (itcm_dma_columns),
      .wdata_o     (itcm_dma_wdata),
      .gnt_i       (itcm_dma_gnt),
      .rdata_i     (itcm_rdata)
  );

  // Load-store unit with a stream of core loads that competes for the banks
  mem_req_t [1:0] ex1_req;
  mem_rsp_t [1:0] ex2_rsp;
  mem_rsp_t [1:0] ex2_shadow_rsp;
  logic stall_ex2;

  cor_lsu #(
      .NUM_MEM   (2),
      .DTCM_BYTES(DTCM_BYTES)
  ) u_lsu (
      .clk_i           (clk),
      .rst_ni          (core_rst_n),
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
      .step_i          (step),
      .drain_pause_i   (1'b0),
      .replay_window_i (replay_window),
      .sb_stall_o      (),
      .sb_empty_o      (),
      .sb_uncommitted_o(),
      .sb_fatal_o      (),
      .tcm_init_i      (tcm_init),
      .tcm_block_i     (1'b0),
      .dtcm_init_busy_o(dtcm_busy),
      .dma_valid_i     (beat_valid[DMA_DTCM]),
      .dma_beat_i      (beat[DMA_DTCM]),
      .dma_ready_o     (beat_ready[DMA_DTCM]),
      .dma_done_valid_o(done_valid[DMA_DTCM]),
      .dma_done_o      (done[DMA_DTCM]),
      .dma_idle_o      (idle[DMA_DTCM]),
      .lrw_clear_i     (1'b1),
      .lrw_rd_o        (),
      .lrw_rd_write_o  (),
      .lrw_rd_addr_o   (),
      .lrw_rd_gnt_i    (1'b1),
      .lrw_rd_data_i   ('0),
      .lrw_rd_err_i    (1'b1),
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

  // Check that the shadow load path returns the main path's response once EX2 moves on, because
  // one path may still wait for its bank while the other holds its data
  always @(posedge clk) begin
    if (core_rst_n && !stall_ex2) begin
      for (int m = 0; m < 2; m++) begin
        if (ex2_shadow_rsp[m] != ex2_rsp[m]) begin
          $error("shadow load response differs on port %0d", m);
          errors++;
        end
      end
    end
  end

  // Drive the competing core traffic, a held load keeps its request
  always @(posedge clk) begin
    fetch_want <= traffic && ($urandom_range(0, 9) < 8);
    fetch_row  <= ITCM_ROW_W'($urandom);
    if (!stall_ex2) begin
      for (int m = 0; m < 2; m++) begin
        ex1_req[m]       <= '0;
        ex1_req[m].valid <= traffic && core_live && ($urandom_range(0, 9) < 6);
        ex1_req[m].load  <= 1'b1;
        ex1_req[m].size  <= SIZE_W;
        ex1_req[m].addr  <= DTCM_BASE + word_t'($urandom_range(0, DTCM_BYTES / 4 - 1) * 4);
      end
    end
    if (traffic) begin
      step          <= $urandom_range(0, 9) != 0;
      replay_window <= replay_window ? ($urandom_range(0, 9) < 7) : ($urandom_range(0, 99) < 3);
    end else begin
      step          <= 1'b1;
      replay_window <= 1'b0;
    end
  end

  // DMA is never granted in a replay window, only a started read-modify-write finishes
  always @(posedge clk) begin
    if (core_rst_n && replay_window) begin
      if (u_lsu.dma_gnt != '0) begin
        $error("DTCM DMA start granted in a replay window");
        errors++;
      end
      if (itcm_dma_gnt && !itcm_dma_lock) begin
        $error("ITCM DMA access granted in a replay window");
        errors++;
      end
    end
  end

  // Measure how long a DMA request waits for its port
  int unsigned itcm_wait = 0;
  int unsigned itcm_wait_max = 0;
  int unsigned dtcm_wait[8];
  int unsigned dtcm_wait_max = 0;

  always @(posedge clk) begin
    if (!core_rst_n || replay_window || !itcm_dma_req || itcm_dma_gnt) begin
      itcm_wait <= 0;
    end else begin
      itcm_wait <= itcm_wait + 1;
      if (itcm_wait + 1 > itcm_wait_max) itcm_wait_max <= itcm_wait + 1;
    end
    for (int bank = 0; bank < 8; bank++) begin
      if (!core_rst_n || replay_window || !u_lsu.dma_req[bank] || u_lsu.dma_gnt[bank]) begin
        dtcm_wait[bank] <= 0;
      end else if (step) begin
        dtcm_wait[bank] <= dtcm_wait[bank] + 1;
        if (dtcm_wait[bank] + 1 > dtcm_wait_max) dtcm_wait_max <= dtcm_wait[bank] + 1;
      end
    end
  end

  // Reference memory, one byte per address, with a flag for bytes whose value is unknown
  byte unsigned ref_mem[word_t];
  bit ref_unknown[word_t];

  function automatic byte unsigned ref_byte(word_t addr);
    return ref_mem.exists(addr) ? ref_mem[addr] : 8'h00;
  endfunction

  // Locate a TCM word in its macro
  function automatic void locate(word_t addr, output string tag, output int column, output int row,
                                 output int index);
    int word;
    if (addr >= DTCM_BASE) begin
      word   = int'((addr - DTCM_BASE) / 4);
      tag    = "dtcm";
      column = word % 8;
      row    = (word / 8) / 2048;
      index  = (word / 8) % 2048;
    end else begin
      word   = int'(addr / 4);
      tag    = "itcm";
      column = word % NUM_SLOTS;
      row    = (word / NUM_SLOTS) / 2048;
      index  = (word / NUM_SLOTS) % 2048;
    end
  endfunction

  function automatic longint unsigned peek(word_t addr);
    string tag;
    int column, row, index;
    longint unsigned cw;
    locate(addr, tag, column, row, index);
    if (tb_axi_peek(tag, column, row, index, cw) == 0) begin
      $fatal(1, "no macro holds %h", addr);
    end
    return cw;
  endfunction

  function automatic void poke(word_t addr, longint unsigned cw);
    string tag;
    int column, row, index;
    locate(addr, tag, column, row, index);
    void'(tb_axi_poke(tag, column, row, index, cw));
  endfunction

  // One transfer of a burst: its address and the byte lanes it uses
  function automatic word_t transfer_addr(word_t start, int len, int size, logic [1:0] burst,
                                          int n);
    word_t bytes = word_t'(1) << size;
    word_t aligned = start & ~(bytes - 1);
    word_t wrap = bytes * word_t'(len + 1);
    word_t base = start & ~(wrap - 1);
    if (burst == BURST_FIXED) return start;
    if (burst == BURST_WRAP) return base + ((start - base + word_t'(n) * bytes) % wrap);
    return (n == 0) ? start : aligned + word_t'(n) * bytes;
  endfunction

  function automatic logic [15:0] transfer_lanes(word_t addr, int size);
    logic [15:0] lanes = '0;
    int first = int'(addr % 16);
    int last = int'((addr & ~((word_t'(1) << size) - 1)) % 16) + (1 << size) - 1;
    for (int b = first; b <= last; b++) lanes[b] = 1'b1;
    return lanes;
  endfunction

  // Drive a write burst, returning its response
  task automatic axi_write(word_t start, int len, int size, logic [1:0] burst, logic [127:0] data[],
                           logic [15:0] strb[], bit fast, output logic [1:0] resp);
    logic [ID_W-1:0] id = ID_W'($urandom);
    fork
      begin
        if (!fast) repeat ($urandom_range(0, 3)) @(posedge clk);
        #1;
        awid = id;
        awaddr = start;
        awlen = 8'(len);
        awsize = 3'(size);
        awburst = burst;
        awvalid = 1'b1;
        do @(posedge clk); while (!awready);
        #1 awvalid = 1'b0;
      end
      begin
        for (int n = 0; n <= len; n++) begin
          if (!fast) repeat ($urandom_range(0, 2)) @(posedge clk);
          #1;
          wdata  = data[n];
          wstrb  = strb[n];
          wlast  = n == len;
          wvalid = 1'b1;
          do @(posedge clk); while (!wready);
          #1 wvalid = 1'b0;
        end
      end
    join
    bready = fast;
    do begin
      @(posedge clk);
      if (bvalid && bready) break;
      #1 bready = fast || ($urandom_range(0, 3) != 0);
    end while (1);
    resp = bresp;
    if (bid != id) begin
      $error("B carries ID %0d, expected %0d", bid, id);
      errors++;
    end
    #1 bready = 1'b0;
  endtask

  // Drive a read burst, collecting its beats
  task automatic axi_read(word_t start, int len, int size, logic [1:0] burst, bit fast,
                          output logic [127:0] data[], output logic [1:0] resp[]);
    logic [ID_W-1:0] id = ID_W'($urandom);
    int n = 0;
    data = new[len + 1];
    resp = new[len + 1];
    if (!fast) repeat ($urandom_range(0, 3)) @(posedge clk);
    #1;
    arid = id;
    araddr = start;
    arlen = 8'(len);
    arsize = 3'(size);
    arburst = burst;
    arvalid = 1'b1;
    do @(posedge clk); while (!arready);
    #1 arvalid = 1'b0;
    rready = fast;
    while (n <= len) begin
      @(posedge clk);
      if (rvalid && rready) begin
        data[n] = rdata;
        resp[n] = rresp;
        if (rid != id || rlast != (n == len)) begin
          $error("R beat %0d carries ID %0d last %0b", n, rid, rlast);
          errors++;
        end
        n++;
      end
      #1 rready = fast || ($urandom_range(0, 3) != 0);
    end
    rready = 1'b0;
  endtask

  // Apply a completed write burst to the reference memory
  function automatic void ref_write(word_t start, int len, int size, logic [1:0] burst,
                                    logic [127:0] data[], logic [15:0] strb[], bit unknown);
    for (int n = 0; n <= len; n++) begin
      word_t addr = transfer_addr(start, len, size, burst, n);
      logic [15:0] lanes = transfer_lanes(addr, size) & strb[n];
      for (int b = 0; b < 16; b++) begin
        if (lanes[b]) begin
          word_t byte_addr = (addr & ~word_t'(15)) + word_t'(b);
          ref_mem[byte_addr] = data[n][8*b+:8];
          if (unknown) ref_unknown[byte_addr] = 1'b1;
          else ref_unknown.delete(byte_addr);
        end
      end
    end
  endfunction

  // Compare a read burst with the reference memory
  function automatic void ref_check(string what, word_t start, int len, int size, logic [1:0] burst,
                                    logic [127:0] data[], logic [1:0] resp[]);
    for (int n = 0; n <= len; n++) begin
      word_t addr = transfer_addr(start, len, size, burst, n);
      logic [15:0] lanes = transfer_lanes(addr, size);
      if (resp[n] != RESP_OKAY) begin
        $error("%s: beat %0d at %h answered %0d", what, n, addr, resp[n]);
        errors++;
        continue;
      end
      for (int b = 0; b < 16; b++) begin
        word_t byte_addr = (addr & ~word_t'(15)) + word_t'(b);
        if (lanes[b] && !ref_unknown.exists(
                byte_addr
            ) && data[n][8*b+:8] != ref_byte(
                byte_addr
            )) begin
          $error("%s: byte %h reads %h, expected %h", what, byte_addr, data[n][8*b+:8], ref_byte(
                 byte_addr));
          errors++;
        end
      end
    end
  endfunction

  // Pick a random legal burst inside one half of one TCM
  task automatic random_burst(bit dtcm, bit half, output word_t start, output int len,
                              output int size, output logic [1:0] burst);
    int unsigned tcm_bytes = dtcm ? DTCM_BYTES : ITCM_BYTES;
    word_t base = (dtcm ? DTCM_BASE : ITCM_BASE) + word_t'(half ? tcm_bytes / 2 : 0);
    int unsigned span;
    int pick = $urandom_range(0, 9);
    size  = (pick < 5) ? 4 : $urandom_range(0, 3);
    burst = (pick == 9) ? BURST_FIXED : (pick == 8) ? BURST_WRAP : BURST_INCR;
    if (burst == BURST_WRAP) begin
      len = (1 << $urandom_range(1, 4)) - 1;
    end else begin
      len = $urandom_range(0, 15);
    end
    span = (len + 1) << size;
    // Keep an INCR burst inside its 4 KiB page and the half
    start = base + word_t'($urandom_range(0, tcm_bytes / 2 / 4096 - 1) * 4096) +
        word_t'($urandom_range(0, (4096 - span) >> size) << size);
    if (burst == BURST_INCR && size > 0 && $urandom_range(0, 3) == 0) begin
      start = start + word_t'($urandom_range(0, (1 << size) - 1));
    end
  endtask

  function automatic void random_data(int len, int size, output logic [127:0] data[],
                                      output logic [15:0] strb[]);
    data = new[len + 1];
    strb = new[len + 1];
    for (int n = 0; n <= len; n++) begin
      for (int k = 0; k < 4; k++) data[n][32*k+:32] = $urandom;
      strb[n] = ($urandom_range(0, 2) == 0) ? 16'($urandom) : 16'hffff;
    end
  endfunction

  // Random traffic: a writer in one half and a reader in the other, then swap
  task automatic random_rounds(int rounds);
    for (int round = 0; round < rounds; round++) begin
      bit write_half = round[0];
      fork
        for (int t = 0; t < BURSTS; t++) begin
          word_t start;
          int len, size;
          logic [1:0] burst, resp;
          logic [127:0] data[];
          logic [15:0] strb[];
          bit dtcm = $urandom_range(0, 1);
          random_burst(dtcm, write_half, start, len, size, burst);
          random_data(len, size, data, strb);
          axi_write(start, len, size, burst, data, strb, 1'b0, resp);
          if (resp != RESP_OKAY) begin
            $error("write burst at %h answered %0d", start, resp);
            errors++;
          end
          ref_write(start, len, size, burst, data, strb, 1'b0);
        end
        for (int t = 0; t < BURSTS; t++) begin
          word_t start;
          int len, size;
          logic [1:0] burst;
          logic [127:0] data[];
          logic [1:0] resp[];
          bit dtcm = $urandom_range(0, 1);
          random_burst(dtcm, !write_half, start, len, size, burst);
          axi_read(start, len, size, burst, 1'b0, data, resp);
          ref_check("random read", start, len, size, burst, data, resp);
        end
      join
    end
  endtask

  // Full-width INCR bursts into an idle TCM move one beat per cycle
  task automatic throughput(bit dtcm);
    word_t start = dtcm ? DTCM_BASE + 32'h1000 : ITCM_BASE + 32'h1000;
    logic [127:0] data[];
    logic [15:0] strb[];
    logic [127:0] rdata_beats[];
    logic [1:0] resp;
    logic [1:0] rresp_beats[];
    longint unsigned aw_cycle, first_w, last_w, b_cycle, ar_cycle, first_r, last_r;
    int beats = 0;
    int cycles_per_beat = (dtcm || NUM_SLOTS >= 4) ? 1 : 4 / NUM_SLOTS;
    random_data(15, 4, data, strb);
    foreach (strb[n]) strb[n] = 16'hffff;
    fork
      axi_write(start, 15, 4, BURST_INCR, data, strb, 1'b1, resp);
      begin
        @(posedge clk iff awvalid && awready);
        aw_cycle = cycle;
        while (beats < 16) begin
          @(posedge clk);
          if (wvalid && wready) begin
            if (beats == 0) first_w = cycle;
            last_w = cycle;
            beats++;
          end
        end
        @(posedge clk iff bvalid);
        b_cycle = cycle;
      end
    join
    ref_write(start, 15, 4, BURST_INCR, data, strb, 1'b0);
    beats = 0;
    fork
      axi_read(start, 15, 4, BURST_INCR, 1'b1, rdata_beats, rresp_beats);
      begin
        @(posedge clk iff arvalid && arready);
        ar_cycle = cycle;
        while (beats < 16) begin
          @(posedge clk);
          if (rvalid && rready) begin
            if (beats == 0) first_r = cycle;
            last_r = cycle;
            beats++;
          end
        end
      end
    join
    ref_check("throughput read", start, 15, 4, BURST_INCR, rdata_beats, rresp_beats);
    $display(
        "throughput %s: 16 write beats in %0d cycles, AW to B %0d cycles; 16 read beats in %0d cycles, AR to last R %0d cycles",
        dtcm ? "DTCM" : "ITCM", last_w - first_w + 1, b_cycle - aw_cycle, last_r - first_r + 1,
        last_r - ar_cycle);
    // An ITCM row narrower than a beat takes one access per row
    if (resp != RESP_OKAY || last_w - first_w + 1 > 16 * cycles_per_beat
        || last_r - first_r + 1 > 16 * cycles_per_beat) begin
      $error("full-width burst into an idle TCM took more than %0d cycles per beat",
             cycles_per_beat);
      errors++;
    end
  endtask

  // Single-beat helpers for the directed cases
  task automatic write_word(word_t addr, int size, logic [31:0] value, output logic [1:0] resp);
    logic [127:0] data[] = new[1];
    logic [ 15:0] strb[] = new[1];
    data[0] = {4{value}};
    strb[0] = 16'hffff;
    axi_write(addr, 0, size, BURST_INCR, data, strb, 1'b0, resp);
    if (resp == RESP_OKAY) ref_write(addr, 0, size, BURST_INCR, data, strb, 1'b0);
  endtask

  task automatic read_beat(word_t addr, output logic [127:0] value, output logic [1:0] resp);
    logic [127:0] data [];
    logic [  1:0] resps[];
    axi_read(addr, 0, 4, BURST_INCR, 1'b0, data, resps);
    value = data[0];
    resp  = resps[0];
  endtask

  task automatic expect_resp(string what, logic [1:0] got, logic [1:0] want);
    if (got != want) begin
      $error("%s: response %0d, expected %0d", what, got, want);
      errors++;
    end
  endtask

  // Errors: unmapped addresses, uncorrectable and correctable words, bad burst type
  task automatic error_cases();
    logic [1:0] resp;
    logic [127:0] value;
    word_t addr;
    longint unsigned cw;
    word_t unmapped[4] = '{32'h0030_0000, LRW_BASE, DTCM_BASE + DTCM_BYTES, ITCM_BASE + ITCM_BYTES};
    foreach (unmapped[i]) begin
      write_word(unmapped[i], 2, 32'h1234_5678, resp);
      expect_resp("write to an unmapped address", resp, RESP_DECERR);
      read_beat(unmapped[i], value, resp);
      expect_resp("read of an unmapped address", resp, RESP_DECERR);
    end

    for (int tcm = 0; tcm < 2; tcm++) begin
      addr = (tcm == 1) ? DTCM_BASE + 32'h0f40 : ITCM_BASE + 32'h0f40;
      write_word(addr, 4, 32'hcafe_f00d, resp);
      expect_resp("full write", resp, RESP_OKAY);

      // A single flip is corrected on the way out
      cw = peek(addr + 4);
      poke(addr + 4, cw ^ 64'h10);
      read_beat(addr, value, resp);
      expect_resp("read of a correctable word", resp, RESP_OKAY);
      if (value[63:32] != 32'hcafe_f00d) begin
        $error("correctable word read %h", value[63:32]);
        errors++;
      end

      // The read has the word written back once the bank or the ITCM port is free
      repeat (20) @(posedge clk);
      if (peek(addr + 4) != cw) begin
        $error("%s word read with a correctable error still holds %h", tcm ? "DTCM" : "ITCM",
               peek(addr + 4));
        errors++;
      end else begin
        $display("%s: the word a DMA read corrected is written back", tcm ? "DTCM" : "ITCM");
      end

      // A double flip answers SLVERR, and a narrow write to it changes nothing
      cw = peek(addr + 8);
      poke(addr + 8, cw ^ 64'h3);
      read_beat(addr, value, resp);
      expect_resp("read of an uncorrectable word", resp, RESP_SLVERR);
      write_word(addr + 9, 0, 32'h5555_5555, resp);
      expect_resp("narrow write to an uncorrectable word", resp, RESP_SLVERR);
      if (peek(addr + 8) != (cw ^ 64'h3)) begin
        $error("narrow write changed an uncorrectable word");
        errors++;
      end

      // A full write repairs it
      write_word(addr, 4, 32'h0bad_cafe, resp);
      expect_resp("full write over an uncorrectable word", resp, RESP_OKAY);
      read_beat(addr, value, resp);
      expect_resp("read after repair", resp, RESP_OKAY);
      if (value != {4{32'h0bad_cafe}}) begin
        $error("repaired beat reads %h", value);
        errors++;
      end
    end

    // The reserved burst type is refused
    begin
      logic [127:0] data[] = new[1];
      logic [ 15:0] strb[] = new[1];
      data[0] = '1;
      strb[0] = '1;
      axi_write(DTCM_BASE + 32'h100, 0, 4, 2'b11, data, strb, 1'b0, resp);
      expect_resp("reserved burst type", resp, RESP_SLVERR);
    end
  endtask

  // Narrow and strobed writes land byte by byte, in both TCMs
  task automatic narrow_cases();
    for (int t = 0; t < 200; t++) begin
      bit dtcm = t[0];
      int size = $urandom_range(0, 3);
      word_t addr = (dtcm ? DTCM_BASE : ITCM_BASE) + 32'h2000 + word_t'($urandom_range(
          0, 255
      ) << size);
      logic [127:0] data[];
      logic [15:0] strb[];
      logic [127:0] back[];
      logic [1:0] resps[];
      logic [1:0] resp;
      random_data(0, size, data, strb);
      axi_write(addr, 0, size, BURST_INCR, data, strb, 1'b0, resp);
      expect_resp("narrow write", resp, RESP_OKAY);
      ref_write(addr, 0, size, BURST_INCR, data, strb, 1'b0);

      // B comes only after the bank write, so the macro already holds the new bytes
      for (int b = 0; b < 16; b++) begin
        word_t byte_addr = (addr & ~word_t'(15)) + word_t'(b);
        logic [31:0] stored = 32'(peek(byte_addr & ~word_t'(3)));
        if (stored[8*(b%4)+:8] != ref_byte(byte_addr)) begin
          $error("byte %h holds %h when B arrives, expected %h", byte_addr, stored[8*(b%4)+:8],
                 ref_byte(byte_addr));
          errors++;
        end
      end
      axi_read(addr & ~word_t'(15), 0, 4, BURST_INCR, 1'b0, back, resps);
      ref_check("narrow read back", addr & ~word_t'(15), 0, 4, BURST_INCR, back, resps);
    end
  endtask

  // Core reset alone in the middle of a write and a read burst
  task automatic core_reset_case();
    word_t wstart = DTCM_BASE + 32'h3000;
    word_t rstart = ITCM_BASE + 32'h3000;
    logic [127:0] data[];
    logic [15:0] strb[];
    logic [1:0] resp;
    logic [127:0] back[];
    logic [1:0] resps[];
    int slverr = 0;
    int taken = 0;
    int cut = 0;
    bit cut_done = 1'b0;
    fill(wstart, 16, 32'h6666_0000);
    random_data(15, 4, data, strb);
    // Partial strobes make every word a read-modify-write, which the reset cuts short
    foreach (strb[n]) strb[n] = 16'h7777;
    traffic = 1'b1;
    fork
      axi_write(wstart, 15, 4, BURST_INCR, data, strb, 1'b0, resp);
      axi_read(rstart, 15, 4, BURST_INCR, 1'b0, back, resps);
      begin
        @(posedge clk iff wvalid && wready);
        repeat (3) @(posedge clk);
        #1 core_rst_n = 1'b0;
        tcm_init = 1'b0;
        repeat (6) @(posedge clk);
        #1 core_rst_n = 1'b1;
      end
      // Count the W beats taken before the reset
      while (taken < 16) begin
        @(posedge clk);
        cut_done |= !core_rst_n;
        if (wvalid && wready) begin
          taken++;
          if (!cut_done) cut = taken;
        end
      end
    join
    traffic = 1'b0;
    expect_resp("write burst across a core reset", resp, RESP_SLVERR);
    foreach (resps[n]) slverr += resps[n] == RESP_SLVERR;
    if (slverr == 0) begin
      $error("read burst across a core reset answered no SLVERR");
      errors++;
    end
    // Beats taken before the reset may have been written, the others must not be
    for (int n = 0; n < cut; n++) begin
      for (int b = 0; b < 16; b++) ref_unknown[wstart+word_t'(16*n+b)] = 1'b1;
    end
    if (mismatches(wstart, 256) != 0) begin
      $error("core reset: a W beat taken after the reset was written");
      errors++;
    end
    $display("core reset: write burst answered %0d after %0d beats, %0d of 16 read beats SLVERR",
             resp, cut, slverr);
  endtask

  // An access in the first cycle after a core reset ends
  task automatic core_reset_first_cycle();
    logic [1:0] resp;
    logic [127:0] value;
    word_t addr = DTCM_BASE + 32'h0800;
    @(posedge clk);
    #1 core_rst_n = 1'b0;
    repeat (4) @(posedge clk);
    fork
      begin
        #1 core_rst_n = 1'b1;
      end
      write_word(addr, 4, 32'h600d_0001, resp);
    join
    // The write answers SLVERR with no effect while the TCMs start, or OKAY once they run
    if (resp == RESP_SLVERR) begin
      $display("core reset: first-cycle write answered SLVERR");
    end else begin
      expect_resp("first-cycle write after core reset", resp, RESP_OKAY);
    end
    read_beat(addr, value, resp);
    expect_resp("read after core reset", resp, RESP_OKAY);
    for (int b = 0; b < 16; b++) begin
      if (value[8*b+:8] != ref_byte(addr + word_t'(b))) begin
        $error("byte %0d after core reset reads %h", b, value[8*b+:8]);
        errors++;
      end
    end
  endtask

  // Bus reset alone in mid-traffic, then an access in the first cycle after it
  task automatic bus_reset_case();
    word_t wstart = DTCM_BASE + 32'h3800;
    logic [127:0] data[];
    logic [15:0] strb[];
    logic [1:0] resp;
    logic [127:0] value;
    int sent = 0;
    random_data(15, 4, data, strb);
    traffic = 1'b1;

    // Open a burst and a read, and cut both off after a few beats
    #1;
    awid = '0;
    awaddr = wstart;
    awlen = 8'd15;
    awsize = 3'd4;
    awburst = BURST_INCR;
    awvalid = 1'b1;
    arid = '0;
    araddr = DTCM_BASE;
    arlen = 8'd15;
    arsize = 3'd4;
    arburst = BURST_INCR;
    arvalid = 1'b1;
    wdata = data[0];
    wstrb = strb[0];
    wlast = 1'b0;
    wvalid = 1'b1;
    rready = 1'b1;
    while (sent < 5) begin
      bit aw_done, ar_done, w_done;
      @(posedge clk);
      aw_done = awvalid && awready;
      ar_done = arvalid && arready;
      w_done  = wvalid && wready;
      #1;
      if (aw_done) awvalid = 1'b0;
      if (ar_done) arvalid = 1'b0;
      if (w_done) begin
        sent++;
        wdata = data[sent];
        wstrb = strb[sent];
      end
    end
    #1;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    rready = 1'b0;
    bus_rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 bus_rst_n = 1'b1;
    traffic = 1'b0;

    // Beats handed to the TCMs before the reset may have been written
    ref_write(wstart, 15, 4, BURST_INCR, data, strb, 1'b1);
    write_word(DTCM_BASE + 32'h0c00, 4, 32'h600d_0002, resp);
    expect_resp("first write after bus reset", resp, RESP_OKAY);
    read_beat(DTCM_BASE + 32'h0c00, value, resp);
    expect_resp("first read after bus reset", resp, RESP_OKAY);
    if (value != {4{32'h600d_0002}}) begin
      $error("beat written after bus reset reads %h", value);
      errors++;
    end
  endtask

  // Cut a W beat and a read address that wait for READY, and R beats that wait for RREADY, with
  // the reset pin. The master drops its VALIDs with the pin, two edges before the slave's reset.
  task automatic bus_reset_cut_case();
    logic [  1:0] resp;
    logic [127:0] value;
    #1;
    arid = '0;
    araddr = DTCM_BASE;
    arlen = 8'd15;
    arsize = 3'd4;
    arburst = BURST_INCR;
    arvalid = 1'b1;
    rready = 1'b0;
    do @(posedge clk); while (!arready);
    #1;
    araddr = DTCM_BASE + 32'h100;
    wdata  = {4{32'hbad0_0001}};
    wstrb  = 16'hffff;
    wlast  = 1'b1;
    wvalid = 1'b1;
    repeat (8) @(posedge clk);
    if (arready || wready || !rvalid) begin
      $error("cut case: the handshakes are not waiting before the reset");
      errors++;
    end
    #1;
    bus_rst_n = 1'b0;
    arvalid = 1'b0;
    wvalid = 1'b0;
    repeat (4) @(posedge clk);
    #1 bus_rst_n = 1'b1;
    @(posedge clk iff bus_rst_sync_n && !bus_block);
    write_word(DTCM_BASE + 32'h0c10, 4, 32'h600d_0006, resp);
    expect_resp("first write after a cut handshake", resp, RESP_OKAY);
    read_beat(DTCM_BASE + 32'h0c10, value, resp);
    expect_resp("first read after a cut handshake", resp, RESP_OKAY);
    if (value != {4{32'h600d_0006}}) begin
      $error("beat written after a cut handshake reads %h", value);
      errors++;
    end
  endtask

  // Fill a range with a pattern through the port, so the reference holds it
  task automatic fill(word_t start, int beats, logic [31:0] seed);
    logic [127:0] data[];
    logic [15:0] strb[];
    logic [1:0] resp;
    data = new[beats];
    strb = new[beats];
    foreach (data[n]) begin
      for (int k = 0; k < 4; k++) data[n][32*k+:32] = seed + 32'(4 * n + k);
      strb[n] = 16'hffff;
    end
    axi_write(start, beats - 1, 4, BURST_INCR, data, strb, 1'b1, resp);
    expect_resp("fill", resp, RESP_OKAY);
    ref_write(start, beats - 1, 4, BURST_INCR, data, strb, 1'b0);
  endtask

  // Compare the macros with the reference over a range, byte by byte
  function automatic int mismatches(word_t start, int bytes);
    int bad = 0;
    for (int b = 0; b < bytes; b++) begin
      word_t byte_addr = start + word_t'(b);
      logic [31:0] stored = 32'(peek(byte_addr & ~word_t'(3)));
      if (!ref_unknown.exists(byte_addr) && stored[8*(b%4)+:8] != ref_byte(byte_addr)) bad++;
    end
    return bad;
  endfunction

  // Upsets in the DMA path, forced by the testbench: each answers SLVERR and writes no word
  dma_beat_t upset_beat;
  logic [$bits(u_slave.wq_head)-1:0] upset_entry;

  task automatic upset_cases();
    word_t target = DTCM_BASE + 32'h1400;
    word_t other = target ^ 32'h80;
    word_t itcm_twin = ITCM_BASE + 32'h1400;
    logic [1:0] resp;
    logic [127:0] data[];
    logic [15:0] strb[];
    fill(target, 1, 32'h1111_0000);
    fill(other, 1, 32'h2222_0000);
    fill(itcm_twin, 1, 32'h3333_0000);

    // The bank address and the fold copy of a narrow write in the DTCM queue
    for (int field = 0; field < 2; field++) begin
      fork
        write_word(target + 1, 0, 32'h5a5a_5a5a, resp);
        begin
          @(posedge clk iff u_lsu.u_dma.head_valid);
          #1;
          upset_beat = u_lsu.u_dma.head;
          if (field == 0) upset_beat.addr[3] = !upset_beat.addr[3];
          else upset_beat.fold_addr[3] = !upset_beat.fold_addr[3];
          force u_lsu.u_dma.head = upset_beat;
          @(posedge clk iff u_lsu.u_dma.head_pop);
          #1 release u_lsu.u_dma.head;
        end
      join
      expect_resp(field == 0 ? "bank address upset" : "fold address upset", resp, RESP_SLVERR);
      ref_unknown.delete(target + 1);
      ref_mem[target+1] = 8'(peek(target) >> 8);
      if (ref_mem[target+1] != 8'h00 || mismatches(target, 16) != 0 || mismatches(other, 16) != 0)
      begin
        $error("an address upset in the DTCM queue changed a word");
        errors++;
      end
    end

    // The TCM select of a beat in the slave's queue
    fork
      write_word(target, 4, 32'h7e7e_7e7e, resp);
      begin
        @(posedge clk iff wvalid && wready);
        #1;
        upset_entry = u_slave.wq_head;
        upset_entry[$bits(dma_beat_t)+3] = !upset_entry[$bits(dma_beat_t)+3];
        force u_slave.wq_head = upset_entry;
        @(posedge clk iff u_slave.wq_pop);
        #1 release u_slave.wq_head;
      end
    join
    expect_resp("TCM select upset", resp, RESP_SLVERR);
    if (mismatches(target, 16) != 0 || mismatches(itcm_twin, 16) != 0) begin
      $error("a TCM select upset in the slave's queue changed a word");
      errors++;
    end

    // Bit 9 of one copy of the burst address after two beats of eight: the vote hides it, and
    // every beat lands where it belongs
    fill(target, 8, 32'h4444_0000);
    fill(target ^ 32'h200, 8, 32'h5555_0000);
    random_data(7, 4, data, strb);
    foreach (strb[n]) strb[n] = 16'hffff;
    fork
      axi_write(target, 7, 4, BURST_INCR, data, strb, 1'b1, resp);
      begin
        int taken = 0;
        while (taken < 2) begin
          @(posedge clk);
          if (wvalid && wready) taken++;
        end
        #1 u_slave.u_aw.copies_q[1][BURST_ADDR_LSB+9] = !u_slave.u_aw.copies_q[1][BURST_ADDR_LSB+9];
      end
    join
    expect_resp("burst address upset in one copy", resp, RESP_OKAY);
    ref_write(target, 7, 4, BURST_INCR, data, strb, 1'b0);
    if (mismatches(target, 128) != 0 || mismatches(target ^ 32'h200, 128) != 0) begin
      $error("a burst address upset in one copy changed a word");
      errors++;
    end
    $display("upsets: bank address, fold copy and TCM select answered SLVERR, a burst address copy was outvoted");
  endtask

  // Invert one bit of one of the slave's flops, picked at random
  function automatic string flip_slave_flop(int target);
    int c = $urandom_range(0, 2);
    int b;
    int i;
    unique case (target)
      0: begin
        b = $urandom_range(0, $bits(u_slave.u_aw.copies_q[0]) - 1);
        u_slave.u_aw.copies_q[c][b] = !u_slave.u_aw.copies_q[c][b];
        return $sformatf("u_aw.copies_q[%0d][%0d]", c, b);
      end
      1: begin
        b = $urandom_range(0, $bits(u_slave.u_r_state.copies_q[0]) - 1);
        u_slave.u_r_state.copies_q[c][b] = !u_slave.u_r_state.copies_q[c][b];
        return $sformatf("u_r_state.copies_q[%0d][%0d]", c, b);
      end
      2: begin
        b = $urandom_range(0, $bits(u_slave.u_w_state.copies_q[0]) - 1);
        u_slave.u_w_state.copies_q[c][b] = !u_slave.u_w_state.copies_q[c][b];
        return $sformatf("u_w_state.copies_q[%0d][%0d]", c, b);
      end
      3: begin
        b = $urandom_range(0, 1);
        u_slave.u_resp_acc.copies_q[c][b] = !u_slave.u_resp_acc.copies_q[c][b];
        return $sformatf("u_resp_acc.copies_q[%0d][%0d]", c, b);
      end
      4: begin
        u_slave.u_aw_open.copies_q[c][0] = !u_slave.u_aw_open.copies_q[c][0];
        return $sformatf("u_aw_open.copies_q[%0d]", c);
      end
      5: begin
        u_slave.u_ar_open.copies_q[c][0] = !u_slave.u_ar_open.copies_q[c][0];
        return $sformatf("u_ar_open.copies_q[%0d]", c);
      end
      6: begin
        i = $urandom_range(0, $size(u_slave.u_wq.entries_q) - 1);
        b = $urandom_range(0, $bits(u_slave.u_wq.entries_q[0]) - 1);
        u_slave.u_wq.entries_q[i][b] = !u_slave.u_wq.entries_q[i][b];
        return $sformatf("u_wq.entries_q[%0d][%0d]", i, b);
      end
      7: begin
        i = $urandom_range(0, $size(u_slave.u_wq.entries_q) - 1);
        b = $urandom_range(0, $bits(u_slave.u_wq.gen_vote.spare_q[0][0]) - 1);
        u_slave.u_wq.gen_vote.spare_q[c % 2][i][b] = !u_slave.u_wq.gen_vote.spare_q[c % 2][i][b];
        return $sformatf("u_wq.spare_q[%0d][%0d][%0d]", c % 2, i, b);
      end
      8: begin
        b = $urandom_range(0, $bits(u_slave.u_wq.u_pointers.copies_q[0]) - 1);
        u_slave.u_wq.u_pointers.copies_q[c][b] = !u_slave.u_wq.u_pointers.copies_q[c][b];
        return $sformatf("u_wq pointers[%0d][%0d]", c, b);
      end
      9: begin
        i = $urandom_range(0, $size(u_slave.u_wtag.entries_q) - 1);
        b = $urandom_range(0, $bits(u_slave.u_wtag.entries_q[0]) - 1);
        u_slave.u_wtag.entries_q[i][b] = !u_slave.u_wtag.entries_q[i][b];
        return $sformatf("u_wtag.entries_q[%0d][%0d]", i, b);
      end
      10: begin
        i = $urandom_range(0, $size(u_slave.u_wtag.entries_q) - 1);
        b = $urandom_range(0, $bits(u_slave.u_wtag.gen_vote.spare_q[0][0]) - 1);
        u_slave.u_wtag.gen_vote.spare_q[c % 2][i][b] = !u_slave.u_wtag.gen_vote.spare_q[c % 2][i][b];
        return $sformatf("u_wtag.spare_q[%0d][%0d][%0d]", c % 2, i, b);
      end
      11: begin
        b = $urandom_range(0, $bits(u_slave.u_wtag.u_pointers.copies_q[0]) - 1);
        u_slave.u_wtag.u_pointers.copies_q[c][b] = !u_slave.u_wtag.u_pointers.copies_q[c][b];
        return $sformatf("u_wtag pointers[%0d][%0d]", c, b);
      end
      12: begin
        i = $urandom_range(0, $size(u_slave.u_b.entries_q) - 1);
        b = $urandom_range(0, $bits(u_slave.u_b.entries_q[0]) - 1);
        u_slave.u_b.entries_q[i][b] = !u_slave.u_b.entries_q[i][b];
        return $sformatf("u_b.entries_q[%0d][%0d]", i, b);
      end
      13: begin
        i = $urandom_range(0, $size(u_slave.u_b.entries_q) - 1);
        b = $urandom_range(0, $bits(u_slave.u_b.gen_vote.spare_q[0][0]) - 1);
        u_slave.u_b.gen_vote.spare_q[c % 2][i][b] = !u_slave.u_b.gen_vote.spare_q[c % 2][i][b];
        return $sformatf("u_b.spare_q[%0d][%0d][%0d]", c % 2, i, b);
      end
      14: begin
        b = $urandom_range(0, $bits(u_slave.u_b.u_pointers.copies_q[0]) - 1);
        u_slave.u_b.u_pointers.copies_q[c][b] = !u_slave.u_b.u_pointers.copies_q[c][b];
        return $sformatf("u_b pointers[%0d][%0d]", c, b);
      end
      15: begin
        i = $urandom_range(0, $size(u_slave.u_r.entries_q) - 1);
        b = $urandom_range(0, $bits(u_slave.u_r.entries_q[0]) - 1);
        u_slave.u_r.entries_q[i][b] = !u_slave.u_r.entries_q[i][b];
        return $sformatf("u_r.entries_q[%0d][%0d]", i, b);
      end
      16: begin
        i = $urandom_range(0, $size(u_slave.u_r.entries_q) - 1);
        b = $urandom_range(0, $bits(u_slave.u_r.gen_vote.spare_q[0][0]) - 1);
        u_slave.u_r.gen_vote.spare_q[c % 2][i][b] = !u_slave.u_r.gen_vote.spare_q[c % 2][i][b];
        return $sformatf("u_r.spare_q[%0d][%0d][%0d]", c % 2, i, b);
      end
      17: begin
        b = $urandom_range(0, $bits(u_slave.u_r.u_pointers.copies_q[0]) - 1);
        u_slave.u_r.u_pointers.copies_q[c][b] = !u_slave.u_r.u_pointers.copies_q[c][b];
        return $sformatf("u_r pointers[%0d][%0d]", c, b);
      end
      18: begin
        b = $urandom_range(0, $bits(u_slave.prio_write_q) - 1);
        u_slave.prio_write_q[b] = !u_slave.prio_write_q[b];
        return $sformatf("prio_write_q[%0d]", b);
      end
      default: begin
        u_slave.u_flush.copies_q[c][0] = !u_slave.u_flush.copies_q[c][0];
        return $sformatf("u_flush.copies_q[%0d]", c);
      end
    endcase
  endfunction

  // One flip of a slave flop per run, under a write and a read burst. A run passes with the
  // right IDs, last flags and response count, every OKAY write landing and every OKAY read
  // returning the reference bytes. SLVERR is the safe error of a beat that fails parity.
  int flip_b_early;
  int flip_read_data;
  bit flip_phase;
  bit w_burst_open;

  // Watch for a write response while its burst still has data to take
  always @(posedge clk) begin
    if (flip_phase && bvalid && w_burst_open) flip_b_early++;
    if (awvalid && awready) w_burst_open <= 1'b1;
    else if (wvalid && wready && wlast) w_burst_open <= 1'b0;
  end

  task automatic slave_flips();
    int slverr = 0;
    flip_phase = 1'b1;
    for (int run = 0; run < FLIP_RUNS; run++) begin
      int target = $urandom_range(0, FLIP_TARGETS - 1);
      string name;
      bit finished = 1'b0;
      word_t wstart, rstart;
      int wlen, rlen, wsize, rsize;
      logic [1:0] wburst, rburst, wresp;
      logic [127:0] wdata[], rdata_beats[];
      logic [15:0] wstrb[];
      logic [1:0] rresp_beats[];
      bit dtcm_w = $urandom_range(0, 1);
      bit dtcm_r = $urandom_range(0, 1);
      random_burst(dtcm_w, 1'b0, wstart, wlen, wsize, wburst);
      random_burst(dtcm_r, 1'b1, rstart, rlen, rsize, rburst);
      random_data(wlen, wsize, wdata, wstrb);
      fork
        begin
          fork
            begin
              axi_write(wstart, wlen, wsize, wburst, wdata, wstrb, 1'b0, wresp);
            end
            axi_read(rstart, rlen, rsize, rburst, 1'b0, rdata_beats, rresp_beats);
            begin
              repeat ($urandom_range(0, 3 * (wlen + rlen) + 6)) @(posedge clk);
              #2 name = flip_slave_flop(target);
            end
          join
          finished = 1'b1;
        end
        begin
          repeat (FLIP_BOUND) @(posedge clk);
        end
      join_any
      disable fork;
      if (!finished) begin
        $error("flip of %s: a burst did not complete within %0d cycles", name, FLIP_BOUND);
        errors++;
        break;
      end

      // A safe error leaves the written bytes unknown, an OKAY write must have landed
      if (wresp == RESP_OKAY) begin
        ref_write(wstart, wlen, wsize, wburst, wdata, wstrb, 1'b0);
      end else begin
        slverr++;
        ref_write(wstart, wlen, wsize, wburst, wdata, wstrb, 1'b1);
      end
      for (int n = 0; n <= rlen; n++) begin
        word_t addr = transfer_addr(rstart, rlen, rsize, rburst, n);
        logic [15:0] lanes = transfer_lanes(addr, rsize);
        if (rresp_beats[n] != RESP_OKAY) begin
          slverr++;
          continue;
        end
        for (int b = 0; b < 16; b++) begin
          word_t byte_addr = (addr & ~word_t'(15)) + word_t'(b);
          if (lanes[b] && !ref_unknown.exists(byte_addr) &&
              rdata_beats[n][8*b+:8] != ref_byte(byte_addr)) begin
            flip_read_data++;
            $error("flip of %s: read byte %h differs", name, byte_addr);
            errors++;
            break;
          end
        end
      end
      repeat (4) @(posedge clk);
      if (bvalid || rvalid) begin
        $error("flip of %s: a response is left over after the bursts", name);
        errors++;
      end

      // Read the write back through the slave, which corrects a word that took the flip
      axi_read(wstart, wlen, wsize, wburst, 1'b1, rdata_beats, rresp_beats);
      ref_check($sformatf("read-back after a flip of %s", name), wstart, wlen, wsize, wburst,
                rdata_beats, rresp_beats);
    end
    flip_phase = 1'b0;
    if (flip_b_early != 0) begin
      $error("%0d write responses came before their burst's last beat", flip_b_early);
      errors++;
    end
    $display("flips: %0d runs over %0d slave flops, %0d beats or bursts answered SLVERR, %0d reads with a wrong byte",
             FLIP_RUNS, FLIP_TARGETS, slverr, flip_read_data);
  endtask

  // While the TCMs are zeroed the slave answers every transfer with SLVERR and no effect
  task automatic zeroing_case();
    logic [1:0] resp;
    logic [127:0] value;
    word_t addr = DTCM_BASE + 32'h0e00;
    tcm_init = 1'b1;
    #1 core_rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 core_rst_n = 1'b1;
    @(posedge clk iff dtcm_busy);
    write_word(addr, 4, 32'hdead_0001, resp);
    expect_resp("write while zeroing", resp, RESP_SLVERR);
    read_beat(addr, value, resp);
    expect_resp("read while zeroing", resp, RESP_SLVERR);
    if (!dtcm_busy) begin
      $error("zeroing ended before the checks");
      errors++;
    end
    @(posedge clk iff core_live);
    ref_mem.delete();
    ref_unknown.delete();
    tcm_init = 1'b0;
    read_beat(addr, value, resp);
    expect_resp("read after zeroing", resp, RESP_OKAY);
    if (value != '0) begin
      $error("a write during zeroing left %h", value);
      errors++;
    end
    $display("zeroing: write and read answered SLVERR, the word reads zero");
  endtask

  // Watchdog
  // A one-byte DMA write in flight at a reset of one domain. An OKAY answer means the byte was
  // written. After a bus reset a write follows in its first cycle.
  task automatic narrow_reset_case(bit core);
    word_t addr = DTCM_BASE + 32'h0d03;
    byte unsigned old_byte = ref_byte(addr);
    byte unsigned new_byte = old_byte ^ 8'ha5;
    byte unsigned seen;
    logic [1:0] resp = RESP_SLVERR;
    logic [127:0] value;
    bit answered = 1'b0;
    string which = core ? "core" : "bus";
    #1;
    awid = '0;
    awaddr = addr;
    awlen = 8'd0;
    awsize = 3'd0;
    awburst = BURST_INCR;
    awvalid = 1'b1;
    wdata = {16{new_byte}};
    wstrb = 16'h1 << addr[3:0];
    wlast = 1'b1;
    wvalid = 1'b1;
    bready = 1'b1;
    fork
      begin
        do @(posedge clk); while (!awready);
        #1 awvalid = 1'b0;
      end
      begin
        do @(posedge clk); while (!wready);
        #1 wvalid = 1'b0;
      end
    join

    // Reset right behind the beat, for four cycles
    if (core) begin
      tcm_init   = 1'b0;
      core_rst_n = 1'b0;
    end else begin
      bus_rst_n = 1'b0;
    end
    repeat (4) begin
      @(posedge clk);
      if (bvalid && bready && !answered) begin
        answered = 1'b1;
        resp = bresp;
      end
    end
    #1;
    if (core) core_rst_n = 1'b1;
    else bus_rst_n = 1'b1;

    // The bus reset drops the answer, so write in the first cycle after it at once
    if (!core) begin
      logic [127:0] first[] = new[1];
      logic [15:0] first_strb[] = new[1];
      logic [1:0] first_resp;
      first[0] = {4{32'h600d_0005}};
      first_strb[0] = 16'hffff;
      axi_write(DTCM_BASE + 32'h0d80, 0, 4, BURST_INCR, first, first_strb, 1'b1, first_resp);
      expect_resp("write in the first cycle after the bus reset", first_resp, RESP_OKAY);
      ref_write(DTCM_BASE + 32'h0d80, 0, 4, BURST_INCR, first, first_strb, 1'b0);
    end

    // A core reset leaves the bus side running, so the beat is answered
    if (core) begin
      while (!answered) begin
        @(posedge clk);
        if (bvalid && bready) begin
          answered = 1'b1;
          resp = bresp;
        end
      end
    end
    #1 bready = 1'b0;
    @(posedge clk iff core_live);
    seen = 8'(peek(addr & ~word_t'(3)) >> (8 * addr[1:0]));
    if (answered && resp == RESP_OKAY && seen != new_byte) begin
      $error("%s reset: narrow write answered OKAY but the byte reads %h", which, seen);
      errors++;
    end else if (seen != new_byte && seen != old_byte) begin
      $error("%s reset: narrow write left byte %h", which, seen);
      errors++;
    end
    ref_mem[addr] = seen;
    $display("%s reset: narrow write %s, byte %s", which,
             answered ? (resp == RESP_OKAY ? "answered OKAY" : "answered SLVERR") : "not answered",
             seen == new_byte ? "written" : "not written");

    // Write again and read it back
    write_word(DTCM_BASE + 32'h0d40, 4, core ? 32'h600d_0003 : 32'h600d_0004, resp);
    expect_resp({"first write after ", which, " reset"}, resp, RESP_OKAY);
    read_beat(DTCM_BASE + 32'h0d40, value, resp);
    expect_resp({"read after ", which, " reset"}, resp, RESP_OKAY);
    if (value != {4{core ? 32'h600d_0003 : 32'h600d_0004}}) begin
      $error("beat written after the %s reset reads %h", which, value);
      errors++;
    end
  endtask

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $error("watchdog expired");
    $fatal(1, "TEST FAILED");
  end

  initial begin
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    arvalid = 1'b0;
    rready  = 1'b0;
    ex1_req = '0;
    repeat (4) @(posedge clk);
    #1;
    bus_rst_n  = 1'b1;
    core_rst_n = 1'b1;
    powered    = 1'b1;

    // The TCMs are zeroed after the first reset
    @(posedge clk iff core_live);
    $display("TCMs zeroed at cycle %0d", cycle);

    $display("phase: throughput");
    throughput(1'b1);
    throughput(1'b0);

    $display("phase: narrow and strobed writes");
    narrow_cases();

    $display("phase: error responses");
    error_cases();

    $display("phase: random bursts with core traffic");
    traffic = 1'b1;
    random_rounds(ROUNDS);
    traffic = 1'b0;
    $display("longest DMA wait: ITCM %0d cycles, DTCM %0d steps", itcm_wait_max, dtcm_wait_max);
    if (itcm_wait_max > DMA_WAIT_LIMIT || dtcm_wait_max > DMA_WAIT_LIMIT) begin
      $error("a DMA request waited past the age limit");
      errors++;
    end

    $display("phase: core reset in mid-traffic");
    core_reset_case();
    core_reset_first_cycle();

    $display("phase: bus reset in mid-traffic");
    bus_reset_case();

    $display("phase: bus reset pin cuts waiting handshakes");
    bus_reset_cut_case();

    $display("phase: narrow write at each reset");
    narrow_reset_case(1'b1);
    narrow_reset_case(1'b0);

    $display("phase: upsets in the DMA path");
    upset_cases();

    $display("phase: one flop flip per burst pair, %0d runs", FLIP_RUNS);
    slave_flips();

    $display("phase: transfers while the TCMs are zeroed");
    zeroing_case();

    $display("phase: random bursts after the resets");
    random_rounds(2);

    repeat (10) @(posedge clk);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
