// SECDED codes

package cor_secded_pkg;

  import cor_pkg::*;

  typedef struct packed {
    word_t data;
    logic  err;
    logic  fatal;
  } secded32_res_t;

  typedef struct packed {
    dword_t data;
    logic   err;
    logic   fatal;
  } secded64_res_t;

  localparam int unsigned DTCM_ADDR_W = 17;

  typedef logic [CHK32_W-1:0] chk32_t;
  typedef logic [CHK64_W-1:0] chk64_t;
  typedef logic [DTCM_ADDR_W-1:0] dtcm_addr_t;

  // List (39,32) data columns, weight 3 ascending
  // verilog_format: off
  localparam chk32_t H39_DATA_COL[XLEN] = '{
      7'h07, 7'h0b, 7'h0d, 7'h0e, 7'h13, 7'h15, 7'h16, 7'h19,
      7'h1a, 7'h1c, 7'h23, 7'h25, 7'h26, 7'h29, 7'h2a, 7'h2c,
      7'h31, 7'h32, 7'h34, 7'h38, 7'h43, 7'h45, 7'h46, 7'h49,
      7'h4a, 7'h4c, 7'h51, 7'h52, 7'h54, 7'h58, 7'h61, 7'h62
  };
  // verilog_format: on

  // List DTCM word-address columns
  // Every column has bit 6 set and odd weight below it, so a wrong-address syndrome is never
  // correctable. The order keeps every run of adjacent columns from summing to zero.
  // verilog_format: off
  localparam chk32_t DTCM_ADDR_COL[DTCM_ADDR_W] = '{
      7'h6a, 7'h56, 7'h4b, 7'h41, 7'h55, 7'h65, 7'h48, 7'h5c,
      7'h66, 7'h69, 7'h60, 7'h50, 7'h72, 7'h44, 7'h42, 7'h53,
      7'h4d
  };
  // verilog_format: on

  // List (72,64) data columns, weight 3 then weight 5
  // verilog_format: off
  localparam chk64_t H72_DATA_COL[64] = '{
      8'h07, 8'h0b, 8'h0d, 8'h0e, 8'h13, 8'h15, 8'h16, 8'h19,
      8'h1a, 8'h1c, 8'h23, 8'h25, 8'h26, 8'h29, 8'h2a, 8'h2c,
      8'h31, 8'h32, 8'h34, 8'h38, 8'h43, 8'h45, 8'h46, 8'h49,
      8'h4a, 8'h4c, 8'h51, 8'h52, 8'h54, 8'h58, 8'h61, 8'h62,
      8'h64, 8'h68, 8'h70, 8'h83, 8'h85, 8'h86, 8'h89, 8'h8a,
      8'h8c, 8'h91, 8'h92, 8'h94, 8'h98, 8'ha1, 8'ha2, 8'ha4,
      8'ha8, 8'hb0, 8'hc1, 8'hc2, 8'hc4, 8'hc8, 8'hd0, 8'he0,
      8'h1f, 8'h2f, 8'h37, 8'h3b, 8'h3d, 8'h3e, 8'h4f, 8'h57
  };
  // verilog_format: on

  // Compute check bits of a 32-bit word
  function automatic chk32_t secded39_parity(word_t data);
    chk32_t parity;
    parity = '0;
    for (int unsigned j = 0; j < XLEN; j++) begin
      parity ^= {CHK32_W{data[j]}} & H39_DATA_COL[j];
    end
    return parity;
  endfunction

  // Compute check bits of a DTCM word address
  function automatic chk32_t dtcm_addr_parity(dtcm_addr_t word_addr);
    chk32_t parity;
    parity = '0;
    for (int unsigned k = 0; k < DTCM_ADDR_W; k++) begin
      parity ^= {CHK32_W{word_addr[k]}} & DTCM_ADDR_COL[k];
    end
    return parity;
  endfunction

  // Compute check bits of a 64-bit word
  function automatic chk64_t secded72_parity(dword_t data);
    chk64_t parity;
    parity = '0;
    for (int unsigned j = 0; j < 64; j++) begin
      parity ^= {CHK64_W{data[j]}} & H72_DATA_COL[j];
    end
    return parity;
  endfunction

  // Correct a (39,32) codeword from its syndrome
  function automatic secded32_res_t secded39_correct(cw32_t cw, chk32_t syndrome);
    secded32_res_t res;
    logic          check_hit;

    res.data = cw[XLEN-1:0];
    res.err  = 1'b0;
    for (int unsigned j = 0; j < XLEN; j++) begin
      if (syndrome == H39_DATA_COL[j]) begin
        res.data[j] = ~cw[j];
        res.err     = 1'b1;
      end
    end

    check_hit = 1'b0;
    for (int unsigned i = 0; i < CHK32_W; i++) begin
      if (syndrome == chk32_t'(1 << i)) begin
        check_hit = 1'b1;
      end
    end

    res.err   = res.err | check_hit;
    res.fatal = (syndrome != '0) && !res.err;
    return res;
  endfunction

  // Correct a (72,64) codeword from its syndrome
  function automatic secded64_res_t secded72_correct(cw64_t cw, chk64_t syndrome);
    secded64_res_t res;
    logic          check_hit;

    res.data = cw[63:0];
    res.err  = 1'b0;
    for (int unsigned j = 0; j < 64; j++) begin
      if (syndrome == H72_DATA_COL[j]) begin
        res.data[j] = ~cw[j];
        res.err     = 1'b1;
      end
    end

    check_hit = 1'b0;
    for (int unsigned i = 0; i < CHK64_W; i++) begin
      if (syndrome == chk64_t'(1 << i)) begin
        check_hit = 1'b1;
      end
    end

    res.err   = res.err | check_hit;
    res.fatal = (syndrome != '0) && !res.err;
    return res;
  endfunction

  // Find the bit that corrects a (39,32) codeword, if any
  function automatic cw32_t secded39_flip(chk32_t syndrome);
    cw32_t flip;
    flip = '0;
    for (int unsigned j = 0; j < XLEN; j++) begin
      flip[j] = (syndrome == H39_DATA_COL[j]);
    end
    for (int unsigned i = 0; i < CHK32_W; i++) begin
      flip[XLEN+i] = (syndrome == chk32_t'(1 << i));
    end
    return flip;
  endfunction

  // Find the bit that corrects a (72,64) codeword, if any
  function automatic cw64_t secded72_flip(chk64_t syndrome);
    cw64_t flip;
    flip = '0;
    for (int unsigned j = 0; j < 64; j++) begin
      flip[j] = (syndrome == H72_DATA_COL[j]);
    end
    for (int unsigned i = 0; i < CHK64_W; i++) begin
      flip[64+i] = (syndrome == chk64_t'(1 << i));
    end
    return flip;
  endfunction

  function automatic chk32_t secded39_syndrome(cw32_t cw);
    return cw[CW32_W-1:XLEN] ^ secded39_parity(cw[XLEN-1:0]);
  endfunction

  function automatic chk64_t secded72_syndrome(cw64_t cw);
    return cw[CW64_W-1:64] ^ secded72_parity(cw[63:0]);
  endfunction

  function automatic cw32_t secded39_encode(word_t data);
    return {secded39_parity(data), data};
  endfunction

  function automatic secded32_res_t secded39_check(cw32_t cw);
    return secded39_correct(cw, secded39_syndrome(cw));
  endfunction

  function automatic cw32_t dtcm_encode(word_t data, dtcm_addr_t word_addr);
    return {secded39_parity(data) ^ dtcm_addr_parity(word_addr), data};
  endfunction

  function automatic secded32_res_t dtcm_check(cw32_t cw, dtcm_addr_t word_addr);
    return secded39_correct(cw, secded39_syndrome(cw) ^ dtcm_addr_parity(word_addr));
  endfunction

  function automatic cw64_t secded72_encode(dword_t data);
    return {secded72_parity(data), data};
  endfunction

  function automatic secded64_res_t secded72_check(cw64_t cw);
    return secded72_correct(cw, secded72_syndrome(cw));
  endfunction

  // Units that never compare against NOP_CW would flag it otherwise.
  /* verilator lint_off UNUSEDPARAM */
  localparam cw32_t NOP_CW = secded39_encode(NOP_WORD);
  /* verilator lint_on UNUSEDPARAM */

endpackage
