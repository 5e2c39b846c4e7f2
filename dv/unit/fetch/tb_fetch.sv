// Fetch unit testbench

module tb_fetch;

  import cor_pkg::*;
  import cor_fe_pkg::*;

  parameter int unsigned NUM_SLOTS = 8;
  parameter int unsigned ITCM_BYTES = 128 * 1024;
  parameter int unsigned RANDOM_CYCLES = 20000;

  localparam int unsigned BUNDLE_BYTES = 4 * NUM_SLOTS;
  localparam int unsigned WORDS = ITCM_BYTES / 4;
  localparam int unsigned ROWS = WORDS / NUM_SLOTS;
  localparam int unsigned MACRO_WORDS = 2048;
  localparam int unsigned MACRO_ROWS = (ROWS + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam int unsigned BTB_ENTRIES = 64;
  localparam int unsigned REGION_BUNDLES = 160;
  localparam int unsigned REGION_BYTES = REGION_BUNDLES * BUNDLE_BYTES;
  localparam int unsigned FIX_SETTLE_CYCLES = 7;
  localparam word_t CODE_BASE = 32'h6000_0000;
  localparam int unsigned CODE_BYTES = 32 * 1024;
  localparam word_t ERROR_BASE = 32'h6000_7000;

  import "DPI-C" function int tb_ram_count(input string tag);
  import "DPI-C" context function int tb_ram_write(
    input string tag,
    input int column,
    input int row,
    input int index,
    input longint unsigned codeword
  );
  import "DPI-C" context function int tb_ram_read(
    input string tag,
    input int column,
    input int row,
    input int index,
    output longint unsigned codeword
  );

  // Clock and DUT ports
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  word_t boot_addr = '0;
  logic fetch_enable = 1'b0;
  logic redirect_valid = 1'b0;
  word_t redirect_pc = '0;
  logic fe_valid;
  fe_bundle_t fe_bundle;
  logic de_ready = 1'b0;
  logic btb_upd_valid = 1'b0;
  word_t btb_upd_pc = '0;
  logic btb_upd_taken = 1'b0;
  word_t btb_upd_target = '0;
  logic itcm_fix_valid = 1'b0;
  word_t itcm_fix_addr = '0;
  logic tcm_init = 1'b0;
  logic itcm_init_busy;
  reg_rsp_t phase_rsp;
  logic phase_parity;
  logic dma_ready;
  logic dma_done_valid;
  cor_bus_pkg::dma_done_t dma_done;
  logic dma_idle;
  logic icache_flush = 1'b0;
  logic icache_parity;
  logic rf_valid;
  word_t rf_addr;
  logic rf_ready = 1'b0;
  logic rf_beat = 1'b0;
  logic [cor_bus_pkg::AXI_DATA_W-1:0] rf_data = '0;
  logic rf_last = 1'b0;
  logic rf_err = 1'b0;

  always #5 clk = ~clk;

  cor_fetch #(
      .NUM_SLOTS (NUM_SLOTS),
      .ITCM_BYTES(ITCM_BYTES)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .boot_addr_i     (boot_addr),
      .fetch_enable_i  (fetch_enable),
      .redirect_valid_i(redirect_valid),
      .redirect_pc_i   (redirect_pc),
      .default_mode_i  (MODE_OPPORTUNISTIC),
      .phase_req_i     ('0),
      .phase_rsp_o     (phase_rsp),
      .phase_parity_o  (phase_parity),
      .fe_valid_o      (fe_valid),
      .fe_bundle_o     (fe_bundle),
      .de_ready_i      (de_ready),
      .ahead_done_i    (1'b1),
      .btb_upd_valid_i (btb_upd_valid),
      .btb_upd_pc_i    (btb_upd_pc),
      .btb_upd_taken_i (btb_upd_taken),
      .btb_upd_target_i(btb_upd_target),
      .itcm_fix_valid_i(itcm_fix_valid),
      .itcm_fix_addr_i (itcm_fix_addr),
      .icache_flush_i  (icache_flush),
      .icache_parity_o (icache_parity),
      .rf_valid_o      (rf_valid),
      .rf_addr_o       (rf_addr),
      .rf_ready_i      (rf_ready),
      .rf_beat_i       (rf_beat),
      .rf_data_i       (rf_data),
      .rf_last_i       (rf_last),
      .rf_err_i        (rf_err),
      .tcm_init_i      (tcm_init),
      .tcm_block_i     (1'b0),
      .itcm_init_busy_o(itcm_init_busy),
      .loop_committed_i  ('0),
      .loop_wb_restore_i (1'b0),
      .loop_ex1_restore_i(1'b0),
      .loop_ex1_count_i  ('0),
      .loop_ex1_through_i('0),
      .loop_ex1_taken_i  (1'b0),
      .mpu_addr_o      (),
      .mpu_deny_i      (1'b0),
      .replay_window_i (1'b0),
      .dma_valid_i     (1'b0),
      .dma_beat_i      ('0),
      .dma_ready_o     (dma_ready),
      .dma_done_valid_o(dma_done_valid),
      .dma_done_o      (dma_done),
      .dma_idle_o      (dma_idle)
  );

  // Reference code, written from the specification
  logic [6:0] hsiao_column[32];
  cw32_t nop_cw;

  function automatic cw32_t encode(word_t data);
    logic [6:0] check = '0;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      if (data[bit_index]) check ^= hsiao_column[bit_index];
    end
    return {check, data};
  endfunction

  function automatic uclass_e model_class(cw32_t cw);
    logic [6:0] funct7 = cw[31:25];
    if (cw == nop_cw) return UC_NOP;
    case (cw[6:0])
      7'h03, 7'h23: return UC_MEM;
      7'h63, 7'h67, 7'h6f: return UC_CTRL;
      7'h73, 7'h0f: return UC_SYS;
      7'h13, 7'h17, 7'h37: return UC_ALU;
      7'h33: return (funct7 == 7'h01) ? UC_MUL : UC_ALU;
      7'h0b: return (funct7 == 7'h10 || funct7 == 7'h11) ? UC_MUL : UC_ALU;
      7'h2b: return (funct7 == 7'h10) ? UC_SYS : UC_MUL;
      default: return UC_BAD;
    endcase
  endfunction

  function automatic bit in_itcm(word_t pc);
    return pc - ITCM_BASE < ITCM_BYTES;
  endfunction

  // Code outside the ITCM: every device address, each word a function of its address
  function automatic bit in_cache(word_t pc);
    return pc[31:20] != ITCM_BASE[31:20] && pc[31:20] != DTCM_BASE[31:20]
           && pc[31:16] != LRW_BASE[31:16];
  endfunction

  function automatic word_t external_word(word_t addr);
    return (addr * 32'h9E37_79B9) ^ 32'h0F0F_1234;
  endfunction

  function automatic bit error_line(word_t addr);
    return addr[31:10] == ERROR_BASE[31:10];
  endfunction

  function automatic word_t bundle_base(word_t pc);
    return pc & ~word_t'(BUNDLE_BYTES - 1);
  endfunction

  // Model state
  cw32_t image[WORDS];
  cw32_t alternates[int][$];
  bit btb_valid[BTB_ENTRIES];
  word_t btb_bundle[BTB_ENTRIES];
  word_t btb_target[BTB_ENTRIES];
  word_t expected_pc;
  bit expected_stopped;

  int unsigned cycle;
  int unsigned errors;
  int unsigned started_cycles;
  int unsigned since_redirect;
  int unsigned since_fix;
  int unsigned stopped_cycles;
  bit previous_offer;
  bit previous_ready;
  bit previous_redirect;
  fe_bundle_t previous_bundle;

  // Coverage counts
  int unsigned bundles;
  int unsigned redirects;
  int unsigned inner_entries;
  int unsigned btb_hits;
  int unsigned btb_cache_hits;
  int unsigned faults;
  int unsigned fixes_checked;
  int unsigned stall_cycles;
  int unsigned skid_full_cycles;
  int unsigned redirects_with_skid;
  int unsigned redirects_while_busy;
  int unsigned flipped_nops;
  int unsigned cached_bundles;
  int unsigned refill_faults;
  int unsigned refills;
  int unsigned flushes;
  int unsigned since_cache_wait;

  // Pending fixes and their expected results
  int fix_word[$];
  cw32_t fix_result[$];
  int unsigned fix_due[$];
  bit force_redirect;
  bit btb_upd_valid_last;
  bit burst_next;

  task automatic fail(string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
    if (errors >= 10) begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1, "too many errors");
    end
  endtask

  // Word access through the RAM hooks
  task automatic poke(int word, cw32_t cw);
    int column = word % NUM_SLOTS;
    int line = word / NUM_SLOTS;
    if (tb_ram_write("itcm", column, line / MACRO_WORDS, line % MACRO_WORDS, 64'(cw)) == 0) begin
      $fatal(1, "no ITCM macro holds word %0d", word);
    end
  endtask

  function automatic cw32_t peek(int word);
    longint unsigned value;
    int column = word % NUM_SLOTS;
    int line = word / NUM_SLOTS;
    if (tb_ram_read("itcm", column, line / MACRO_WORDS, line % MACRO_WORDS, value) == 0) begin
      $fatal(1, "no ITCM macro holds word %0d", word);
    end
    return value[38:0];
  endfunction

  // Random operation words, NOPs and near-NOPs included
  function automatic cw32_t random_cw();
    logic [6:0] opcodes[13] = '{
        7'h03,
        7'h23,
        7'h63,
        7'h67,
        7'h6f,
        7'h73,
        7'h0f,
        7'h13,
        7'h17,
        7'h37,
        7'h33,
        7'h0b,
        7'h2b
    };
    logic [6:0] funct7s[6] = '{7'h00, 7'h01, 7'h10, 7'h11, 7'h0c, 7'h20};
    int pick = $urandom_range(0, 99);
    word_t data;
    cw32_t cw;
    if (pick < 25) begin
      data = NOP_WORD;
    end else if (pick < 30) begin
      data = 32'h0000_0093;
    end else if (pick < 38) begin
      data = $urandom;
    end else begin
      data = $urandom;
      data[6:0] = opcodes[$urandom_range(0, 12)];
      data[31:25] = funct7s[$urandom_range(0, 5)];
    end
    cw = encode(data);
    if ($urandom_range(0, 99) < 6) begin
      cw[$urandom_range(0, 38)] ^= 1'b1;
    end
    return cw;
  endfunction

  task automatic load_image();
    $display("[%0d] loading a random ITCM image of %0d words", cycle, WORDS);
    for (int word = 0; word < int'(WORDS); word++) begin
      image[word] = random_cw();
      poke(word, image[word]);
    end
    alternates.delete();
  endtask

  task automatic model_reset();
    for (int entry = 0; entry < int'(BTB_ENTRIES); entry++) btb_valid[entry] = 1'b0;
    expected_pc = boot_addr;
    expected_stopped = 1'b0;
    started_cycles = 0;
    since_redirect = 1000;
    since_fix = 1000;
    stopped_cycles = 0;
    previous_offer = 1'b0;
    force_redirect = 1'b0;
    btb_upd_valid_last = 1'b0;
    burst_next = 1'b0;
    fix_word.delete();
    fix_result.delete();
    fix_due.delete();
  endtask

  // Compare one transferred bundle against the model
  task automatic check_bundle();
    int entry;
    bit hit;
    bit fault;
    int base_word;
    uclass_e expected_class;
    logic parity;
    fault = in_cache(expected_pc) ? error_line(expected_pc) : !in_itcm(expected_pc);
    entry = int'((expected_pc / BUNDLE_BYTES) % BTB_ENTRIES);
    hit   = !fault && btb_valid[entry] && btb_bundle[entry] == bundle_base(expected_pc);

    if (fe_bundle.pc !== expected_pc) begin
      fail($sformatf("bundle PC %08x, expected %08x", fe_bundle.pc, expected_pc));
    end
    if (fe_bundle.fetch_fault !== fault) begin
      fail($sformatf("fetch fault %0b at %08x", fe_bundle.fetch_fault, expected_pc));
    end
    if (fe_bundle.pred.taken !== hit || (hit && fe_bundle.pred.target !== btb_target[entry])) begin
      fail($sformatf(
           "prediction %0b/%08x at %08x, expected %0b/%08x",
           fe_bundle.pred.taken,
           fe_bundle.pred.target,
           expected_pc,
           hit,
           btb_target[entry]
           ));
    end

    base_word = int'((bundle_base(expected_pc) - ITCM_BASE) / 4);
    for (int slot = 0; slot < int'(MAX_SLOTS); slot++) begin
      cw32_t cw = fe_bundle.cw[slot];
      if (slot >= int'(NUM_SLOTS)) begin
        if (fe_bundle.is_nop[slot] !== 1'b1) fail($sformatf("slot %0d not built but no NOP", slot));
        continue;
      end
      if (!fault && in_cache(expected_pc)) begin
        cw32_t expected_cw = encode(external_word(bundle_base(expected_pc) + 4 * slot));
        if (cw !== expected_cw) begin
          fail($sformatf(
               "slot %0d of %08x holds %010x, expected %010x", slot, expected_pc, cw, expected_cw));
        end
      end else if (!fault) begin
        bit match = (cw === image[base_word+slot]);
        if (alternates.exists(base_word + slot)) begin
          cw32_t options[$] = alternates[base_word+slot];
          foreach (options[index]) match |= (cw === options[index]);
        end
        if (!match) begin
          fail($sformatf(
               "slot %0d of %08x holds %010x, expected %010x",
               slot,
               expected_pc,
               cw,
               image[base_word+slot]
               ));
        end
      end
      if (cw[31:0] == NOP_WORD && cw != nop_cw) flipped_nops++;
      if (fe_bundle.is_nop[slot] !== (cw == nop_cw)) begin
        fail($sformatf("slot %0d NOP flag %0b for %010x", slot, fe_bundle.is_nop[slot], cw));
      end
      expected_class = model_class(cw);
      if (fe_bundle.uclass[slot] !== expected_class) begin
        fail($sformatf(
             "slot %0d class %0d for %010x, expected %0d",
             slot,
             fe_bundle.uclass[slot],
             cw,
             expected_class
             ));
      end
    end

    parity = ^{fe_bundle.is_nop, fe_bundle.uclass, fe_bundle.fetch_fault};
    if (fe_bundle.flag_parity !== parity) begin
      fail($sformatf("flag parity wrong at %08x", expected_pc));
    end

    // Take the default mode, since the phase table is left empty
    if (fe_bundle.mode !== MODE_OPPORTUNISTIC || fe_bundle.mode_parity !== ^MODE_OPPORTUNISTIC)
    begin
      fail($sformatf(
           "mode %0d parity %0b at %08x", fe_bundle.mode, fe_bundle.mode_parity, expected_pc));
    end

    bundles++;
    if (!fault && in_cache(expected_pc)) cached_bundles++;
    if (expected_pc != bundle_base(expected_pc)) inner_entries++;
    if (hit) btb_hits++;
    if (hit && in_cache(expected_pc)) btb_cache_hits++;
    if (fault) begin
      faults++;
      if (in_cache(expected_pc)) refill_faults++;
      expected_stopped = 1'b1;
    end else if (hit) begin
      expected_pc = btb_target[entry];
    end else begin
      expected_pc = bundle_base(expected_pc) + BUNDLE_BYTES;
    end
  endtask

  // Check the cycle after the inputs settle
  bit trace;

  task automatic check_cycle();
    cycle++;
    if (trace) begin
      $display("[%0d] reset %0b redirect %0b/%08x valid %0b ready %0b pc %08x expected %08x", cycle,
               rst_n, redirect_valid, redirect_pc, fe_valid, de_ready, fe_bundle.pc, expected_pc);
    end
    if (!rst_n) begin
      if (fe_valid !== 1'b0) fail("bundle offered in reset");
      previous_offer = 1'b0;
      return;
    end
    if (itcm_init_busy && fe_valid) fail("bundle offered while the ITCM is cleared");
    if (dma_done_valid !== 1'b0) fail("unbuilt ports are not quiet");

    if (previous_offer && !previous_ready && !redirect_valid) begin
      if (!fe_valid || fe_bundle !== previous_bundle)
        fail("offered bundle changed before it was taken");
    end

    if (fetch_enable && !itcm_init_busy) started_cycles++;
    sample_refill();
    if (dut.u_icache.refill_busy || dut.cache_miss) since_cache_wait = 0;
    else since_cache_wait++;

    if (redirect_valid) begin
      if (fe_valid) fail("bundle offered in a redirect cycle");
      if (dut.skid_count != 0) redirects_with_skid++;
      if (!dut.u_itcm.fetch_ready_o) redirects_while_busy++;
      expected_pc = redirect_pc;
      expected_stopped = 1'b0;
      since_redirect = 0;
      redirects++;
    end else begin
      since_redirect++;
      if (expected_stopped && fe_valid) fail("bundle offered after a fetch fault");
      if (fe_valid && de_ready) check_bundle();
      if (started_cycles >= 3 && !expected_stopped && since_fix >= 5 && since_redirect >= 1
          && since_cache_wait >= 3          && !fe_valid) begin
        fail("no bundle offered in a cycle where fetch should stream");
      end
    end

    // Count the corners reached
    if (fe_valid && !de_ready) stall_cycles++;
    if (dut.skid_count == 2) skid_full_cycles++;
    stopped_cycles = expected_stopped ? stopped_cycles + 1 : 0;
    since_fix++;

    // Apply the BTB update of this cycle
    if (btb_upd_valid) begin
      int entry = int'((btb_upd_pc / BUNDLE_BYTES) % BTB_ENTRIES);
      if (btb_upd_taken) begin
        btb_valid[entry]  = 1'b1;
        btb_bundle[entry] = bundle_base(btb_upd_pc);
        btb_target[entry] = btb_upd_target;
      end else if (btb_valid[entry] && btb_bundle[entry] == bundle_base(btb_upd_pc)) begin
        btb_valid[entry] = 1'b0;
      end
    end

    previous_offer = fe_valid;
    previous_ready = de_ready;
    previous_redirect = redirect_valid;
    previous_bundle = fe_bundle;
  endtask

  // Refill memory: random ready, gaps between beats, SLVERR on the second beat of an error line
  bit burst_active;
  word_t burst_addr;
  int unsigned burst_beat;
  int unsigned burst_delay;

  task automatic drive_refill();
    rf_ready = $urandom_range(0, 99) < 60;
    rf_beat  = 1'b0;
    rf_last  = 1'b0;
    rf_err   = 1'b0;
    if (burst_active) begin
      if (burst_delay > 0) begin
        burst_delay--;
      end else begin
        rf_beat = 1'b1;
        rf_last = burst_beat == 3;
        rf_err  = error_line(burst_addr) && burst_beat == 1;
        for (int word = 0; word < 4; word++) begin
          rf_data[32*word+:32] = external_word(burst_addr + 16 * burst_beat + 4 * word);
        end
      end
    end
  endtask

  task automatic sample_refill();
    if (rf_valid && rf_ready) begin
      if (burst_active) fail("second refill while one is outstanding");
      if (rf_addr[5:0] != 0 || !in_cache(rf_addr)) fail($sformatf("refill of %08x", rf_addr));
      burst_active = 1'b1;
      burst_addr   = rf_addr;
      burst_beat   = 0;
      burst_delay  = $urandom_range(1, 8);
      refills++;
    end else if (rf_beat) begin
      burst_beat++;
      if (rf_last) burst_active = 1'b0;
      burst_delay = $urandom_range(0, 3);
    end
  endtask

  // Upset one copy of a triplicated register between two clock edges, one upset at a time
  int unsigned upsets;
  int unsigned since_upset;
  bit upset_pending;
  word_t [2:0] upset_pc;
  logic [2:0] upset_flags;
  logic [2:0][1:0] upset_count;

  task automatic apply_upset();
    int copy = $urandom_range(0, 2);
    upset_pc = dut.pc_q;
    upset_count = dut.skid_count_q;
    case ($urandom_range(
        0, 4
    ))
      0: begin
        upset_pc[copy] = $urandom;
        force dut.pc_q = upset_pc;
      end
      1: begin
        upset_flags = dut.started_q ^ (3'b001 << copy);
        force dut.started_q = upset_flags;
      end
      2: begin
        upset_flags = dut.stopped_q ^ (3'b001 << copy);
        force dut.stopped_q = upset_flags;
      end
      3: begin
        upset_flags = dut.f2_valid_q ^ (3'b001 << copy);
        force dut.f2_valid_q = upset_flags;
      end
      default: begin
        upset_count[copy] = ~upset_count[copy];
        force dut.skid_count_q = upset_count;
      end
    endcase
    upsets++;
  endtask

  task automatic release_upset();
    release dut.pc_q;
    release dut.started_q;
    release dut.stopped_q;
    release dut.f2_valid_q;
    release dut.skid_count_q;
  endtask

  // One clock cycle: inputs at the falling edge, checks before the rising edge
  task automatic step();
    #2;
    check_cycle();
    if (upset_pending) begin
      @(posedge clk);
      #1;
      apply_upset();
      upset_pending = 1'b0;
    end
    @(negedge clk);
    release_upset();
    btb_upd_valid_last = btb_upd_valid;
    redirect_valid = 1'b0;
    btb_upd_valid = 1'b0;
    itcm_fix_valid = 1'b0;
    icache_flush = 1'b0;
    drive_refill();
  endtask

  // Random targets: mostly the hot region, then external code, the ITCM end and fault regions
  function automatic word_t random_target();
    int pick = $urandom_range(0, 99);
    if (pick < 45) return ITCM_BASE + 4 * $urandom_range(0, REGION_BYTES / 4 - 1);
    if (pick < 70) return CODE_BASE + 4 * $urandom_range(0, 255);
    if (pick < 75) return CODE_BASE + 4 * $urandom_range(0, CODE_BYTES / 4 - 1);
    if (pick < 81) return ITCM_BASE + ITCM_BYTES - 4 * $urandom_range(1, 3 * NUM_SLOTS);
    if (pick < 86) return ITCM_BASE + 4 * $urandom_range(0, WORDS - 1);
    if (pick < 88) return ERROR_BASE + 4 * $urandom_range(0, 255);
    if (pick < 92) return ITCM_BASE + ITCM_BYTES + 4 * $urandom_range(0, 255);
    if (pick < 96) return DTCM_BASE + 4 * $urandom_range(0, 255);
    if (pick < 97) return LRW_BASE + 4 * $urandom_range(0, 255);
    return {$urandom} & ~word_t'(3);
  endfunction

  // Pick a clean codeword in the hot region, away from pending fixes
  function automatic int clean_word();
    int word;
    do begin
      word = $urandom_range(0, REGION_BYTES / 4 - 1);
    end while (image[word] != encode(
        image[word][31:0]
    ) || alternates.exists(
        word
    ));
    return word;
  endfunction

  // Corrupt a word, ask for its correction and remember the expected result
  task automatic start_fix(int word);
    cw32_t old_cw = image[word];
    cw32_t bad_cw = old_cw;
    cw32_t good_cw;
    int kind = $urandom_range(0, 3);
    int first_bit = $urandom_range(0, 38);
    int second_bit = (first_bit + $urandom_range(1, 38)) % 39;
    if (kind <= 1) bad_cw[first_bit] ^= 1'b1;
    if (kind == 2) begin
      bad_cw[first_bit] ^= 1'b1;
      bad_cw[second_bit] ^= 1'b1;
    end

    // A single flip is corrected, and a double flip or a clean word stays as it is.
    good_cw = (kind <= 1) ? old_cw : bad_cw;

    poke(word, bad_cw);
    alternates[word].push_back(bad_cw);
    alternates[word].push_back(good_cw);
    fix_word.push_back(word);
    fix_result.push_back(good_cw);
    fix_due.push_back(cycle + FIX_SETTLE_CYCLES);
    itcm_fix_valid = 1'b1;
    itcm_fix_addr = ITCM_BASE + 4 * word;
    since_fix = 0;
  endtask

  // Check finished fixes through the RAM hooks
  task automatic settle_fixes();
    while (fix_due.size() > 0 && fix_due[0] <= cycle) begin
      int word = fix_word.pop_front();
      cw32_t expected = fix_result.pop_front();
      cw32_t actual = peek(word);
      void'(fix_due.pop_front());
      if (actual !== expected) begin
        fail($sformatf(
             "ITCM word %0d holds %010x after correction, expected %010x", word, actual, expected));
      end
      image[word] = expected;
      fixes_checked++;
      force_redirect = 1'b1;
    end
  endtask

  // Choose the inputs of the next cycle
  int unsigned ready_mode;
  int unsigned stall_left;
  bit previous_upd;

  task automatic drive_random();
    // Vary how often decode takes a bundle
    if ($urandom_range(0, 199) == 0) ready_mode = $urandom_range(0, 3);
    case (ready_mode)
      0: de_ready = 1'b1;
      1: de_ready = $urandom_range(0, 1) != 0;
      2: de_ready = $urandom_range(0, 9) != 0;
      default: begin
        if (stall_left > 0) begin
          stall_left--;
          de_ready = 1'b0;
        end else begin
          de_ready = 1'b1;
          if ($urandom_range(0, 9) == 0) stall_left = $urandom_range(1, 20);
        end
      end
    endcase

    settle_fixes();
    previous_upd = btb_upd_valid_last;
    if (started_cycles < 3) return;
    if ($urandom_range(0, 999) < 3) begin
      icache_flush = 1'b1;
      flushes++;
    end

    // Redirect after a BTB update, on settling a fix, after a stop, or at random
    if (force_redirect && fix_due.size() == 0) begin
      force_redirect = 1'b0;
      alternates.delete();
      redirect_valid = 1'b1;
      redirect_pc = random_target();
    end else if (previous_upd) begin
      redirect_valid = 1'b1;
      redirect_pc = random_target();
    end else if (burst_next) begin
      burst_next = 1'b0;
      start_fix(clean_word());
    end else if (stopped_cycles > 8 || $urandom_range(0, 99) < 3) begin
      if (!force_redirect) begin
        redirect_valid = 1'b1;
        redirect_pc = random_target();
      end
    end else if ($urandom_range(0, 99) < 3 && !force_redirect) begin
      btb_upd_valid = 1'b1;
      btb_upd_pc = ITCM_BASE + BUNDLE_BYTES * $urandom_range(0, REGION_BUNDLES - 1);
      if ($urandom_range(0, 3) == 0) btb_upd_pc = CODE_BASE + BUNDLE_BYTES * $urandom_range(0, 31);
      btb_upd_taken = $urandom_range(0, 9) < 8;
      btb_upd_target = random_target();
      if ($urandom_range(0, 1) != 0) begin
        btb_upd_target = ITCM_BASE + 4 * $urandom_range(0, REGION_BYTES / 4 - 1);
      end
    end else if ($urandom_range(0, 199) < 2 && fix_due.size() == 0 && !force_redirect) begin
      start_fix(clean_word());
      burst_next = $urandom_range(0, 2) == 0;
    end
  endtask

  task automatic run_random(int unsigned cycles);
    for (int unsigned count = 0; count < cycles; count++) begin
      drive_random();
      since_upset++;
      if ($urandom_range(0, 99) == 0 && since_upset > 4) begin
        upset_pending = 1'b1;
        since_upset   = 0;
      end
      step();
      if (count % 5000 == 4999) begin
        $display("[%0d] %0d bundles, %0d redirects, %0d BTB hits, %0d faults, %0d fixes", cycle,
                 bundles, redirects, btb_hits, faults, fixes_checked);
      end
    end
  endtask

  // Clear the ITCM after a reset and check it through the hooks
  task automatic check_cleared(int unsigned busy_cycles);
    int bad = 0;
    if (busy_cycles < ROWS || busy_cycles > ROWS + 2) begin
      fail($sformatf("ITCM clearing took %0d cycles for %0d rows", busy_cycles, ROWS));
    end
    for (int word = 0; word < int'(WORDS); word++) begin
      if (peek(word) !== '0) bad++;
      image[word] = '0;
    end
    if (bad != 0) fail($sformatf("%0d ITCM words not cleared", bad));
    alternates.delete();
  endtask

  task automatic reset_core(bit init, bit enable, word_t boot);
    #1;
    rst_n = 1'b0;
    tcm_init = init;
    fetch_enable = enable;
    boot_addr = boot;
    redirect_valid = 1'b0;
    btb_upd_valid = 1'b0;
    itcm_fix_valid = 1'b0;
    icache_flush = 1'b0;
    burst_active = 1'b0;
    rf_beat = 1'b0;
    rf_ready = 1'b0;
    repeat (3) @(negedge clk);

    // Take over what an interrupted correction left in the ITCM
    foreach (fix_word[index]) image[fix_word[index]] = peek(fix_word[index]);
    alternates.delete();
    model_reset();
    rst_n = 1'b1;
  endtask

  initial begin
    int unsigned busy_cycles;
    int found;
    int name_index;
    name_index = 0;
    trace = $test$plusargs("trace");
    since_upset = 0;
    upset_pending = 1'b0;
    previous_upd = 1'b0;
    burst_next = 1'b0;
    btb_upd_valid_last = 1'b0;
    burst_active = 1'b0;
    since_cache_wait = 0;
    ready_mode = 0;
    stall_left = 0;

    // Build the code columns: weight-3 values in ascending order
    for (int value = 0; value < 128 && name_index < 32; value++) begin
      if ($countones(value) == 3) begin
        hsiao_column[name_index] = 7'(value);
        name_index++;
      end
    end
    nop_cw = encode(32'h0000_0013);

    #1;
    found = tb_ram_count("itcm");
    $display("[0] fetch testbench: %0d slots, %0d KiB ITCM, %0d macros registered", NUM_SLOTS,
             ITCM_BYTES / 1024, found);
    if (found != int'(NUM_SLOTS * MACRO_ROWS)) begin
      $display("TEST FAILED");
      $fatal(1, "expected %0d ITCM macros, found %0d", NUM_SLOTS * MACRO_ROWS, found);
    end

    // Clearing at reset release, fetch held off
    $display("[%0d] reset with ITCM clearing", cycle);
    load_image();
    @(negedge clk);
    reset_core(1'b1, 1'b0, ITCM_BASE + 4 * NUM_SLOTS * 3 + 4);
    busy_cycles = 0;
    do begin
      de_ready = 1'b1;
      step();
      if (itcm_init_busy) busy_cycles++;
    end while (itcm_init_busy || busy_cycles == 0);
    check_cleared(busy_cycles);
    $display("[%0d] ITCM cleared in %0d cycles", cycle, busy_cycles);
    repeat (20) step();
    if (bundles != 0) fail("fetch started without fetch enable");

    // Start at the boot address inside a bundle, decode always ready
    load_image();
    fetch_enable = 1'b1;
    for (int count = 0; count < 200; count++) step();
    $display("[%0d] %0d bundles fetched in order from the boot address", cycle, bundles);
    if (bundles < 190) fail("fetch did not sustain one bundle per cycle");

    // Random traffic
    run_random(RANDOM_CYCLES);

    // Reset in mid traffic, no clearing, new boot address
    $display("[%0d] reset in mid traffic", cycle);
    reset_core(1'b0, 1'b1, ITCM_BASE + 4 * $urandom_range(0, REGION_BYTES / 4 - 1));
    run_random(RANDOM_CYCLES / 2);

    // Reset with clearing while fetch is enabled
    $display("[%0d] reset in mid traffic with ITCM clearing", cycle);
    reset_core(1'b1, 1'b1, ITCM_BASE + ITCM_BYTES - BUNDLE_BYTES * 4);
    busy_cycles = 0;
    do begin
      de_ready = 1'b1;
      step();
      if (itcm_init_busy) busy_cycles++;
    end while (itcm_init_busy || busy_cycles == 0);
    check_cleared(busy_cycles);
    for (int count = 0; count < 20; count++) step();

    // Require every corner to have been reached
    $display(
        "[%0d] totals: %0d bundles, %0d redirects (%0d with parked bundles), %0d inner entries",
        cycle, bundles, redirects, redirects_with_skid, inner_entries);
    $display(
        "[%0d] totals: %0d BTB hits, %0d faults, %0d fixes, %0d stall cycles, %0d full-skid cycles",
        cycle, btb_hits, faults, fixes_checked, stall_cycles, skid_full_cycles);
    $display("[%0d] totals: %0d BTB hits in cached code", cycle, btb_cache_hits);
    $display("[%0d] totals: %0d redirects while the ITCM port was taken, %0d flipped NOP words",
             cycle, redirects_while_busy, flipped_nops);
    $display("[%0d] totals: %0d single-copy upsets of the fetch state", cycle, upsets);
    $display("[%0d] totals: %0d cached bundles, %0d refills, %0d refill faults, %0d flushes",
             cycle, cached_bundles, refills, refill_faults, flushes);
    if (redirects < 100 || redirects_with_skid < 10 || redirects_while_busy < 5 || flipped_nops < 5
        || upsets < 100 || inner_entries < 50 || btb_hits < 100 || btb_cache_hits < 20
        || faults < 20 || fixes_checked < 10 || stall_cycles < 1000 || skid_full_cycles < 100
        || cached_bundles < 500 || refills < 200 || refill_faults < 5 || flushes < 10) begin
      fail("a corner of the test was not reached");
    end

    if (errors != 0) begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1, "fetch testbench failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
