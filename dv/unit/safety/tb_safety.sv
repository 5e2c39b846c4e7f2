// Safety manager testbench

`timescale 1ns / 1ps

module tb_safety;
  import cor_pkg::*;

  localparam int unsigned NUM_PAIRS = 4;
  localparam int unsigned CYCLES = 20000;
  localparam logic [11:0] BASE = 12'hc00;
  localparam int unsigned NUM_COUNTERS = 19;
  localparam int unsigned BUS_WRITE_INDEX = 18;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  reg_req_t req;
  reg_rsp_t rsp;
  safety_ev_t events;
  logic copy_err;
  logic fatal;
  logic [MAX_PAIRS-1:0] faulty;
  logic [3:0] pair_fail_limit;
  logic [3:0] replay_limit;
  logic fault_corrected;
  logic fault_fatal;
  logic [MAX_PAIRS-1:0] fault_pairs;
  int errors = 0;

  cor_safety #(
      .NUM_PAIRS(NUM_PAIRS)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .reg_req_i        (req),
      .reg_rsp_o        (rsp),
      .events_i         (events),
      .copy_err_i       (copy_err),
      .fatal_i          (fatal),
      .faulty_pairs_i   (faulty),
      .pair_fail_limit_o(pair_fail_limit),
      .replay_limit_o   (replay_limit),
      .fault_corrected_o(fault_corrected),
      .fault_fatal_o    (fault_fatal),
      .fault_pairs_o    (fault_pairs)
  );

  always #5 clk = ~clk;

  // Reference state, kept from the register descriptions
  longint unsigned ref_count[NUM_COUNTERS];
  logic [31:0] ref_first;
  logic [31:0] ref_first_pc;
  logic [31:0] ref_last;
  logic [31:0] ref_last_pc;
  logic [15:0] ref_limits;
  logic ref_fatal;
  logic [MAX_PAIRS-1:0] ref_pairs;

  function automatic void check(string what, logic [31:0] seen, logic [31:0] expected);
    if (seen !== expected) begin
      $display("tb_safety: %s expected %08x, seen %08x at %0t", what, expected, seen, $time);
      errors++;
    end
  endfunction

  // Apply one cycle's events to the reference
  function automatic void ref_events(safety_ev_t ev, logic copy, logic clear_syn, logic clear_cnt);
    logic [NUM_COUNTERS-1:0] hits;
    logic [31:0] word;
    hits = {
      ev.bus_write_err,
      ev.phase_parity,
      copy,
      ev.selftest_fail,
      ev.pair_faulty,
      ev.icache_parity,
      ev.dtcm_uncorr,
      ev.dtcm_corr,
      ev.itcm_uncorr,
      ev.itcm_corr,
      ev.acc_uncorr,
      ev.acc_corr,
      ev.gpr_uncorr,
      ev.gpr_corr,
      ev.replay,
      ev.mismatch
    };
    for (int index = 0; index < NUM_COUNTERS; index++) begin
      if (clear_cnt) ref_count[index] = 0;
      if (hits[index] && ref_count[index] != 64'hffff_ffff) ref_count[index]++;
    end
    if (clear_syn) begin
      ref_first = '0;
      ref_first_pc = '0;
      ref_last = '0;
      ref_last_pc = '0;
    end
    if (ev.syndrome.valid) begin
      word = {1'b1, 3'd0, ev.syndrome.mask, 6'd0, ev.syndrome.pair, 4'd0, 4'(ev.syndrome.cause)};
      if (!ref_first[31]) begin
        ref_first = word;
        ref_first_pc = ev.syndrome.pc;
      end
      ref_last = word;
      ref_last_pc = ev.syndrome.pc;
    end
  endfunction

  // Random events, sparse so that counters stay readable
  function automatic safety_ev_t random_events();
    safety_ev_t ev;
    ev = '0;
    if ($urandom_range(0, 3) == 0) begin
      ev.mismatch = 4'($urandom);
      ev.replay = $urandom_range(0, 1);
      {ev.gpr_corr, ev.gpr_uncorr, ev.acc_corr, ev.acc_uncorr} = 4'($urandom);
      {ev.itcm_corr, ev.itcm_uncorr, ev.dtcm_corr, ev.dtcm_uncorr} = 4'($urandom);
      {ev.icache_parity, ev.pair_faulty, ev.selftest_fail, ev.phase_parity} = 4'($urandom);
      ev.syndrome.valid = $urandom_range(0, 1);
      ev.syndrome.cause = syn_cause_e'($urandom_range(1, 9));
      ev.syndrome.pair = 2'($urandom);
      ev.syndrome.mask = field_mask_t'($urandom);
      ev.syndrome.pc = $urandom & ~32'h3;
    end
    return ev;
  endfunction

  // One APB-like access: read data sampled in the setup phase, write committed in the access
  task automatic access (input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                         output logic [31:0] rdata, output logic err);
    req = '0;
    req.sel = 1'b1;
    req.write = write;
    req.addr = addr;
    req.waddr = addr;
    req.wdata = wdata;
    req.strb = 4'hf;
    #1;
    rdata = rsp.rdata;
    err = rsp.err;
    req.commit = write && !err;
  endtask

  logic [31:0] rdata;
  logic err;

  task automatic check_reg(string what, logic [11:0] offset, logic [31:0] expected);
    logic [31:0] data;
    logic error;
    access (1'b0, BASE + offset, '0, data, error);
    check(what, data, expected);
    @(negedge clk);
    req = '0;
  endtask

  // Clear the syndromes, then raise one bus write error beside an optional core syndrome
  task automatic bus_error_case(logic with_syndrome, syn_cause_e cause, logic [31:0] addr);
    logic [31:0] data;
    logic error;
    @(negedge clk);
    access (1'b1, BASE + 12'h008, 32'h1, data, error);
    @(negedge clk);
    req = '0;
    events = '0;
    events.bus_write_err = 1'b1;
    events.bus_write_addr = addr;
    events.syndrome.valid = with_syndrome;
    events.syndrome.cause = cause;
    events.syndrome.pc = 32'h0000_0460;
    @(negedge clk);
    ref_count[BUS_WRITE_INDEX]++;
    events = '0;
    repeat (4) @(negedge clk);
  endtask
  safety_ev_t prev_events;
  logic prev_copy;
  logic prev_clear_syn;
  logic prev_clear_cnt;

  initial begin
    req = '0;
    events = '0;
    copy_err = 1'b0;
    fatal = 1'b0;
    faulty = '0;
    foreach (ref_count[index]) ref_count[index] = 0;
    ref_first = '0;
    ref_first_pc = '0;
    ref_last = '0;
    ref_last_pc = '0;
    ref_limits = 16'h0803;
    ref_fatal = 1'b0;
    ref_pairs = '0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;

    // Reset values
    @(negedge clk);
    access (1'b0, BASE + 12'h000, '0, rdata, err);
    check("SAFE_LIMITS after reset", rdata, 32'h0000_0803);
    check("limit ports after reset", {24'd0, replay_limit, pair_fail_limit}, 32'h83);
    req = '0;

    // Random traffic with reads, clears and limit writes. Counters and syndromes take a cycle's
    // events and clears one cycle later, so the reference applies them after the next reads.
    $display("tb_safety: running %0d cycles of random events", CYCLES);
    prev_events = '0;
    prev_copy = 1'b0;
    prev_clear_syn = 1'b0;
    prev_clear_cnt = 1'b0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      logic clear_syn;
      logic clear_cnt;
      int unsigned pick;
      @(negedge clk);
      req = '0;
      clear_syn = 1'b0;
      clear_cnt = 1'b0;
      events = random_events();
      copy_err = $urandom_range(0, 49) == 0;
      faulty = ($urandom_range(0, 999) == 0) ? 4'(1 << $urandom_range(0, 3)) : '0;
      fatal = $urandom_range(0, 4999) == 0;
      pick = $urandom_range(0, 99);
      if (pick < 10) begin
        int unsigned index;
        index = $urandom_range(0, NUM_COUNTERS - 1);
        access (1'b0, BASE + 12'h040 + 12'(4 * index), '0, rdata, err);
        check($sformatf("counter %0d", index), rdata, ref_count[index][31:0]);
        check("counter read error", {31'd0, err}, 0);
      end else if (pick < 14) begin
        access (1'b0, BASE + 12'h010, '0, rdata, err);
        check("SAFE_FIRST", rdata, ref_first);
        access (1'b0, BASE + 12'h014, '0, rdata, err);
        check("SAFE_FIRST_PC", rdata, ref_first_pc);
        access (1'b0, BASE + 12'h018, '0, rdata, err);
        check("SAFE_LAST", rdata, ref_last);
        access (1'b0, BASE + 12'h01c, '0, rdata, err);
        check("SAFE_LAST_PC", rdata, ref_last_pc);
      end else if (pick == 14) begin
        logic [1:0] bits;
        bits = 2'($urandom_range(1, 3));
        access (1'b1, BASE + 12'h008, {30'd0, bits}, rdata, err);
        check("SAFE_CLEAR write error", {31'd0, err}, 0);
        clear_syn = bits[0];
        clear_cnt = bits[1];
      end else if (pick == 15) begin
        logic [31:0] value;
        value = $urandom;
        access (1'b1, BASE + 12'h000, value, rdata, err);
        ref_limits = {4'd0, value[11:8], 4'd0, value[3:0]};
      end else if (pick == 16) begin
        access (1'b1, BASE + 12'h050, $urandom, rdata, err);
        check("write to a counter answers an error", {31'd0, err}, 1);
      end else if (pick == 17) begin
        access (1'b0, BASE + 12'h020, '0, rdata, err);
        check("unmapped offset answers an error", {31'd0, err}, 1);
      end else if (pick == 18) begin
        access (1'b0, BASE + 12'h004, '0, rdata, err);
        check("SAFE_FAULTY", rdata, {28'd0, ref_pairs});
        check("SAFE_FAULTY read error", {31'd0, err}, 0);
      end
      ref_events(prev_events, prev_copy, prev_clear_syn, prev_clear_cnt);
      prev_events = events;
      prev_copy = copy_err;
      prev_clear_syn = clear_syn;
      prev_clear_cnt = clear_cnt;
      ref_fatal = ref_fatal || fatal;
      ref_pairs = ref_pairs | faulty;
      @(posedge clk);
      #1;
      check("limit ports", {24'd0, replay_limit, pair_fail_limit}, {
            24'd0, ref_limits[11:8], ref_limits[3:0]});
      check("fault_corrected_o", {31'd0, fault_corrected}, {
            31'd0, events.replay || events.icache_parity});
      check("fault_fatal_o", {31'd0, fault_fatal}, {31'd0, ref_fatal});
      check("fault_pairs_o", {28'd0, fault_pairs}, {28'd0, ref_pairs});
    end

    // Let the last cycle's events reach the reference
    @(negedge clk);
    req = '0;
    events = '0;
    copy_err = 1'b0;
    ref_events(prev_events, prev_copy, prev_clear_syn, prev_clear_cnt);
    repeat (2) @(negedge clk);
    access (1'b0, BASE + 12'h080, '0, rdata, err);
    check("CNT_COPY_FIX", rdata, ref_count[16][31:0]);
    req = '0;

    // One upset in one copy of a counter is voted out, rewritten and counted
    @(negedge clk);
    force dut.g_counter[4].u_count.copy_q[1] = 32'hdead_beef;
    @(posedge clk);
    #1;
    release dut.g_counter[4].u_count.copy_q[1];
    @(negedge clk);
    access (1'b0, BASE + 12'h050, '0, rdata, err);
    check("counter after one flipped copy", rdata, ref_count[4][31:0]);
    @(posedge clk);
    #1;
    check("copy rewritten from the vote", dut.g_counter[4].u_count.copy_q[1], ref_count[4][31:0]);
    repeat (3) @(negedge clk);
    access (1'b0, BASE + 12'h080, '0, rdata, err);
    if (rdata - ref_count[16][31:0] inside {32'd1, 32'd2}) begin
      $display("tb_safety: the flipped copy counted %0d in CNT_COPY_FIX",
               rdata - ref_count[16][31:0]);
    end else begin
      check("CNT_COPY_FIX after the flipped copy", rdata, ref_count[16][31:0] + 1);
    end
    req = '0;

    // Bus write errors: recorded alone, kept behind a withhold, ahead of a phase-table error
    $display("tb_safety: bus write error records");
    bus_error_case(1'b0, SYN_NONE, 32'h8000_0104);
    check_reg("SAFE_FIRST after a bus error", 12'h010, 32'h8000_0006);
    check_reg("SAFE_FIRST_PC after a bus error", 12'h014, 32'h8000_0104);
    bus_error_case(1'b1, SYN_MISMATCH, 32'h8000_0208);
    check_reg("SAFE_FIRST with a withhold in the same cycle", 12'h010, 32'h8000_0001);
    check_reg("SAFE_FIRST_PC with a withhold in the same cycle", 12'h014, 32'h0000_0460);
    check_reg("SAFE_LAST after the kept bus error", 12'h018, 32'h8000_0006);
    check_reg("SAFE_LAST_PC after the kept bus error", 12'h01c, 32'h8000_0208);
    bus_error_case(1'b1, SYN_PHASE_PARITY, 32'h8000_030c);
    check_reg("SAFE_FIRST with a phase-table error in the same cycle", 12'h010, 32'h8000_0006);
    check_reg("SAFE_FIRST_PC with a phase-table error in the same cycle", 12'h014, 32'h8000_030c);
    check_reg("SAFE_LAST with a phase-table error in the same cycle", 12'h018, 32'h8000_0006);
    check_reg("CNT_BUS_WRITE after three bus errors", 12'h088, ref_count[BUS_WRITE_INDEX][31:0]);
    check("three bus errors counted", ref_count[BUS_WRITE_INDEX][31:0], 32'd3);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
