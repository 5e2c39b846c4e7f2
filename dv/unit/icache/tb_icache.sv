// I-cache testbench

module tb_icache;

  import cor_pkg::*;
  import cor_fe_pkg::*;
  import cor_bus_pkg::*;

  parameter int unsigned NUM_SLOTS = 8;
  parameter int unsigned RANDOM_CYCLES = 40000;

  localparam int unsigned ID_W = 4;
  localparam int unsigned BUNDLE_BYTES = 4 * NUM_SLOTS;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned WAY_BYTES = IC_SETS * LINE_BYTES;
  localparam word_t CODE_BASE = 32'h6000_0000;
  localparam word_t ERROR_BASE = 32'hE000_0000;
  localparam int unsigned HOT_SETS = 6;
  localparam int unsigned HOT_TAGS = 4;
  localparam int unsigned MISS_CYCLES = 9;
  localparam int unsigned HELD_CYCLES = 5;

  // Clock, reset and the cache ports
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic bus_rst_n = 1'b0;
  logic lookup = 1'b0;
  word_t lookup_pc = '0;
  logic ready;
  logic check = 1'b0;
  word_t check_pc = '0;
  logic hit;
  logic miss;
  logic fault;
  cw32_t [NUM_SLOTS-1:0] cw;
  logic flush = 1'b0;
  logic parity_err;
  logic refill_go = 1'b1;
  logic refill_drop = 1'b0;

  // Refill port between the cache and the master
  logic rf_valid;
  word_t rf_addr;
  logic rf_ready;
  logic rf_beat;
  logic [AXI_DATA_W-1:0] rf_data;
  logic rf_last;
  logic rf_err;

  // Read channels of the master
  logic [ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid;
  logic arready = 1'b0;
  logic [ID_W-1:0] rid = '0;
  logic [AXI_DATA_W-1:0] rdata = '0;
  logic [1:0] rresp = '0;
  logic rlast = 1'b0;
  logic rvalid = 1'b0;
  logic rready;

  always #5 clk = ~clk;

  cor_icache #(
      .NUM_SLOTS(NUM_SLOTS)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .lookup_i     (lookup),
      .lookup_pc_i  (lookup_pc),
      .ready_o      (ready),
      .check_i      (check),
      .check_pc_i   (check_pc),
      .hit_o        (hit),
      .miss_o       (miss),
      .fault_o      (fault),
      .cw_o         (cw),
      .refill_go_i  (refill_go),
      .refill_drop_i(refill_drop),
      .flush_i      (flush),
      .parity_err_o (parity_err),
      .rf_valid_o   (rf_valid),
      .rf_addr_o    (rf_addr),
      .rf_ready_i   (rf_ready),
      .rf_beat_i    (rf_beat),
      .rf_data_i    (rf_data),
      .rf_last_i    (rf_last),
      .rf_err_i     (rf_err)
  );

  cor_axi_master #(
      .ID_W(ID_W)
  ) u_master (
      .clk_i         (clk),
      .bus_rst_ni    (bus_rst_n),
      .raw_bus_rst_ni(bus_rst_n),
      .core_rst_ni   (rst_n),
      .bus_block_i   (1'b0),
      .core_block_i  (1'b0),
      .ld_valid_i    (1'b0),
      .ld_addr_i     ('0),
      .ld_size_i     (SIZE_W),
      .ld_machine_i  (1'b1),
      .ld_ready_o    (),
      .ld_done_o     (),
      .ld_data_o     (),
      .ld_err_o      (),
      .st_valid_i    (1'b0),
      .st_addr_i     ('0),
      .st_data_i     ('0),
      .st_size_i     (SIZE_W),
      .st_machine_i  (1'b1),
      .st_ready_o    (),
      .st_done_o     (),
      .st_err_o      (),
      .rf_valid_i    (rf_valid),
      .rf_addr_i     (rf_addr),
      .rf_ready_o    (rf_ready),
      .rf_beat_o     (rf_beat),
      .rf_data_o     (rf_data),
      .rf_last_o     (rf_last),
      .rf_err_o      (rf_err),
      .awid_o        (),
      .awaddr_o      (),
      .awlen_o       (),
      .awsize_o      (),
      .awburst_o     (),
      .awcache_o     (),
      .awprot_o      (),
      .awvalid_o     (),
      .awready_i     (1'b0),
      .wdata_o       (),
      .wstrb_o       (),
      .wlast_o       (),
      .wvalid_o      (),
      .wready_i      (1'b0),
      .bid_i         ('0),
      .bresp_i       ('0),
      .bvalid_i      (1'b0),
      .bready_o      (),
      .arid_o        (arid),
      .araddr_o      (araddr),
      .arlen_o       (arlen),
      .arsize_o      (arsize),
      .arburst_o     (arburst),
      .arcache_o     (),
      .arprot_o      (),
      .arvalid_o     (arvalid),
      .arready_i     (arready),
      .rid_i         (rid),
      .rdata_i       (rdata),
      .rresp_i       (rresp),
      .rlast_i       (rlast),
      .rvalid_i      (rvalid),
      .rready_o      (rready)
  );

  // Reference code, written from the specification
  logic [6:0] hsiao_column[32];

  function automatic cw32_t encode(word_t data);
    logic [6:0] check_bits = '0;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      if (data[bit_index]) check_bits ^= hsiao_column[bit_index];
    end
    return {check_bits, data};
  endfunction

  // Code memory: each word a function of its address and the line's version
  int unsigned version[word_t];

  function automatic word_t line_of(word_t addr);
    return addr & ~word_t'(LINE_BYTES - 1);
  endfunction

  function automatic word_t memory_word(word_t addr);
    word_t line = line_of(addr);
    int unsigned line_version = version.exists(line) ? version[line] : 0;
    return (addr * 32'h9E37_79B9) ^ (line_version * 32'h0101_0101) ^ 32'h5A5A_0000;
  endfunction

  function automatic bit error_line(word_t addr);
    return addr[31:12] == ERROR_BASE[31:12];
  endfunction

  // Model of the cache: tags, valid bits, LRU, planted flips and the pending refill
  typedef struct {
    bit valid;
    word_t line;
    word_t words[16];
    bit tag_flipped;
    bit [1:0] half_flipped;
  } way_model_t;

  way_model_t ways[IC_SETS][IC_WAYS];
  bit lru[IC_SETS];
  bit pending;
  bit pending_waiting;
  word_t pending_line;
  int unsigned pending_way;
  bit pending_cancel;
  bit pending_error;
  bit fault_valid;
  word_t fault_line;

  int unsigned cycle;
  int unsigned errors;

  // Coverage counts
  int unsigned hits;
  int unsigned misses;
  int unsigned way_hits[IC_WAYS];
  int unsigned evictions;
  int unsigned parity_tag;
  int unsigned parity_data;
  int unsigned faults;
  int unsigned flushes;
  int unsigned cancelled;
  int unsigned copy_flips;
  int unsigned kills;
  int unsigned waits;
  int unsigned dropped;
  int unsigned refills;
  int unsigned max_refill_cycles;
  int unsigned miss_cycle;
  int unsigned hit_cycle;

  task automatic fail(string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
    if (errors >= 10) begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1, "too many errors");
    end
  endtask

  function automatic int unsigned set_of(word_t addr);
    return (addr / LINE_BYTES) % IC_SETS;
  endfunction

  task automatic model_reset();
    foreach (ways[set, way]) begin
      ways[set][way].valid = 1'b0;
      ways[set][way].tag_flipped = 1'b0;
      ways[set][way].half_flipped = '0;
    end
    foreach (lru[set]) lru[set] = 1'b0;
    pending = 1'b0;
    pending_waiting = 1'b0;
    fault_valid = 1'b0;
  endtask

  // Predict one F2 check and apply it to the model; returns 0 hit, 1 miss, 2 fault
  function automatic int predict(word_t pc, output int unsigned hit_way, output bit parity);
    int unsigned set = set_of(pc);
    int unsigned half = (pc / 32) % 2;
    bit way_error[IC_WAYS];
    bit way_hit[IC_WAYS];
    int unsigned victim;
    parity  = 1'b0;
    hit_way = 0;

    for (int way = 0; way < int'(IC_WAYS); way++) begin
      way_model_t entry = ways[set][way];
      bit match = entry.line == line_of(pc);
      way_error[way] = entry.valid && (entry.tag_flipped || (match && entry.half_flipped[half]));
      way_hit[way]   = entry.valid && !way_error[way] && match;
      if (way_error[way]) begin
        parity = 1'b1;
        if (entry.tag_flipped) parity_tag++;
        else parity_data++;
        ways[set][way].valid = 1'b0;
      end
    end

    // A recorded refill error answers first, but the parity check above still runs
    if (fault_valid && fault_line == line_of(pc)) begin
      fault_valid = 1'b0;
      return 2;
    end

    for (int way = 0; way < int'(IC_WAYS); way++) begin
      if (way_hit[way]) begin
        hit_way  = way;
        lru[set] = (way == 0);
        return 0;
      end
    end

    // Refill a free way first, else the least recently used one
    if (!ways[set][0].valid) victim = 0;
    else if (!ways[set][1].valid) victim = 1;
    else begin
      victim = int'(lru[set]);
      evictions++;
    end
    pending = 1'b1;
    pending_waiting = 1'b1;
    pending_line = line_of(pc);
    pending_way = victim;
    pending_cancel = 1'b0;
    pending_error = 1'b0;
    fault_valid = 1'b0;
    return 1;
  endfunction

  // Let the pending refill onto the bus, which gives up the victim's line
  task automatic release_refill();
    ways[set_of(pending_line)][pending_way].valid = 1'b0;
    pending_waiting = 1'b0;
  endtask

  // Drop a refill that still waits, leaving the victim as it was
  task automatic drop_refill();
    pending = 1'b0;
    pending_waiting = 1'b0;
    dropped++;
  endtask

  // Finish the pending refill once the cache is ready again
  task automatic complete_refill(int unsigned refill_cycles);
    int unsigned set = set_of(pending_line);
    pending = 1'b0;
    refills++;
    if (refill_cycles > max_refill_cycles) max_refill_cycles = refill_cycles;
    if (pending_cancel) begin
      cancelled++;
      return;
    end
    if (error_line(pending_line) || pending_error) begin
      fault_valid = 1'b1;
      fault_line  = pending_line;
      return;
    end
    ways[set][pending_way].valid = 1'b1;
    ways[set][pending_way].line = pending_line;
    ways[set][pending_way].tag_flipped = 1'b0;
    ways[set][pending_way].half_flipped = '0;
    for (int word = 0; word < 16; word++) begin
      ways[set][pending_way].words[word] = memory_word(pending_line + 4 * word);
    end
    lru[set] = (pending_way == 0);
  endtask

  task automatic model_flush();
    foreach (ways[set, way]) ways[set][way].valid = 1'b0;
    fault_valid = 1'b0;
    flushes++;
  endtask

  // Memory behind the master: random ready, delays, and SLVERR on one beat of an error line
  word_t burst_addr;
  int unsigned burst_beat;
  int unsigned burst_delay;
  bit burst_active;
  int unsigned ar_ready_percent;
  int unsigned r_gap_max;
  int unsigned first_delay_max;

  task automatic drive_bus();
    if (!bus_rst_n) burst_active = 1'b0;
    arready = $urandom_range(0, 99) < ar_ready_percent;
    rvalid  = 1'b0;
    rlast   = 1'b0;
    rresp   = RESP_OKAY;
    if (burst_active) begin
      if (burst_delay > 0) begin
        burst_delay--;
      end else begin
        rvalid = 1'b1;
        rid = '0;
        rlast = burst_beat == 3;
        for (int word = 0; word < 4; word++) begin
          rdata[32*word+:32] = memory_word(burst_addr + 16 * burst_beat + 4 * word);
        end
        if (error_line(burst_addr) && burst_beat == 2) rresp = RESP_SLVERR;
      end
    end
  endtask

  // Take the handshakes of the edge to come
  task automatic sample_bus();
    if (arvalid && arready) begin
      if (burst_active) fail("second refill address while one is outstanding");
      if (!pending || pending_waiting || araddr != pending_line) begin
        fail($sformatf("refill address %08x with no released refill", araddr));
      end
      if (arid != '0 || arlen != 8'd3 || arsize != 3'd4 || arburst != BURST_INCR) begin
        fail($sformatf(
             "refill request id %0d len %0d size %0d burst %0d", arid, arlen, arsize, arburst));
      end
      if (araddr[5:0] != '0) fail($sformatf("refill address %08x not line aligned", araddr));
      burst_active = 1'b1;
      burst_addr   = araddr;
      burst_beat   = 0;
      burst_delay  = $urandom_range(0, first_delay_max);
    end else if (rvalid && rready) begin
      if (rlast) burst_active = 1'b0;
      burst_beat++;
      burst_delay = $urandom_range(0, r_gap_max);
    end
  endtask

  // Upset one copy of the valid bits between two edges
  logic [2:0][IC_SETS*IC_WAYS-1:0] upset_valid;
  bit upset_pending;

  task automatic upset_copy();
    int copy = $urandom_range(0, 2);
    int flip = $urandom_range(0, IC_SETS * IC_WAYS - 1);
    upset_valid = dut.u_valid.copies_q;
    upset_valid[copy][flip] = !upset_valid[copy][flip];
    force dut.u_valid.copies_q = upset_valid;
    copy_flips++;
  endtask

  task automatic release_copy();
    release dut.u_valid.copies_q;
  endtask

  // Fetch stand-in: F1 lookups, F2 checks, retry after a miss
  bit f2_valid;
  word_t f2_pc;
  word_t next_pc;
  bit flush_request;
  int unsigned kill_percent;
  int unsigned go_percent;
  int unsigned drop_percent;
  int unsigned wait_cycles;
  bit fetch_hold;

  function automatic word_t random_pc();
    int pick = $urandom_range(0, 99);
    word_t base;
    if (pick < 85) begin
      base = CODE_BASE + WAY_BYTES * $urandom_range(0, HOT_TAGS - 1) +
          LINE_BYTES * $urandom_range(0, HOT_SETS - 1);
    end else if (pick < 95) begin
      base = CODE_BASE + LINE_BYTES * $urandom_range(0, 4095);
    end else begin
      base = ERROR_BASE + LINE_BYTES * $urandom_range(0, 3);
    end
    return base + BUNDLE_BYTES * $urandom_range(
        0, LINE_BYTES / BUNDLE_BYTES - 1
    ) + 4 * $urandom_range(
        0, NUM_SLOTS - 1
    );
  endfunction

  function automatic word_t following_pc(word_t pc);
    if ($urandom_range(0, 99) < 70) begin
      return (pc & ~word_t'(BUNDLE_BYTES - 1)) + BUNDLE_BYTES;
    end
    return random_pc();
  endfunction

  task automatic check_result();
    int outcome;
    int unsigned hit_way;
    bit parity;
    word_t base;
    outcome = predict(check_pc, hit_way, parity);
    if (parity_err !== parity) fail($sformatf("parity report %0b at %08x", parity_err, check_pc));
    if ({hit, miss, fault} !== {outcome == 0, outcome == 1, outcome == 2}) begin
      fail($sformatf(
           "hit %0b miss %0b fault %0b at %08x, expected outcome %0d",
           hit,
           miss,
           fault,
           check_pc,
           outcome
           ));
      return;
    end
    if (outcome == 0) begin
      hits++;
      hit_cycle = cycle;
      way_hits[hit_way]++;
      base = (check_pc % LINE_BYTES) / 4 & ~32'(NUM_SLOTS - 1);
      for (int slot = 0; slot < int'(NUM_SLOTS); slot++) begin
        cw32_t expected = encode(ways[set_of(check_pc)][hit_way].words[base+slot]);
        if (cw[slot] !== expected) begin
          fail($sformatf(
               "slot %0d at %08x holds %010x, expected %010x", slot, check_pc, cw[slot], expected));
        end
      end
    end else if (outcome == 1) begin
      misses++;
      miss_cycle = cycle;
    end else begin
      faults++;
    end
  endtask

  // One clock cycle: inputs after the falling edge, checks just before the rising edge
  task automatic step();
    bit outcome_kill;
    bit wait_drop;
    drive_bus();
    if (pending && ready) complete_refill(wait_cycles);

    // Hold the refill as decode would while older bundles issue, and redirect some waits
    refill_go = $urandom_range(0, 99) < go_percent;
    wait_drop = pending && pending_waiting && $urandom_range(0, 99) < drop_percent;
    refill_drop = wait_drop;

    // Decide the F2 check, the F1 lookup and the flush
    outcome_kill = f2_valid && $urandom_range(0, 99) < kill_percent;
    check = f2_valid && !outcome_kill;
    check_pc = f2_pc;
    if (outcome_kill) begin
      kills++;
      next_pc = random_pc();
    end
    lookup = ready && !fetch_hold;
    lookup_pc = next_pc;
    flush = flush_request;
    flush_request = 1'b0;

    #3;
    cycle++;
    if (check) check_result();
    if (pending && pending_waiting) begin
      if (wait_drop || (flush && !(check && miss))) begin
        drop_refill();
        next_pc = random_pc();
      end else if (refill_go) begin
        release_refill();
      end else if (check && miss) begin
        waits++;
      end
    end
    if (flush) begin
      if (pending && !(check && miss)) pending_cancel = 1'b1;
      model_flush();
    end
    sample_bus();
    wait_cycles = pending ? wait_cycles + 1 : 0;

    // Drop the lookup behind a miss or a fault, as fetch does
    if (check && (miss || fault)) begin
      f2_valid = 1'b0;
      next_pc  = miss ? check_pc : random_pc();
    end else begin
      f2_valid = lookup;
      f2_pc = lookup_pc;
      if (lookup) next_pc = following_pc(lookup_pc);
    end
    if (upset_pending) begin
      @(posedge clk);
      #1 upset_copy();
      upset_pending = 1'b0;
      @(negedge clk);
      release_copy();
    end else begin
      @(negedge clk);
    end
  endtask

  // Flip one bit of a stored tag or entry, in a cycle with nothing in flight
  task automatic plant_flip();
    int unsigned set;
    int unsigned way;
    int unsigned half;
    int unsigned entry;
    int unsigned bit_index;
    set = set_of(CODE_BASE) + $urandom_range(0, HOT_SETS - 1);
    way = $urandom_range(0, IC_WAYS - 1);
    if (!ways[set][way].valid || pending || ways[set][way].tag_flipped) return;
    if ($urandom_range(0, 2) == 0) begin
      bit_index = 20 * way + $urandom_range(0, 19);
      dut.u_tags.gen_macro_128.u_macro.mem[set][bit_index] ^= 1'b1;
      ways[set][way].tag_flipped = 1'b1;
    end else begin
      half  = $urandom_range(0, 1);
      entry = 2 * set + half;
      if (ways[set][way].half_flipped[half]) return;
      bit_index = $urandom_range(0, 263);
      if (bit_index < 256) flip_data(way, entry, bit_index);
      else if (way == 0) dut.gen_way[0].u_data.gen_side.side_q[entry][bit_index-256] ^= 1'b1;
      else dut.gen_way[1].u_data.gen_side.side_q[entry][bit_index-256] ^= 1'b1;
      ways[set][way].half_flipped[half] = 1'b1;
    end
  endtask

  task automatic flip_data(int unsigned way, int unsigned entry, int unsigned bit_index);
    if (way == 0) dut.gen_way[0].u_data.gen_macro_256.u_macro.mem[entry][bit_index] ^= 1'b1;
    else dut.gen_way[1].u_data.gen_macro_256.u_macro.mem[entry][bit_index] ^= 1'b1;
  endtask

  task automatic quiet_flip();
    fetch_hold = 1'b1;
    step();
    step();
    plant_flip();
    fetch_hold = 1'b0;
  endtask


  task automatic run_random(int unsigned cycles);
    for (int unsigned count = 0; count < cycles; count++) begin
      if ($urandom_range(0, 49) == 0) quiet_flip();
      if ($urandom_range(0, 599) == 0) flush_request = 1'b1;
      if ($urandom_range(0, 99) == 0) begin
        ar_ready_percent = $urandom_range(10, 100);
        r_gap_max = $urandom_range(0, 5);
      end
      if ($urandom_range(0, 149) == 0) upset_pending = 1'b1;
      step();
      if (count % 10000 == 9999) begin
        $display("[%0d] %0d hits, %0d misses, %0d faults, %0d parity errors, %0d flushes", cycle,
                 hits, misses, faults, parity_tag + parity_data, flushes);
      end
    end
  endtask

  // Fetch one PC alone until it hits or faults
  task automatic access (word_t pc, int unsigned limit = 300);
    int unsigned start_count = hits + faults;
    fetch_hold = 1'b1;
    for (int unsigned count = 0; count < limit && hits + faults == start_count; count++) begin
      if (ready && !f2_valid) begin
        next_pc = pc;
        fetch_hold = 1'b0;
        step();
        fetch_hold = 1'b1;
      end else begin
        step();
      end
    end
    if (hits + faults == start_count) fail($sformatf("no answer at %08x in %0d cycles", pc, limit));
  endtask

  initial begin
    automatic int name_index = 0;
    word_t line_a;
    word_t line_b;
    word_t line_c;
    int unsigned start_count;

    // Build the code columns: weight-3 values in ascending order
    for (int value = 0; value < 128 && name_index < 32; value++) begin
      if ($countones(value) == 3) begin
        hsiao_column[name_index] = 7'(value);
        name_index++;
      end
    end
    ar_ready_percent = 60;
    r_gap_max = 2;
    first_delay_max = 6;
    kill_percent = 0;
    go_percent = 100;
    drop_percent = 0;
    fetch_hold = 1'b1;
    flush_request = 1'b0;
    f2_valid = 1'b0;
    upset_pending = 1'b0;
    next_pc = CODE_BASE;
    model_reset();
    $display("[0] I-cache testbench: %0d slots, %0d KiB in %0d ways", NUM_SLOTS,
             IC_WAYS * WAY_BYTES / 1024, IC_WAYS);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    bus_rst_n = 1'b1;
    @(negedge clk);

    // Miss, refill and hit in both entries of a line
    $display("[%0d] cold miss and hits", cycle);
    line_a = CODE_BASE + 3 * LINE_BYTES;
    line_b = line_a + WAY_BYTES;
    line_c = line_a + 2 * WAY_BYTES;
    access (line_a);
    access (line_a + 32 + 4);
    if (misses != 1 || hits != 2) fail($sformatf("%0d misses for one line", misses));

    // Refill latency with a memory that never waits
    ar_ready_percent = 100;
    r_gap_max = 0;
    first_delay_max = 0;
    access (line_a + LINE_BYTES);
    $display("[%0d] miss to hit in %0d cycles with a memory that never waits", cycle,
             hit_cycle - miss_cycle);
    if (hit_cycle - miss_cycle != MISS_CYCLES)
      fail("refill latency differs from the specification");

    // A refill held back while older bundles issue starts when released, no earlier
    $display("[%0d] refill held until the bundles ahead have issued", cycle);
    go_percent = 0;
    next_pc = line_a + 2 * LINE_BYTES;
    fetch_hold = 1'b0;
    while (!pending) step();
    fetch_hold  = 1'b1;
    start_count = misses;
    repeat (HELD_CYCLES) begin
      if (arvalid) fail("refill request before its release");
      step();
    end
    go_percent = 100;
    access (line_a + 2 * LINE_BYTES);
    $display("[%0d] held miss to hit in %0d cycles", cycle, hit_cycle - miss_cycle);
    if (hit_cycle - miss_cycle != MISS_CYCLES + HELD_CYCLES + 1)
      fail("held refill latency is wrong");

    // A redirect during the hold drops the miss and keeps the victim line
    $display("[%0d] redirect while a refill is held", cycle);
    access (line_a + 2 * LINE_BYTES + WAY_BYTES);
    go_percent = 0;
    next_pc = line_a + 2 * LINE_BYTES + 2 * WAY_BYTES;
    fetch_hold = 1'b0;
    while (!pending) step();
    fetch_hold   = 1'b1;
    drop_percent = 100;
    step();
    drop_percent = 0;
    go_percent   = 100;
    if (pending || dropped != 1) fail("held refill not dropped by the redirect");
    repeat (3) step();
    if (!ready || arvalid) fail("dropped refill left the cache busy or reached the bus");
    start_count = misses;
    access (line_a + 2 * LINE_BYTES);
    access (line_a + 2 * LINE_BYTES + WAY_BYTES);
    if (misses != start_count) fail("a dropped refill evicted its victim");

    ar_ready_percent = 60;
    r_gap_max = 2;
    first_delay_max = 6;

    // Both ways of a set, then LRU: touch A, so C evicts B
    $display("[%0d] both ways and LRU", cycle);
    access (line_b);
    access (line_a);
    start_count = misses;
    access (line_c);
    access (line_a);
    if (misses != start_count + 1) fail("A was evicted instead of B");
    access (line_b);
    if (misses != start_count + 2) fail("B was not evicted");
    if (way_hits[0] == 0 || way_hits[1] == 0) fail("a way never hit");

    // Parity error in an entry of A in way 0, refetched into the same way
    $display("[%0d] planted data and tag flips", cycle);
    repeat (2) step();
    if (ways[set_of(line_a)][0].line != line_a) fail("A is not in way 0");
    flip_data(0, 2 * set_of(line_a), 17);
    ways[set_of(line_a)][0].half_flipped[0] = 1'b1;
    start_count = misses;
    access (line_a);
    if (parity_data != 1 || misses != start_count + 1) fail("data flip not refetched");

    // Tag flip in way 0, found by a hit on B in way 1
    repeat (2) step();
    dut.u_tags.gen_macro_128.u_macro.mem[set_of(line_b)][3] ^= 1'b1;
    ways[set_of(line_b)][0].tag_flipped = 1'b1;
    start_count = misses;
    access (line_b);
    if (parity_tag != 1 || misses != start_count) fail("tag flip not reported on a hit");
    access (line_a);
    if (misses != start_count + 1) fail("A not refetched after its tag flip");

    // FENCE.I: a stale line hits until the flush, then the new code is fetched
    $display("[%0d] rewritten code and FENCE.I", cycle);
    version[line_a]++;
    start_count = misses;
    access (line_a);
    if (misses != start_count) fail("rewritten line missed before the flush");
    flush_request = 1'b1;
    step();
    access (line_a);
    if (misses != start_count + 1) fail("no refetch after the flush");

    // Flush while a refill is in flight, so the line is not kept
    $display("[%0d] flush during a refill", cycle);
    next_pc = line_c;
    fetch_hold = 1'b0;
    while (!pending) step();
    fetch_hold = 1'b1;
    flush_request = 1'b1;
    step();
    while (pending) step();
    if (cancelled != 1) fail("refill not cancelled by the flush");
    start_count = misses;
    access (line_c);
    if (misses != start_count + 1) fail("cancelled line was kept");

    // Error response: the bundle faults, and the line is not kept
    $display("[%0d] refill errors", cycle);
    access (ERROR_BASE + 8);
    access (ERROR_BASE + 8);
    if (faults != 2) fail("refill error did not fault twice");

    // Core reset alone with a refill on the bus: the old beats never reach the new refill
    $display("[%0d] core reset during a refill", cycle);
    next_pc = CODE_BASE + 40 * LINE_BYTES;
    fetch_hold = 1'b0;
    while (!burst_active) step();
    fetch_hold = 1'b1;
    f2_valid = 1'b0;
    rst_n = 1'b0;
    model_reset();
    repeat (2) step();
    rst_n = 1'b1;
    start_count = misses;
    access (CODE_BASE + 40 * LINE_BYTES + WAY_BYTES);
    access (CODE_BASE + 40 * LINE_BYTES);
    if (misses != start_count + 2) fail("a refill from before the core reset was kept");

    // Bus reset alone with a refill on the bus: the bundle faults, and the next fetch refills.
    // Both ways of the set hold lines first, so the victim must not keep its old data.
    $display("[%0d] bus reset during a refill", cycle);
    access (CODE_BASE + 44 * LINE_BYTES + WAY_BYTES);
    access (CODE_BASE + 44 * LINE_BYTES + 2 * WAY_BYTES);
    next_pc = CODE_BASE + 44 * LINE_BYTES;
    fetch_hold = 1'b0;
    while (!burst_active) step();
    fetch_hold = 1'b1;
    pending_error = 1'b1;
    bus_rst_n = 1'b0;
    repeat (2) step();
    bus_rst_n   = 1'b1;
    start_count = faults;
    access (CODE_BASE + 44 * LINE_BYTES);
    if (faults != start_count + 1) fail("bus reset did not end the refill in a fault");
    access (CODE_BASE + 44 * LINE_BYTES);
    start_count = misses;
    access (CODE_BASE + 44 * LINE_BYTES + 2 * WAY_BYTES);
    access (CODE_BASE + 44 * LINE_BYTES + WAY_BYTES);
    if (misses != start_count + 1) fail("the cut refill's victim was kept");

    // Random traffic with redirects, flushes, flips and copy upsets
    $display("[%0d] random traffic", cycle);
    kill_percent = 5;
    go_percent = 60;
    drop_percent = 5;
    next_pc = random_pc();
    run_random(RANDOM_CYCLES);
    kill_percent = 0;
    go_percent   = 100;
    drop_percent = 0;
    fetch_hold   = 1'b1;
    repeat (50) step();

    $display("[%0d] totals: %0d hits (way 0 %0d, way 1 %0d), %0d misses, %0d evictions", cycle,
             hits, way_hits[0], way_hits[1], misses, evictions);
    $display("[%0d] totals: %0d tag and %0d data parity errors, %0d faults, %0d flushes", cycle,
             parity_tag, parity_data, faults, flushes);
    $display("[%0d] totals: %0d refills (%0d cancelled, longest %0d cycles), %0d killed checks",
             cycle, refills, cancelled, max_refill_cycles, kills);
    $display("[%0d] totals: %0d single-copy upsets of the valid bits", cycle, copy_flips);
    $display("[%0d] totals: %0d held refills, %0d dropped in the hold", cycle, waits, dropped);
    if (hits < 3000 || misses < 1000 || evictions < 200 || parity_tag < 20 || parity_data < 20
        || faults < 20 || flushes < 30 || cancelled < 5 || kills < 200 || copy_flips < 100
        || waits < 200 || dropped < 20) begin
      fail("a corner of the test was not reached");
    end

    if (errors != 0) begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1, "I-cache testbench failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
