// SECDED unit testbench

// Every compared value is widened to the 128 bits of expect_eq on purpose.
/* verilator lint_off WIDTHEXPAND */

module tb_secded;

  import cor_pkg::*;
  import cor_secded_pkg::*;
  import tb_secded_ref::*;

  localparam int unsigned RANDOM_WORDS = 48;

  int unsigned checks;
  int unsigned failures;

  word_t       enc39_data;
  dtcm_addr_t  enc39_addr;
  cw32_t       enc39_cw;
  cw32_t       enc39f_cw;
  cw32_t       dec39_cw;
  dtcm_addr_t  dec39_addr;
  word_t       dec39_data;
  logic        dec39_err;
  logic        dec39_fatal;
  word_t       dec39f_data;
  logic        dec39f_err;
  logic        dec39f_fatal;
  dword_t      enc72_data;
  cw64_t       enc72_cw;
  cw64_t       dec72_cw;
  dword_t      dec72_data;
  logic        dec72_err;
  logic        dec72_fatal;

  // Instances under test
  cor_secded39_enc #(
      .ADDR_FOLD(1'b0)
  ) u_enc39 (
      .data_i     (enc39_data),
      .word_addr_i(enc39_addr),
      .cw_o       (enc39_cw)
  );

  cor_secded39_enc #(
      .ADDR_FOLD(1'b1)
  ) u_enc39f (
      .data_i     (enc39_data),
      .word_addr_i(enc39_addr),
      .cw_o       (enc39f_cw)
  );

  cor_secded39_dec #(
      .ADDR_FOLD(1'b0)
  ) u_dec39 (
      .cw_i       (dec39_cw),
      .word_addr_i(dec39_addr),
      .data_o     (dec39_data),
      .err_o      (dec39_err),
      .fatal_o    (dec39_fatal)
  );

  cor_secded39_dec #(
      .ADDR_FOLD(1'b1)
  ) u_dec39f (
      .cw_i       (dec39_cw),
      .word_addr_i(dec39_addr),
      .data_o     (dec39f_data),
      .err_o      (dec39f_err),
      .fatal_o    (dec39f_fatal)
  );

  cor_secded72_enc u_enc72 (
      .data_i(enc72_data),
      .cw_o  (enc72_cw)
  );

  cor_secded72_dec u_dec72 (
      .cw_i   (dec72_cw),
      .data_o (dec72_data),
      .err_o  (dec72_err),
      .fatal_o(dec72_fatal)
  );

  // Record one comparison
  task automatic expect_eq(string what, logic [127:0] got, logic [127:0] want);
    checks++;
    if (got !== want) begin
      failures++;
      $error("%s: got %h, expected %h", what, got, want);
      if (failures > 20) begin
        $fatal(1, "TEST FAILED: too many errors");
      end
    end
  endtask

  // Check one (39,32) codeword through the function and the module
  task automatic check39(string what, cw32_t cw, logic [16:0] addr, logic fold, word_t data,
                         logic err, logic fatal);
    secded32_res_t res;
    res = fold ? dtcm_check(cw, addr) : secded39_check(cw);
    dec39_cw = cw;
    dec39_addr = addr;
    #1;
    if (fatal) begin
      expect_eq({what, " fatal"}, {res.err, res.fatal}, 2'b01);
      expect_eq({what, " module fatal"},
                fold ? {dec39f_err, dec39f_fatal} : {dec39_err, dec39_fatal}, 2'b01);
    end else begin
      expect_eq({what, " result"}, res, {data, err, 1'b0});
      expect_eq(
          {what, " module result"},
          fold ? {dec39f_data, dec39f_err, dec39f_fatal} : {dec39_data, dec39_err, dec39_fatal}, {
          data, err, 1'b0});
    end
  endtask

  // Check one (72,64) codeword through the function and the module
  task automatic check72(string what, cw64_t cw, dword_t data, logic err, logic fatal);
    secded64_res_t res;
    res      = secded72_check(cw);
    dec72_cw = cw;
    #1;
    if (fatal) begin
      expect_eq({what, " fatal"}, {res.err, res.fatal}, 2'b01);
      expect_eq({what, " module fatal"}, {dec72_err, dec72_fatal}, 2'b01);
    end else begin
      expect_eq({what, " result"}, res, {data, err, 1'b0});
      expect_eq({what, " module result"}, {dec72_data, dec72_err, dec72_fatal}, {data, err, 1'b0});
    end
  endtask

  // Flip every single bit and every pair of bits of a (39,32) codeword
  task automatic sweep39(word_t data, logic [16:0] addr, logic fold);
    cw32_t cw;
    cw = tb_secded_ref::encode39(data, fold ? addr : '0);
    enc39_data = data;
    enc39_addr = addr;
    #1;
    expect_eq("encode39", fold ? dtcm_encode(data, addr) : secded39_encode(data), cw);
    expect_eq("encode39 module", fold ? enc39f_cw : enc39_cw, cw);
    check39("clean39", cw, addr, fold, data, 1'b0, 1'b0);
    for (int unsigned a = 0; a < CW32_W; a++) begin
      check39($sformatf("single39 bit %0d", a), cw ^ (cw32_t'(1) << a), addr, fold, data, 1'b1,
              1'b0);
      for (int unsigned b = a + 1; b < CW32_W; b++) begin
        check39($sformatf("double39 bits %0d %0d", a, b),
                cw ^ (cw32_t'(1) << a) ^ (cw32_t'(1) << b), addr, fold, data, 1'b0, 1'b1);
      end
    end
  endtask

  // Flip every single bit and every pair of bits of a (72,64) codeword
  task automatic sweep72(dword_t data);
    cw64_t cw;
    cw = tb_secded_ref::encode72(data);
    enc72_data = data;
    #1;
    expect_eq("encode72", secded72_encode(data), cw);
    expect_eq("encode72 module", enc72_cw, cw);
    check72("clean72", cw, data, 1'b0, 1'b0);
    for (int unsigned a = 0; a < CW64_W; a++) begin
      check72($sformatf("single72 bit %0d", a), cw ^ (cw64_t'(1) << a), data, 1'b1, 1'b0);
      for (int unsigned b = a + 1; b < CW64_W; b++) begin
        check72($sformatf("double72 bits %0d %0d", a, b),
                cw ^ (cw64_t'(1) << a) ^ (cw64_t'(1) << b), data, 1'b0, 1'b1);
      end
    end
  endtask

  // Read a DTCM word at a wrong address
  task automatic sweep_wrong_row(word_t data, logic [16:0] addr);
    cw32_t cw;
    cw = tb_secded_ref::encode39(data, addr);
    for (int unsigned a = 0; a < 17; a++) begin
      check39($sformatf("wrong row bit %0d", a), cw, addr ^ (17'(1) << a), 1'b1, data, 1'b0, 1'b1);
      for (int unsigned b = a + 1; b < 17; b++) begin
        check39($sformatf("wrong row bits %0d %0d", a, b), cw, addr ^ (17'(1) << a) ^ (17'(1) << b),
                1'b1, data, 1'b0, 1'b1);
      end
    end
  endtask

  // Return whether the set bits of a form one run
  function automatic bit one_run(logic [16:0] value);
    logic [16:0] low;
    low = value & -value;
    return ((value + low) & value) == '0;
  endfunction

  // Read one word at every other address of the fold and check the guarantee
  task automatic wrong_address_guarantee(word_t data, logic [16:0] addr);
    cw32_t cw;
    int unsigned clean;
    int unsigned promised;
    cw = tb_secded_ref::encode39(data, addr);
    clean = 0;
    promised = 0;
    for (int unsigned diff = 1; diff < (1 << 17); diff++) begin
      secded32_res_t res;
      bit must_detect;
      res = dtcm_check(cw, addr ^ 17'(diff));
      must_detect = ($countones(diff) % 2 == 1) || ($countones(diff) == 2) || one_run(17'(diff));
      checks++;
      if (res.err || (!res.fatal && must_detect)) begin
        failures++;
        if (failures <= 20) begin
          $display("FAIL: wrong address %h for %h gave err %b fatal %b", addr ^ 17'(diff), addr,
                   res.err, res.fatal);
        end
      end
      clean += !res.fatal;
      promised += must_detect;
    end
    $display("tb_secded: address %h, %0d other addresses read clean, %0d covered by the guarantee",
             addr, clean, promised);
  endtask

  initial begin
    word_t  words32[$];
    dword_t words64[$];

    checks = 0;
    failures = 0;
    enc39_data = '0;
    enc39_addr = '0;
    dec39_cw = '0;
    dec39_addr = '0;
    enc72_data = '0;
    dec72_cw = '0;

    // Check the reference against the listed columns
    $display("tb_secded: reference columns");
    expect_eq("col39 0", col39(0), 'h07);
    expect_eq("col39 4", col39(4), 'h13);
    expect_eq("col_addr 3", col_addr(3), 'h41);
    expect_eq("col_addr 16", col_addr(16), 'h4d);
    expect_eq("col72 56", col72(56), 'h1f);
    expect_eq("NOP_CW", NOP_CW, tb_secded_ref::encode39(32'h0000_0013));
    expect_eq("zero codeword", secded39_encode('0), '0);

    // Build corner and random words
    words32 = '{
        32'h0000_0000,
        32'hffff_ffff,
        32'h5555_5555,
        32'haaaa_aaaa,
        32'h0000_0013,
        32'h8000_0000,
        32'h0000_0001,
        32'h7fff_ffff
    };
    for (int unsigned n = 0; n < 32; n++) begin
      words32.push_back(word_t'(1) << n);
    end
    for (int unsigned n = 0; n < RANDOM_WORDS; n++) begin
      words32.push_back($urandom());
    end
    words64 = '{
        64'h0,
        '1,
        {32{2'b01}},
        {32{2'b10}},
        64'h8000_0000_0000_0000,
        64'h1,
        64'h7fff_ffff_ffff_ffff,
        64'hffff_ffff_0000_0000
    };
    for (int unsigned n = 0; n < RANDOM_WORDS; n++) begin
      words64.push_back({$urandom(), $urandom()});
    end

    $display("tb_secded: (39,32) over %0d words", words32.size());
    foreach (words32[n]) begin
      sweep39(words32[n], '0, 1'b0);
    end
    $display("tb_secded: %0d checks so far, %0d failures", checks, failures);

    $display("tb_secded: DTCM fold over %0d words", words32.size());
    foreach (words32[n]) begin
      logic [16:0] addr;
      addr = (n < 4) ? {17{n[0]}} : 17'($urandom());
      sweep39(words32[n], addr, 1'b1);
      sweep_wrong_row(words32[n], addr);
    end
    $display("tb_secded: %0d checks so far, %0d failures", checks, failures);

    $display("tb_secded: wrong-address reads over the whole 17-bit word offset");
    wrong_address_guarantee(32'h0000_0000, 17'h0_0000);
    wrong_address_guarantee(32'hdead_beef, 17'h1_2345);
    $display("tb_secded: %0d checks so far, %0d failures", checks, failures);

    $display("tb_secded: (72,64) over %0d words", words64.size());
    foreach (words64[n]) begin
      sweep72(words64[n]);
    end
    $display("tb_secded: %0d checks, %0d failures", checks, failures);

    if (failures != 0) begin
      $fatal(1, "TEST FAILED: %0d of %0d checks", failures, checks);
    end
    if (checks == 0) begin
      $fatal(1, "TEST FAILED: no checks ran");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
