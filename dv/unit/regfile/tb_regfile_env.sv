// Register-file test environment

module tb_regfile_env
  import cor_pkg::*;
#(
    parameter int unsigned NUM_REGS = 64,
    parameter int unsigned NUM_RD   = 16,
    parameter int unsigned NUM_WR   = 8,
    parameter int unsigned CYCLES   = 4000,
    parameter string       NAME     = "gpr"
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o
);

  reg_t    [NUM_RD-1:0] raddr;
  word_t   [NUM_RD-1:0] rdata;
  logic    [NUM_RD-1:0] rerr;
  logic    [NUM_RD-1:0] rfatal;
  logic    [NUM_RD-1:0] rtaken;
  gpr_wr_t [NUM_WR-1:0] wr;
  logic                 scrub_busy;

  cor_regfile #(
      .NUM_REGS(NUM_REGS),
      .NUM_RD  (NUM_RD),
      .NUM_WR  (NUM_WR)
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
  cw32_t                      clean_cw    [NUM_REGS];
  cw32_t                      cur_cw      [NUM_REGS];
  int unsigned                nflips      [NUM_REGS];
  bit                         uncertain   [NUM_REGS];
  cw32_t       [NUM_REGS-1:1] image;
  cw32_t       [  NUM_WR-1:0] wr_clean;

  int unsigned                checks;
  int unsigned                injections;
  int unsigned                scrubs_seen;
  int unsigned                withheld;

  // Stop on the first mismatch
  task automatic fail(string msg);
    $fatal(1, "TEST FAILED: %s: %s at %0t", NAME, msg, $time);
  endtask

  // Flip one bit of a codeword
  function automatic cw32_t flip(cw32_t cw, int unsigned position);
    return cw ^ (cw32_t'(1) << position);
  endfunction

  // Corrupt an entry of the next deposit
  task automatic corrupt(int unsigned entry, int unsigned count);
    int unsigned a;
    int unsigned b;
    a = $urandom_range(CW32_W - 1);
    b = (a + 1 + $urandom_range(CW32_W - 2)) % CW32_W;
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
    image = dut.regs_q;
    for (int unsigned entry = first; entry < first + entries; entry++) begin
      corrupt(entry, count);
    end
    force dut.regs_q = image;
    #1;
    release dut.regs_q;
  endtask

  // Check one read port against the model
  task automatic check_read(int unsigned port);
    int unsigned entry;
    entry = int'(raddr[port]);
    checks++;
    if (entry >= NUM_REGS || entry == 0) begin
      if (rdata[port] !== '0 || rerr[port] !== 1'b0 || rfatal[port] !== 1'b0) begin
        fail($sformatf(
             "port %0d read of x%0d gave %h err %b fatal %b",
             port,
             entry,
             rdata[port],
             rerr[port],
             rfatal[port]
             ));
      end
      return;
    end
    if (uncertain[entry] && rdata[port] === clean_cw[entry][XLEN-1:0] && rerr[port] === 1'b0
        && rfatal[port] === 1'b0) begin
      cur_cw[entry]    = clean_cw[entry];
      nflips[entry]    = 0;
      uncertain[entry] = 0;
      scrubs_seen++;
    end
    if (rdata[port] !== cur_cw[entry][XLEN-1:0] || rerr[port] !== (nflips[entry] == 1)
        || rfatal[port] !== (nflips[entry] == 2)) begin
      fail($sformatf(
           "port %0d read of x%0d gave %h err %b fatal %b, expected %h with %0d flips",
           port,
           entry,
           rdata[port],
           rerr[port],
           rfatal[port],
           cur_cw[entry][XLEN-1:0],
           nflips[entry]
           ));
    end
  endtask

  // Mark entries whose read showed a correctable error
  task automatic mark_model();
    for (int unsigned port = 0; port < NUM_RD; port++) begin
      int unsigned entry;
      entry = int'(raddr[port]);
      if (rtaken[port] && entry < NUM_REGS && entry != 0 && nflips[entry] == 1) begin
        uncertain[entry] = 1;
      end
    end
  endtask

  // Apply the commits of this cycle to the model, the higher port wins
  task automatic commit_model();
    for (int unsigned port = 0; port < NUM_WR; port++) begin
      int unsigned entry;
      entry = int'(wr[port].addr);
      if (wr[port].en && entry != 0) begin
        clean_cw[entry]  = wr_clean[port];
        cur_cw[entry]    = wr_clean[port];
        nflips[entry]    = 0;
        uncertain[entry] = 0;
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
  task automatic set_write(int unsigned port, reg_t addr, word_t data,
                           int unsigned position = CW32_W);
    wr_clean[port] = tb_secded_ref::encode39(data);
    wr[port].en    = 1'b1;
    wr[port].armed = 1'b1;
    wr[port].addr  = addr;
    wr[port].data  = (position < CW32_W) ? flip(wr_clean[port], position) : wr_clean[port];
  endtask

  // Pick a write address, often from a small window to collide
  function automatic reg_t pick_waddr();
    if ($urandom_range(3) == 0) begin
      return reg_t'($urandom_range(3));
    end
    return reg_t'($urandom_range(NUM_REGS - 1));
  endfunction

  // Write clean random values to every entry
  task automatic fill();
    for (int unsigned base = 1; base < NUM_REGS; base += NUM_WR) begin
      idle_inputs();
      for (int unsigned port = 0; port < NUM_WR; port++) begin
        if (base + port < NUM_REGS) begin
          set_write(port, reg_t'(base + port), $urandom());
        end
      end
      run_cycle();
    end
  endtask

  // Read every entry through the ports
  task automatic sweep_reads();
    for (int unsigned base = 0; base < NUM_REGS; base += NUM_RD) begin
      idle_inputs();
      for (int unsigned port = 0; port < NUM_RD; port++) begin
        raddr[port] = reg_t'((base + port) % NUM_REGS);
      end
      run_cycle();
    end
  endtask

  // Wait until every pending scrub is done, then settle the model
  task automatic drain();
    int unsigned waited;
    idle_inputs();
    waited = 0;
    #2;
    while (scrub_busy) begin
      @(negedge clk_i);
      #2;
      waited++;
      if (waited > NUM_REGS + 2) begin
        fail("scrub never finished");
      end
    end
    for (int unsigned entry = 1; entry < NUM_REGS; entry++) begin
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
        entry = 1 + $urandom_range(NUM_REGS - 2);
        if (nflips[entry] == 0 && !uncertain[entry]) begin
          inject(entry, 1, ($urandom_range(3) == 0) ? 2 : 1);
        end
      end
      idle_inputs();
      for (int unsigned port = 0; port < NUM_RD; port++) begin
        raddr[port] = ($urandom_range(7) == 0) ? reg_t'($urandom()) :
            reg_t'($urandom_range(NUM_REGS - 1));
        rtaken[port] = $urandom_range(3) != 0;
      end
      for (int unsigned port = 0; port < NUM_WR; port++) begin
        if ($urandom_range(2) == 0) begin
          set_write(port, pick_waddr(), $urandom(), ($urandom_range(19) == 0) ? $urandom_range(
                    CW32_W - 1) : CW32_W);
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

  // Scrub many entries, one per cycle
  task automatic scrub_rate_test();
    int unsigned count;
    int unsigned busy_cycles;
    count = (NUM_REGS - 1 < NUM_RD) ? NUM_REGS - 1 : NUM_RD;
    inject(1, count, 1);
    idle_inputs();
    for (int unsigned n = 0; n < count; n++) begin
      raddr[n] = reg_t'(1 + n);
    end
    run_cycle();
    idle_inputs();
    busy_cycles = 0;
    #2;
    while (scrub_busy) begin
      busy_cycles++;
      @(negedge clk_i);
      #2;
      if (busy_cycles > NUM_REGS) begin
        fail("scrub never finished");
      end
    end
    if (busy_cycles != count) begin
      fail($sformatf("%0d scrubs took %0d cycles", count, busy_cycles));
    end
    for (int unsigned n = 0; n < count; n++) begin
      if (dut.regs_q[1+n] !== clean_cw[1+n]) begin
        fail($sformatf("x%0d not corrected by the scrub", 1 + n));
      end
      cur_cw[1+n]    = clean_cw[1+n];
      nflips[1+n]    = 0;
      uncertain[1+n] = 0;
      scrubs_seen++;
    end
    @(negedge clk_i);
    $display("tb_regfile %s: %0d scrubs in %0d cycles", NAME, count, busy_cycles);
  endtask

  // A commit write in the scrub's cycle wins
  task automatic write_beats_scrub_test();
    inject(5, 1, 1);
    idle_inputs();
    raddr[0] = reg_t'(5);
    run_cycle();
    set_write(NUM_WR - 1, reg_t'(5), 32'hcafe_f00d);
    #1;
    if (!dut.scrub_sel[5]) begin
      fail("scrub of x5 not scheduled in the write cycle");
    end
    run_cycle();
    idle_inputs();
    #2;
    if (scrub_busy || dut.regs_q[5] !== tb_secded_ref::encode39(32'hcafe_f00d)) begin
      fail("commit write lost to the scrub");
    end
    @(negedge clk_i);
    $display("tb_regfile %s: commit write beats scrub", NAME);
  endtask

  // A write codeword with one flipped bit is stored clean
  task automatic write_port_corrects_test();
    for (int unsigned position = 0; position < CW32_W; position++) begin
      int unsigned port;
      port = position % NUM_WR;
      idle_inputs();
      set_write(port, reg_t'(11), 32'h5a5a_0000 + position, position);
      run_cycle();
      idle_inputs();
      #2;
      if (dut.regs_q[11] !== tb_secded_ref::encode39(32'h5a5a_0000 + position)) begin
        fail($sformatf(
             "write with bit %0d flipped on port %0d stored %h",
             position,
             port,
             dut.regs_q[11]
             ));
      end
      @(negedge clk_i);
    end
    $display("tb_regfile %s: every single flip on a write port corrected", NAME);
  endtask

  // Same-address writes on every port and writes to x0
  task automatic write_rules_test();
    idle_inputs();
    for (int unsigned port = 0; port < NUM_WR; port++) begin
      set_write(port, reg_t'(7), 32'h1000 + port);
    end
    run_cycle();
    idle_inputs();
    for (int unsigned port = 0; port < NUM_WR; port++) begin
      set_write(port, '0, 32'hffff_0000 + port);
    end
    raddr[0] = reg_t'(7);
    run_cycle();
    idle_inputs();
    raddr[0] = '0;
    raddr[1] = reg_t'(7);
    run_cycle();
    if (cur_cw[7] !== tb_secded_ref::encode39(32'h1000 + NUM_WR - 1)) begin
      fail("model lost the highest port write");
    end
    $display("tb_regfile %s: same-address writes and x0 writes", NAME);
  endtask

  // A double error is flagged and left alone
  task automatic double_error_test();
    inject(9, 1, 2);
    idle_inputs();
    raddr[3] = reg_t'(9);
    run_cycle();
    idle_inputs();
    #2;
    if (scrub_busy) begin
      fail("double error marked for a scrub");
    end
    raddr[4] = reg_t'(9);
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
        raddr[port] = reg_t'(2);
      end
      run_cycle();
    end
    idle_inputs();
    #2;
    if (scrub_busy || nflips[2] != 1) begin
      fail("an untaken read set a scrub");
    end
    raddr[NUM_RD-1] = reg_t'(2);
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
    for (int unsigned entry = 0; entry < NUM_REGS; entry++) begin
      clean_cw[entry]  = '0;
      cur_cw[entry]    = '0;
      nflips[entry]    = 0;
      uncertain[entry] = 0;
    end

    @(posedge rst_ni);
    @(negedge clk_i);
    $display("tb_regfile %s: %0d entries, %0d reads, %0d writes", NAME, NUM_REGS, NUM_RD, NUM_WR);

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
