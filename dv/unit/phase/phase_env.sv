// Phase table environment for one build

module phase_env
  import cor_pkg::*;
#(
    parameter int unsigned NUM_SLOTS     = 8,
    parameter int unsigned PHASE_ENTRIES = 64,
    parameter int unsigned SEED          = 1,
    parameter string       NAME          = "8 slots, 64 entries"
) (
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned BUNDLE_BYTES = 4 * NUM_SLOTS;
  localparam int unsigned SPAN_BUNDLES = 256;
  localparam int unsigned RANDOM_WRITES = 3000;
  localparam int unsigned RANDOM_LOOKUPS = 20000;
  localparam int unsigned FLIPS = 200;
  localparam int unsigned NUM_COPIES = 3;

  // Clock, reset and DUT ports
  logic     clk;
  logic     rst_n;
  reg_req_t req;
  reg_rsp_t rsp;
  logic     lookup;
  word_t    lookup_pc;
  mode_e    default_mode;
  mode_e    mode;
  logic     mode_parity;
  logic     parity_event;

  initial clk = 1'b0;
  always #5 clk = !clk;

  cor_phase_table #(
      .NUM_SLOTS    (NUM_SLOTS),
      .PHASE_ENTRIES(PHASE_ENTRIES)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .reg_req_i     (req),
      .reg_rsp_o     (rsp),
      .lookup_i      (lookup),
      .lookup_pc_i   (lookup_pc),
      .default_mode_i(default_mode),
      .mode_o        (mode),
      .mode_parity_o (mode_parity),
      .parity_event_o(parity_event)
  );

  int errors;
  int checks;
  int events_seen;
  int events_expected;
  int hits_by_entry;
  int overlap_lookups;
  int error_lookups;
  int default_lookups;

  assign errors_o = errors;

  function automatic void fail(string message);
    errors++;
    $display("FAIL [%s] %s", NAME, message);
  endfunction

  // Reference table, written from the specification
  word_t       ref_start[PHASE_ENTRIES];
  word_t       ref_limit[PHASE_ENTRIES];
  logic        ref_valid[PHASE_ENTRIES];
  logic  [1:0] ref_mode [PHASE_ENTRIES];

  function automatic word_t register_value(int entry, int field);
    word_t value;
    value = '0;
    unique case (field)
      0: value = ref_start[entry];
      1: value = ref_limit[entry];
      default: begin
        value[0]   = ref_valid[entry];
        value[2:1] = ref_mode[entry];
      end
    endcase
    return value;
  endfunction

  // Mode of a bundle: lowest valid entry holding it
  function automatic mode_e ref_lookup(word_t pc, mode_e fallback, output int decided_by,
                                       output int holders);
    word_t bundle_pc;
    bundle_pc  = pc & ~word_t'(BUNDLE_BYTES - 1);
    decided_by = -1;
    holders    = 0;
    for (int n = 0; n < PHASE_ENTRIES; n++) begin
      if (ref_valid[n] && ref_start[n] <= bundle_pc && bundle_pc < ref_limit[n]) begin
        holders++;
        if (decided_by < 0) decided_by = n;
      end
    end
    if (decided_by < 0) return fallback;
    if (ref_mode[decided_by] == 2'd3) return MODE_MANDATORY;
    return mode_e'(ref_mode[decided_by]);
  endfunction

  // Register port
  task automatic reg_idle();
    req = '0;
  endtask

  task automatic reg_write(int entry, int field, word_t data, logic [3:0] strobe);
    @(negedge clk);
    req.sel    = 1'b1;
    req.write  = 1'b1;
    req.commit = 1'b1;
    req.addr   = REG_ADDR_W'(12'h400 + 16 * entry + 4 * field);
    req.waddr  = req.addr;
    req.wdata  = data;
    req.strb   = strobe;
    #1;
    if (rsp.err !== (field == 3 || entry >= PHASE_ENTRIES)) begin
      fail($sformatf("write entry %0d field %0d: error %0b", entry, field, rsp.err));
    end
    if (entry < PHASE_ENTRIES && field < 3) begin
      word_t merged;
      merged = register_value(entry, field);
      for (int b = 0; b < 4; b++) begin
        if (strobe[b]) merged[8*b+:8] = data[8*b+:8];
      end
      unique case (field)
        0: ref_start[entry] = merged & ~word_t'(BUNDLE_BYTES - 1);
        1: ref_limit[entry] = merged & ~word_t'(BUNDLE_BYTES - 1);
        default: begin
          ref_valid[entry] = merged[0];
          ref_mode[entry]  = merged[2:1];
        end
      endcase
    end
    @(posedge clk);
    #1;
    reg_idle();
  endtask

  task automatic reg_check(int entry, int field);
    @(negedge clk);
    req.sel   = 1'b1;
    req.write = 1'b0;
    req.addr  = REG_ADDR_W'(12'h400 + 16 * entry + 4 * field);
    #1;
    checks++;
    if (field == 3 || entry >= PHASE_ENTRIES) begin
      if (rsp.err !== 1'b1 || rsp.rdata !== '0) begin
        fail($sformatf("read of offset %03h: error %0b data %08h", req.addr, rsp.err, rsp.rdata));
      end
    end else if (rsp.err !== 1'b0 || rsp.rdata !== register_value(entry, field)) begin
      fail($sformatf(
           "read entry %0d field %0d: %08h error %0b, expected %08h",
           entry,
           field,
           rsp.rdata,
           rsp.err,
           register_value(
               entry, field
           )
           ));
    end
    reg_idle();
  endtask

  // Flip one stored bit in one copy of an entry, as an upset would. The vote hides it, the next
  // edge rewrites the copy, and the entry is reported once.
  localparam int unsigned BOUND_W = XLEN - $clog2(BUNDLE_BYTES);
  localparam int unsigned ENTRY_W = 2 * BOUND_W + 3;

  logic flip_request;
  int   flip_target;
  int   flip_copy;
  int   flip_bit;

  initial flip_request = 1'b0;

  for (genvar n = 0; n < PHASE_ENTRIES; n++) begin : g_flip
    always @(posedge flip_request) begin
      if (flip_target == n) begin
        u_dut.g_entry[n].u_entry.copy_q[flip_copy][flip_bit] =
            !u_dut.g_entry[n].u_entry.copy_q[flip_copy][flip_bit];
      end
    end
  end

  task automatic flip_entry(int entry, int copy, int position);
    @(negedge clk);
    flip_target = entry;
    flip_copy = copy;
    flip_bit = position;
    flip_request = 1'b1;
    #1;
    flip_request = 1'b0;
    events_expected++;
    if (u_dut.entry_error[entry] !== 1'b1) begin
      fail($sformatf("a flip of entry %0d copy %0d bit %0d is not seen", entry, copy, position));
    end
  endtask

  // Count parity reports
  always @(posedge clk) begin
    if (rst_n && parity_event) events_seen++;
  end

  // Pick a bundle-aligned address near the entries
  function automatic word_t random_bound();
    return word_t'($urandom_range(0, SPAN_BUNDLES)) * BUNDLE_BYTES;
  endfunction

  function automatic word_t random_pc();
    int entry;
    word_t base;
    entry = $urandom_range(0, PHASE_ENTRIES - 1);
    unique case ($urandom_range(
        0, 4
    ))
      0: base = ref_start[entry];
      1: base = ref_start[entry] - BUNDLE_BYTES;
      2: base = ref_limit[entry];
      3: base = ref_limit[entry] - BUNDLE_BYTES;
      default: base = random_bound();
    endcase
    return base + 4 * $urandom_range(0, NUM_SLOTS - 1);
  endfunction

  // Look up one PC and check the mode that F2 shows
  task automatic lookup_check(word_t pc, mode_e fallback);
    mode_e expected;
    int decided_by;
    int holders;
    @(negedge clk);
    lookup       = 1'b1;
    lookup_pc    = pc;
    default_mode = fallback;
    expected     = ref_lookup(pc, fallback, decided_by, holders);
    @(negedge clk);
    lookup = 1'b0;
    checks++;
    if (mode !== expected || mode_parity !== ^expected) begin
      fail($sformatf(
           "PC %08h default %0d: mode %0d parity %0b, expected %0d (entry %0d)",
           pc,
           fallback,
           mode,
           mode_parity,
           expected,
           decided_by
           ));
    end
    if (decided_by < 0) default_lookups++;
    else if (u_dut.entry_error[decided_by]) error_lookups++;
    if (holders > 1) overlap_lookups++;
  endtask

  function automatic mode_e random_mode();
    return mode_e'($urandom_range(0, 2));
  endfunction

  // Fill random entries, overlapping ones among them
  task automatic random_fill();
    for (int n = 0; n < PHASE_ENTRIES; n++) begin
      word_t start;
      word_t limit;
      start = random_bound();
      limit = ($urandom_range(0, 9) == 0) ? start : start + random_bound() / 4;
      reg_write(n, 0, start | word_t'($urandom_range(0, BUNDLE_BYTES - 1)), 4'hf);
      reg_write(n, 1, limit, 4'hf);
      reg_write(n, 2, {$urandom} | word_t'($urandom_range(0, 3) != 0), 4'hf);
    end
  endtask

  initial begin
    int unused_seed;
    done_o = 1'b0;
    errors = 0;
    checks = 0;
    events_seen = 0;
    events_expected = 0;
    unused_seed = $urandom(SEED);
    for (int n = 0; n < PHASE_ENTRIES; n++) begin
      ref_start[n] = '0;
      ref_limit[n] = '0;
      ref_valid[n] = 1'b0;
      ref_mode[n]  = 2'd0;
    end
    if ($bits(u_dut.entry_q[0]) != ENTRY_W) fail("entry layout differs from the upset model");
    reg_idle();
    lookup = 1'b0;
    lookup_pc = '0;
    default_mode = MODE_MANDATORY;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // Reset values and unbuilt offsets
    $display("[%s] reset values and offsets", NAME);
    for (int n = 0; n < PHASE_ENTRIES + 2; n++) begin
      for (int field = 0; field < 4; field++) begin
        reg_check(n, field);
      end
    end
    lookup_check(32'h100, MODE_OFF);
    lookup_check(32'h200, MODE_OPPORTUNISTIC);

    // Byte strobes and read-back
    $display("[%s] random writes with strobes", NAME);
    for (int k = 0; k < RANDOM_WRITES; k++) begin
      int entry;
      int field;
      entry = $urandom_range(0, PHASE_ENTRIES + 1);
      field = $urandom_range(0, 3);
      reg_write(entry, field, $urandom, 4'($urandom_range(0, 15)));
      reg_check(entry, field);
    end

    // Lookups over random overlapping tables
    $display("[%s] random tables and lookups", NAME);
    for (int round = 0; round < 8; round++) begin
      random_fill();
      for (int k = 0; k < RANDOM_LOOKUPS / 8; k++) begin
        lookup_check(random_pc(), random_mode());
      end
    end

    // A write at the edge of a lookup applies to the next lookup only
    $display("[%s] write against lookup order", NAME);
    for (int k = 0; k < 200; k++) begin
      int entry;
      word_t pc;
      mode_e old_mode;
      mode_e new_mode;
      mode_e fallback;
      int decided_by;
      int holders;
      entry = $urandom_range(0, PHASE_ENTRIES - 1);
      pc = ref_start[entry];
      fallback = random_mode();
      old_mode = ref_lookup(pc, fallback, decided_by, holders);
      @(negedge clk);
      req.sel          = 1'b1;
      req.write        = 1'b1;
      req.commit       = 1'b1;
      req.addr         = REG_ADDR_W'(12'h408 + 16 * entry);
      req.waddr        = req.addr;
      req.wdata        = {29'd0, 2'($urandom_range(0, 3)), !ref_valid[entry]};
      req.strb         = 4'hf;
      lookup           = 1'b1;
      lookup_pc        = pc;
      default_mode     = fallback;
      ref_valid[entry] = req.wdata[0];
      ref_mode[entry]  = req.wdata[2:1];
      new_mode         = ref_lookup(pc, fallback, decided_by, holders);
      @(negedge clk);
      reg_idle();
      checks++;
      if (mode !== old_mode) begin
        fail($sformatf("lookup in the write's cycle took mode %0d, expected %0d", mode, old_mode));
      end
      lookup_check(pc, fallback);
      if (mode !== new_mode) begin
        fail($sformatf("lookup after the write took mode %0d, expected %0d", mode, new_mode));
      end
    end

    // Upsets in one copy are outvoted, rewritten at the next edge and reported once
    $display("[%s] upsets in one copy", NAME);
    for (int k = 0; k < FLIPS; k++) begin
      int entry;
      entry = $urandom_range(0, PHASE_ENTRIES - 1);
      flip_entry(entry, $urandom_range(0, NUM_COPIES - 1), $urandom_range(0, ENTRY_W - 1));
      begin
        mode_e expected;
        mode_e fallback;
        int decided_by;
        int holders;
        fallback = random_mode();
        lookup = 1'b1;
        lookup_pc = ref_start[entry];
        default_mode = fallback;
        expected = ref_lookup(lookup_pc, fallback, decided_by, holders);
        @(negedge clk);
        lookup = 1'b0;
        checks++;
        error_lookups++;
        if (mode !== expected) begin
          fail($sformatf(
               "lookup beside a flip of entry %0d: mode %0d, expected %0d", entry, mode, expected));
        end
      end
      for (int field = 0; field < 3; field++) begin
        reg_check(entry, field);
      end
      if (u_dut.entry_error != '0) fail($sformatf("entry %0d still differs from its twins", entry));
      for (int look = 0; look < 20; look++) begin
        lookup_check(random_pc(), random_mode());
      end
    end
    repeat (3) @(negedge clk);
    if (events_seen != events_expected) begin
      fail($sformatf("%0d copy reports, expected %0d", events_seen, events_expected));
    end

    // An upset in the F2 lookup register gives mandatory
    $display("[%s] F2 register upset", NAME);
    for (int k = 0; k < 50; k++) begin
      lookup_check(random_pc(), MODE_OFF);
      u_dut.parity_q = !u_dut.parity_q;
      #1;
      checks++;
      if (mode !== MODE_MANDATORY) fail($sformatf("F2 upset gave mode %0d", mode));
    end

    // Reset clears the table
    $display("[%s] reset", NAME);
    @(negedge clk);
    rst_n = 1'b0;
    for (int n = 0; n < PHASE_ENTRIES; n++) begin
      ref_start[n] = '0;
      ref_limit[n] = '0;
      ref_valid[n] = 1'b0;
      ref_mode[n]  = 2'd0;
    end
    @(negedge clk);
    rst_n = 1'b1;
    for (int n = 0; n < PHASE_ENTRIES; n++) begin
      reg_check(n, 2);
    end
    lookup_check(32'h40, MODE_OFF);

    $display(
        "[%s] %0d checks, %0d lookups on overlaps, %0d beside upsets, %0d by default, %0d copy reports",
        NAME, checks, overlap_lookups, error_lookups, default_lookups, events_seen);
    if (overlap_lookups == 0 || error_lookups == 0 || default_lookups == 0) begin
      fail("a lookup class was never reached");
    end
    done_o = 1'b1;
  end

endmodule
