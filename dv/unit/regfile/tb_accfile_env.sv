// Accumulator-file test environment

module tb_accfile_env
  import cor_pkg::*;
#(
    parameter int unsigned NUM_RD = 4,
    parameter int unsigned NUM_WR = 4,
    parameter int unsigned CYCLES = 3000,
    parameter string       NAME   = "acc"
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o
);

  acc_t    [NUM_RD-1:0] raddr;
  dword_t  [NUM_RD-1:0] rdata;
  logic    [NUM_RD-1:0] rerr;
  logic    [NUM_RD-1:0] rfatal;
  logic    [NUM_RD-1:0] rtaken;
  acc_wr_t [NUM_WR-1:0] wr;
  logic                 scrub_busy;

  cor_accfile #(
      .NUM_RD(NUM_RD),
      .NUM_WR(NUM_WR)
  ) dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .raddr_i     (raddr),
      .rdata_o     (rdata),
      .rerr_o      (rerr),
      .rfatal_o    (rfatal),
      .rtaken_i    (rtaken),
      .wr_i        (wr),
      .scrub_busy_o(scrub_busy)
  );

  // Model of every entry
  cw64_t                      clean_cw    [NUM_ACCS];
  cw64_t                      cur_cw      [NUM_ACCS];
  int unsigned                nflips      [NUM_ACCS];
  bit                         uncertain   [NUM_ACCS];
  cw64_t       [NUM_ACCS-1:0] image;
  cw64_t       [  NUM_WR-1:0] wr_clean;

  int unsigned                checks;
  int unsigned                injections;
  int unsigned                scrubs_seen;
  int unsigned                withheld;

  // Stop on the first mismatch
  task automatic fail(string msg);
    $fatal(1, "TEST FAILED: %s: %s at %0t", NAME, msg, $time);
  endtask

  // Flip one bit of a codeword
  function automatic cw64_t flip(cw64_t cw, int unsigned position);
    return cw ^ (cw64_t'(1) << position);
  endfunction

  // Make a random 64-bit word
  function automatic dword_t random_dword();
    return {$urandom(), $urandom()};
  endfunction

  // Corrupt an entry of the next deposit
  task automatic corrupt(int unsigned entry, int unsigned count);
    int unsigned a;
    int unsigned b;
    a = $urandom_range(CW64_W - 1);
    b = (a + 1 + $urandom_range(CW64_W - 2)) % CW64_W;
    image[entry] = flip(image[entry], a);
    if (count == 2) begin
      image[entry] = flip(image[entry], b);
    end
    cur_cw[entry] = image[entry];
    nflips[entry] = count;
    injections++;
  endtask

  // Deposit corrupted entries into the storage
  task automatic inject(int unsigned first, int unsigned entries, int unsigned count);
    image = dut.accs_q;
    for (int unsigned entry = first; entry < first + entries; entry++) begin
      corrupt(entry, count);
    end
    force dut.accs_q = image;
    #1;
    release dut.accs_q;
  endtask

  // Check one read port against the model
  task automatic check_read(int unsigned port);
    int unsigned entry;
    entry = int'(raddr[port]);
    checks++;
    if (uncertain[entry] && rdata[port] === clean_cw[entry][63:0] && rerr[port] === 1'b0
        && rfatal[port] === 1'b0) begin
      cur_cw[entry]    = clean_cw[entry];
      nflips[entry]    = 0;
      uncertain[entry] = 0;
      scrubs_seen++;
    end
    if (rdata[port] !== cur_cw[entry][63:0] || rerr[port] !== (nflips[entry] == 1)
        || rfatal[port] !== (nflips[entry] == 2)) begin
      fail($sformatf(
           "port %0d read of acc%0d gave %h err %b fatal %b, expected %h with %0d flips",
           port,
           entry,
           rdata[port],
           rerr[port],
           rfatal[port],
           cur_cw[entry][63:0],
           nflips[entry]
           ));
    end
  endtask

  // Mark entries whose read showed a correctable error
  task automatic mark_model();
    for (int unsigned port = 0; port < NUM_RD; port++) begin
      if (rtaken[port] && nflips[raddr[port]] == 1) begin
        uncertain[raddr[port]] = 1;
      end
    end
  endtask

  // Apply the commits of this cycle to the model, the higher port wins
  task automatic commit_model();
    for (int unsigned port = 0; port < NUM_WR; port++) begin
      if (wr[port].en) begin
        clean_cw[wr[port].addr]  = wr_clean[port];
        cur_cw[wr[port].addr]    = wr_clean[port];
        nflips[wr[port].addr]    = 0;
        uncertain[wr[port].addr] = 0;
      end
    end
  endtask

  // Check the reads of the cycle set up by the caller, then step
  task automatic run_cycle();
    #2;
    for (int unsigned port = 0; port < NUM_RD; port++) begin
      check_read(port);
    end
    mark_model();
    commit_model();
    @(negedge clk_i);
  endtask

  // Clear the inputs
  task automatic idle_inputs();
    raddr    = '0;
    rtaken   = '1;
    wr       = '0;
    wr_clean = '0;
  endtask

  // Set one write port, with a flipped bit when position is in range
  task automatic set_write(int unsigned port, acc_t addr, dword_t data,
                           int unsigned position = CW64_W);
    wr_clean[port] = tb_secded_ref::encode72(data);
    wr[port].en    = 1'b1;
    wr[port].armed = 1'b1;
    wr[port].addr  = addr;
    wr[port].data  = (position < CW64_W) ? flip(wr_clean[port], position) : wr_clean[port];
  endtask

  // Write clean random values to every entry
  task automatic fill();
    idle_inputs();
    for (int unsigned entry = 0; entry < NUM_ACCS; entry++) begin
      set_write(entry % NUM_WR, acc_t'(entry), random_dword());
      if (entry % NUM_WR == NUM_WR - 1 || entry == NUM_ACCS - 1) begin
        run_cycle();
        idle_inputs();
      end
    end
  endtask

  // Read every entry through the ports
  task automatic sweep_reads();
    for (int unsigned base = 0; base < NUM_ACCS; base += NUM_RD) begin
      idle_inputs();
      for (int unsigned port = 0; port < NUM_RD; port++) begin
        raddr[port] = acc_t'((base + port) % NUM_ACCS);
      end
      run_cycle();
    end
  endtask

  // Wait until every pending scrub is done, then settle the model
  task automatic drain();
    int unsigned waited;
    idle_inputs();
    for (int unsigned port = 0; port < NUM_RD; port++) begin
      raddr[port] = acc_t'(0);
    end
    waited = 0;
    #2;
    while (scrub_busy || nflips[0] != 0) begin
      if (nflips[0] != 0) begin
        fill();
      end
      @(negedge clk_i);
      #2;
      waited++;
      if (waited > NUM_ACCS + 4) begin
        fail("scrub never finished");
      end
    end
    for (int unsigned entry = 0; entry < NUM_ACCS; entry++) begin
      if (uncertain[entry]) begin
        cur_cw[entry]    = clean_cw[entry];
        nflips[entry]    = 0;
        uncertain[entry] = 0;
        scrubs_seen++;
      end
    end
    @(negedge clk_i);
  endtask

  // Random traffic on every port with rare injected errors
  task automatic random_phase(int unsigned cycles);
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      if ($urandom_range(15) == 0) begin
        int unsigned entry;
        entry = $urandom_range(NUM_ACCS - 1);
        if (nflips[entry] == 0 && !uncertain[entry]) begin
          inject(entry, 1, ($urandom_range(3) == 0) ? 2 : 1);
        end
      end
      idle_inputs();
      for (int unsigned port = 0; port < NUM_RD; port++) begin
        raddr[port] = acc_t'($urandom());
        rtaken[port] = $urandom_range(3) != 0;
      end
      for (int unsigned port = 0; port < NUM_WR; port++) begin
        if ($urandom_range(3) == 0) begin
          set_write(port, acc_t'($urandom()), random_dword(), ($urandom_range(19
                    ) == 0) ? $urandom_range(CW64_W - 1) : CW64_W);
        end
      end
      // Withhold some groups, whose ports stay armed
      if ($urandom_range(7) == 0) begin
        for (int unsigned port = 0; port < NUM_WR; port++) begin
          withheld += int'(wr[port].armed);
          wr[port].en = 1'b0;
        end
      end
      run_cycle();
      if (cycle % 1000 == 999) begin
        $display("tb_regfile %s: %0d cycles, %0d reads checked, %0d injections, %0d scrubs seen",
                 NAME, cycle + 1, checks, injections, scrubs_seen);
      end
    end
  endtask

  // Scrub every entry, one per cycle
  task automatic scrub_rate_test();
    int unsigned count;
    int unsigned busy_cycles;
    count = (NUM_ACCS < NUM_RD) ? NUM_ACCS : NUM_RD;
    inject(0, count, 1);
    idle_inputs();
    for (int unsigned n = 0; n < count; n++) begin
      raddr[n] = acc_t'(n);
    end
    run_cycle();
    idle_inputs();
    busy_cycles = 0;
    #2;
    while (scrub_busy) begin
      busy_cycles++;
      @(negedge clk_i);
      #2;
      if (busy_cycles > NUM_ACCS + 2) begin
        fail("scrub never finished");
      end
    end
    if (busy_cycles != count) begin
      fail($sformatf("%0d scrubs took %0d cycles", count, busy_cycles));
    end
    for (int unsigned n = 0; n < count; n++) begin
      if (dut.accs_q[n] !== clean_cw[n]) begin
        fail($sformatf("acc%0d not corrected by the scrub", n));
      end
      cur_cw[n]    = clean_cw[n];
      nflips[n]    = 0;
      uncertain[n] = 0;
      scrubs_seen++;
    end
    @(negedge clk_i);
    $display("tb_regfile %s: %0d scrubs in %0d cycles", NAME, count, busy_cycles);
  endtask

  // A commit write in the scrub's cycle wins
  task automatic write_beats_scrub_test();
    inject(2, 1, 1);
    idle_inputs();
    raddr[0] = acc_t'(2);
    run_cycle();
    set_write(NUM_WR - 1, acc_t'(2), 64'h0123_4567_89ab_cdef);
    raddr[0] = acc_t'(1);
    #1;
    if (!dut.scrub_sel[2]) begin
      fail("scrub of acc2 not scheduled in the write cycle");
    end
    run_cycle();
    idle_inputs();
    raddr[0] = acc_t'(1);
    #2;
    if (scrub_busy || dut.accs_q[2] !== tb_secded_ref::encode72(64'h0123_4567_89ab_cdef)) begin
      fail("commit write lost to the scrub");
    end
    @(negedge clk_i);
    $display("tb_regfile %s: commit write beats scrub", NAME);
  endtask

  // A write codeword with one flipped bit is stored clean
  task automatic write_port_corrects_test();
    for (int unsigned position = 0; position < CW64_W; position++) begin
      int unsigned port;
      port = position % NUM_WR;
      idle_inputs();
      set_write(port, acc_t'(1), 64'h5a5a_0000_0000 + 64'(position), position);
      run_cycle();
      idle_inputs();
      #2;
      if (dut.accs_q[1] !== tb_secded_ref::encode72(64'h5a5a_0000_0000 + 64'(position))) begin
        fail($sformatf(
             "write with bit %0d flipped on port %0d stored %h",
             position,
             port,
             dut.accs_q[1]
             ));
      end
      @(negedge clk_i);
    end
    $display("tb_regfile %s: every single flip on a write port corrected", NAME);
  endtask

  // Same-address writes on every port
  task automatic write_rules_test();
    idle_inputs();
    for (int unsigned port = 0; port < NUM_WR; port++) begin
      set_write(port, acc_t'(3), 64'h5000 + 64'(port));
    end
    run_cycle();
    idle_inputs();
    raddr[0] = acc_t'(3);
    run_cycle();
    if (cur_cw[3] !== tb_secded_ref::encode72(64'h5000 + 64'(NUM_WR) - 1)) begin
      fail("model lost the highest port write");
    end
    $display("tb_regfile %s: same-address writes", NAME);
  endtask

  // A double error is flagged and left alone
  task automatic double_error_test();
    inject(1, 1, 2);
    idle_inputs();
    raddr[NUM_RD-1] = acc_t'(1);
    run_cycle();
    idle_inputs();
    raddr[0] = acc_t'(1);
    #2;
    if (scrub_busy) begin
      fail("double error marked for a scrub");
    end
    run_cycle();
    $display("tb_regfile %s: double error flagged and kept", NAME);
  endtask

  // Read unknown addresses for one cycle on a clean file
  task automatic unknown_address_test();
    idle_inputs();
    for (int unsigned port = 0; port < NUM_RD; port++) begin
      raddr[port] = 'x;
    end
    @(negedge clk_i);
    idle_inputs();
    #2;
    if (scrub_busy !== 1'b0) begin
      fail("unknown read address set a scrub");
    end
    sweep_reads();
    $display("tb_regfile %s: unknown read addresses", NAME);
  endtask

  // A flagged read that does not enter EX1 leaves the entry for a later read
  task automatic untaken_read_test();
    inject(2, 1, 1);
    for (int unsigned round = 0; round < 3; round++) begin
      idle_inputs();
      rtaken = '0;
      for (int unsigned port = 0; port < NUM_RD; port++) begin
        raddr[port] = acc_t'(2);
      end
      run_cycle();
    end
    idle_inputs();
    #2;
    if (scrub_busy || nflips[2] != 1) begin
      fail("an untaken read set a scrub");
    end
    raddr[NUM_RD-1] = acc_t'(2);
    run_cycle();
    idle_inputs();
    #2;
    if (!scrub_busy) begin
      fail("a taken read set no scrub");
    end
    drain();
    $display("tb_regfile %s: only taken reads set a scrub", NAME);
  endtask

  initial begin
    done_o      = 1'b0;
    checks      = 0;
    injections  = 0;
    scrubs_seen = 0;
    withheld    = 0;
    idle_inputs();
    for (int unsigned entry = 0; entry < NUM_ACCS; entry++) begin
      clean_cw[entry]  = '0;
      cur_cw[entry]    = '0;
      nflips[entry]    = 0;
      uncertain[entry] = 0;
    end

    @(posedge rst_ni);
    @(negedge clk_i);
    $display("tb_regfile %s: %0d accumulators, %0d reads, %0d writes", NAME, NUM_ACCS, NUM_RD,
             NUM_WR);

    sweep_reads();
    fill();
    sweep_reads();
    unknown_address_test();
    write_rules_test();
    write_port_corrects_test();
    write_beats_scrub_test();
    double_error_test();
    untaken_read_test();
    fill();
    drain();
    scrub_rate_test();
    random_phase(CYCLES);
    fill();
    drain();
    sweep_reads();

    if (checks == 0 || injections == 0 || scrubs_seen == 0 || withheld == 0) begin
      fail("a check did not run");
    end
    $display("tb_regfile %s: %0d armed writes withheld", NAME, withheld);
    $display("tb_regfile %s: done, %0d reads checked, %0d injections, %0d scrubs seen", NAME,
             checks, injections, scrubs_seen);
    done_o = 1'b1;
  end

endmodule
