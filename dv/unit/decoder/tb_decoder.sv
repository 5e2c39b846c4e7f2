// Decoder, bundle rule and steering testbench

module tb_decoder;

  import cor_pkg::*;
  import decoder_tb_pkg::*;

  word_t instr;
  dec_t  dec_large;
  dec_t  dec_small;
  int    errors;
  int    checks;

  cor_decoder #(
      .NUM_REGS(64)
  ) u_decoder_large (
      .instr_i(instr),
      .dec_o  (dec_large)
  );

  cor_decoder #(
      .NUM_REGS(32)
  ) u_decoder_small (
      .instr_i(instr),
      .dec_o  (dec_small)
  );

  // Compare one decode against its expectation
  task automatic check_dec(string label, dec_t got, dec_t exp);
    checks++;
    if (got !== exp) begin
      errors++;
      $display("FAIL %s: word %08h", label, instr);
      $display(
          "  got illegal %0d fu %s op %s rd %0d/%0d rs1 %0d/%0d rs2 %0d/%0d acc %0d/%0d/%0d b_imm %0d imm %08h csr %03h/%0d",
          got.illegal, got.fu.name(), got.op.name(), got.rd, got.rd_we, got.rs1, got.rs1_re,
          got.rs2, got.rs2_re, got.acc, got.acc_re, got.acc_we, got.b_imm, got.imm, got.csr,
          got.csr_imm);
      $display(
          "  exp illegal %0d fu %s op %s rd %0d/%0d rs1 %0d/%0d rs2 %0d/%0d acc %0d/%0d/%0d b_imm %0d imm %08h csr %03h/%0d",
          exp.illegal, exp.fu.name(), exp.op.name(), exp.rd, exp.rd_we, exp.rs1, exp.rs1_re,
          exp.rs2, exp.rs2_re, exp.acc, exp.acc_re, exp.acc_we, exp.b_imm, exp.imm, exp.csr,
          exp.csr_imm);
    end
  endtask

  task automatic try(ins_t ins);
    instr = ins.word;
    #1;
    check_dec({ins.name, " (64 registers)"}, dec_large, expected_dec(ins, 64));
    check_dec({ins.name, " (32 registers)"}, dec_small, expected_dec(ins, 32));
  endtask

  // Every operation with random fields
  task automatic run_operations();
    int start_count;
    start_count = checks;
    for (int round = 0; round < 40; round++) begin
      int rd;
      int rs1;
      int rs2;
      int drd;
      int drs1;
      int drs2;
      int acc;
      int imm12;
      int imm6;
      int csr;
      rd    = pick_reg(5);
      rs1   = pick_reg(5);
      rs2   = pick_reg(5);
      drd   = pick_reg(6);
      drs1  = pick_reg(6);
      drs2  = pick_reg(6);
      acc   = $urandom_range(0, 3);
      imm12 = sext($urandom_range(0, 4095), 12);
      imm6  = $urandom_range(0, 63);
      csr   = $urandom_range(0, 4095);

      try(ins_upper("lui", OP_LUI, OPC_LUI, rd, $urandom_range(0, 'hfffff)));
      try(ins_upper("auipc", OP_AUIPC, OPC_AUIPC, rd, $urandom_range(0, 'hfffff)));
      try(ins_jal(rd, sext($urandom_range(0, 'hfffff), 20) * 2));
      try(ins_jalr(rd, rs1, imm12));

      try(ins_branch("beq", OP_BEQ, 0, rs1, rs2, imm12 * 2));
      try(ins_branch("bne", OP_BNE, 1, rs1, rs2, imm12 * 2));
      try(ins_branch("blt", OP_BLT, 4, rs1, rs2, imm12 * 2));
      try(ins_branch("bge", OP_BGE, 5, rs1, rs2, imm12 * 2));
      try(ins_branch("bltu", OP_BLTU, 6, rs1, rs2, imm12 * 2));
      try(ins_branch("bgeu", OP_BGEU, 7, rs1, rs2, imm12 * 2));

      try(ins_load("lb", OP_LB, 0, rd, rs1, imm12));
      try(ins_load("lh", OP_LH, 1, rd, rs1, imm12));
      try(ins_load("lw", OP_LW, 2, rd, rs1, imm12));
      try(ins_load("lbu", OP_LBU, 4, rd, rs1, imm12));
      try(ins_load("lhu", OP_LHU, 5, rd, rs1, imm12));
      try(ins_store("sb", OP_SB, 0, rs2, rs1, imm12));
      try(ins_store("sh", OP_SH, 1, rs2, rs1, imm12));
      try(ins_store("sw", OP_SW, 2, rs2, rs1, imm12));

      try(ins_imm("addi", OP_ADD, 0, rd, rs1, imm12));
      try(ins_imm("slti", OP_SLT, 2, rd, rs1, imm12));
      try(ins_imm("sltiu", OP_SLTU, 3, rd, rs1, imm12));
      try(ins_imm("xori", OP_XOR, 4, rd, rs1, imm12));
      try(ins_imm("ori", OP_OR, 6, rd, rs1, imm12));
      try(ins_imm("andi", OP_AND, 7, rd, rs1, imm12));
      try(ins_shift_imm("slli", OP_SLL, 1, 0, rd, rs1, imm6 & 31));
      try(ins_shift_imm("srli", OP_SRL, 5, 0, rd, rs1, imm6 & 31));
      try(ins_shift_imm("srai", OP_SRA, 5, 32, rd, rs1, imm6 & 31));

      try(ins_r("add", FU_ALU, OP_ADD, 0, 0, rd, rs1, rs2));
      try(ins_r("sub", FU_ALU, OP_SUB, 32, 0, rd, rs1, rs2));
      try(ins_r("sll", FU_ALU, OP_SLL, 0, 1, rd, rs1, rs2));
      try(ins_r("slt", FU_ALU, OP_SLT, 0, 2, rd, rs1, rs2));
      try(ins_r("sltu", FU_ALU, OP_SLTU, 0, 3, rd, rs1, rs2));
      try(ins_r("xor", FU_ALU, OP_XOR, 0, 4, rd, rs1, rs2));
      try(ins_r("srl", FU_ALU, OP_SRL, 0, 5, rd, rs1, rs2));
      try(ins_r("sra", FU_ALU, OP_SRA, 32, 5, rd, rs1, rs2));
      try(ins_r("or", FU_ALU, OP_OR, 0, 6, rd, rs1, rs2));
      try(ins_r("and", FU_ALU, OP_AND, 0, 7, rd, rs1, rs2));
      try(ins_r("mul", FU_MUL, OP_MUL, 1, 0, rd, rs1, rs2));
      try(ins_r("mulh", FU_MUL, OP_MULH, 1, 1, rd, rs1, rs2));
      try(ins_r("mulhsu", FU_MUL, OP_MULHSU, 1, 2, rd, rs1, rs2));
      try(ins_r("mulhu", FU_MUL, OP_MULHU, 1, 3, rd, rs1, rs2));
      try(ins_r("div", FU_DIV, OP_DIV, 1, 4, rd, rs1, rs2));
      try(ins_r("divu", FU_DIV, OP_DIVU, 1, 5, rd, rs1, rs2));
      try(ins_r("rem", FU_DIV, OP_REM, 1, 6, rd, rs1, rs2));
      try(ins_r("remu", FU_DIV, OP_REMU, 1, 7, rd, rs1, rs2));

      try(ins_csr("csrrw", OP_CSRRW, 1, rd, rs1, csr));
      try(ins_csr("csrrs", OP_CSRRS, 2, rd, rs1, csr));
      try(ins_csr("csrrc", OP_CSRRC, 3, rd, rs1, csr));
      try(ins_csr("csrrwi", OP_CSRRW, 5, rd, rs1, csr));
      try(ins_csr("csrrsi", OP_CSRRS, 6, rd, rs1, csr));
      try(ins_csr("csrrci", OP_CSRRC, 7, rd, rs1, csr));
      try(ins_system("fence", OP_FENCE, enc_i(imm12, rs1, 0, rd, OPC_MISC_MEM)));
      try(ins_system("fence.i", OP_FENCE_I, enc_i(imm12, rs1, 1, rd, OPC_MISC_MEM)));

      try(ins_dsp3("sadd", FU_DSP, OP_SADD, 'h00, drd, drs1, drs2));
      try(ins_dsp3("ssub", FU_DSP, OP_SSUB, 'h01, drd, drs1, drs2));
      try(ins_dsp2("sneg", OP_SNEG, 'h02, drd, drs1));
      try(ins_dsp2("sabs", OP_SABS, 'h03, drd, drs1));
      try(ins_dsp3("ssll", FU_DSP, OP_SSLL, 'h04, drd, drs1, drs2));
      try(ins_dsp_imm("sslli", OP_SSLL, 'h05, drd, drs1, imm6 & 31));
      try(ins_dsp3("min", FU_DSP, OP_MIN, 'h06, drd, drs1, drs2));
      try(ins_dsp3("max", FU_DSP, OP_MAX, 'h07, drd, drs1, drs2));
      try(ins_dsp3("minu", FU_DSP, OP_MINU, 'h08, drd, drs1, drs2));
      try(ins_dsp3("maxu", FU_DSP, OP_MAXU, 'h09, drd, drs1, drs2));
      try(ins_dsp_imm("clip", OP_CLIP, 'h0a, drd, drs1, imm6 & 31));
      try(ins_dsp2("cls", OP_CLS, 'h0b, drd, drs1));
      try(ins_dsp2("mov", OP_MOV, 'h0c, drd, drs1));
      try(ins_dsp3("mulq15", FU_MUL, OP_MULQ15, 'h10, drd, drs1, drs2));
      try(ins_dsp3("mulq31", FU_MUL, OP_MULQ31, 'h11, drd, drs1, drs2));

      try(ins_mac("mac", OP_MAC, 'h00, acc, drs1, drs2));
      try(ins_mac("msu", OP_MSU, 'h01, acc, drs1, drs2));
      try(ins_mac("macs", OP_MACS, 'h02, acc, drs1, drs2));
      try(ins_mac("msus", OP_MSUS, 'h03, acc, drs1, drs2));
      try(ins_accrd("accrd", OP_ACCRD, 'h08, drd, acc, imm6));
      try(ins_accrd("accrdl", OP_ACCRDL, 'h09, drd, acc, 0));
      try(ins_accrd("accrdh", OP_ACCRDH, 'h0a, drd, acc, 0));
      try(ins_mac("accwr", OP_ACCWR, 'h0c, acc, drs1, drs2));
      try(ins_accclr(acc));
    end

    try(ins_system("ecall", OP_ECALL, 32'h0000_0073));
    try(ins_system("ebreak", OP_EBREAK, 32'h0010_0073));
    try(ins_system("mret", OP_MRET, 32'h3020_0073));
    try(ins_system("wfi", OP_WFI, 32'h1050_0073));
    try(ins_nop());
    $display("decoder: %0d operation checks", checks - start_count);
  endtask

  // Reserved encodings and must-be-zero fields
  task automatic run_illegal();
    int start_count;
    start_count = checks;
    try(mk_illegal("all zero", 32'h0000_0000));
    try(mk_illegal("all one", 32'hffff_ffff));
    try(mk_illegal("opcode 0x5b", 32'h0000_005b));
    try(mk_illegal("compressed form", 32'h0000_4501));
    try(mk_illegal("jalr funct3", enc_i(0, 1, 1, 1, OPC_JALR)));
    try(mk_illegal("branch funct3 2", enc_b(8, 1, 2, 2)));
    try(mk_illegal("branch funct3 3", enc_b(8, 1, 2, 3)));
    try(mk_illegal("load funct3 3", enc_i(0, 1, 3, 1, OPC_LOAD)));
    try(mk_illegal("load funct3 6", enc_i(0, 1, 6, 1, OPC_LOAD)));
    try(mk_illegal("load funct3 7", enc_i(0, 1, 7, 1, OPC_LOAD)));
    try(mk_illegal("store funct3 3", enc_s(0, 1, 2, 3, OPC_STORE)));
    try(mk_illegal("store funct3 4", enc_s(0, 1, 2, 4, OPC_STORE)));
    try(mk_illegal("slli funct7", enc_i('h420, 1, 1, 1, OPC_OP_IMM)));
    try(mk_illegal("slli shamt 5", enc_i('h020, 1, 1, 1, OPC_OP_IMM)));
    try(mk_illegal("srai funct7 0x60", enc_i('hc03, 1, 5, 1, OPC_OP_IMM)));
    try(mk_illegal("srli funct7 0x01", enc_i('h023, 1, 5, 1, OPC_OP_IMM)));
    try(mk_illegal("op funct7 0x02", enc_r(2, 3, 2, 0, 1, OPC_OP)));
    try(mk_illegal("op funct7 0x20 xor", enc_r(32, 3, 2, 4, 1, OPC_OP)));
    try(mk_illegal("op funct7 0x20 sll", enc_r(32, 3, 2, 1, 1, OPC_OP)));
    try(mk_illegal("op funct7 0x21", enc_r(33, 3, 2, 0, 1, OPC_OP)));
    try(mk_illegal("misc-mem funct3 2", enc_i(0, 0, 2, 0, OPC_MISC_MEM)));
    try(mk_illegal("system funct3 4", enc_i('h300, 1, 4, 1, OPC_SYSTEM)));
    try(mk_illegal("uret", 32'h0020_0073));
    try(mk_illegal("sret", 32'h1020_0073));
    try(mk_illegal("ecall rd", 32'h0000_00f3));
    try(mk_illegal("ecall rs1", 32'h0000_8073));
    try(mk_illegal("ebreak rs1", 32'h0010_8073));
    try(mk_illegal("mret rd", 32'h3020_00f3));
    try(mk_illegal("wfi rs1", 32'h1050_8073));
    for (int f7 = 0; f7 < 128; f7++) begin
      if (!(f7 inside {[0 : 12], 16, 17})) begin
        try(mk_illegal($sformatf("custom-0 funct7 %02h", f7), enc_dsp(f7, 1, 1, 1, OPC_CUSTOM0)));
      end
      if (!(f7 inside {[0 : 3], [8 : 10], 12, 13, 16})) begin
        try(mk_illegal($sformatf("custom-1 funct7 %02h", f7), enc_dsp(f7, 0, 0, 1, OPC_CUSTOM1)));
      end
    end
    for (int value = 1; value < 64; value++) begin
      try(mk_illegal("sneg rs2", enc_dsp('h02, value, 3, 4, OPC_CUSTOM0)));
      try(mk_illegal("sabs rs2", enc_dsp('h03, value, 3, 4, OPC_CUSTOM0)));
      try(mk_illegal("cls rs2", enc_dsp('h0b, value, 3, 4, OPC_CUSTOM0)));
      try(mk_illegal("mov rs2", enc_dsp('h0c, value, 3, 4, OPC_CUSTOM0)));
      try(mk_illegal("accrdl rs2", enc_dsp('h09, value, 1, 4, OPC_CUSTOM1)));
      try(mk_illegal("accrdh rs2", enc_dsp('h0a, value, 1, 4, OPC_CUSTOM1)));
      try(mk_illegal("accclr rs2", enc_dsp('h0d, value, 0, 1, OPC_CUSTOM1)));
      try(mk_illegal("accclr rs1", enc_dsp('h0d, 0, value, 1, OPC_CUSTOM1)));
      if (value >= 4) begin
        try(mk_illegal("mac acc field", enc_dsp('h00, 2, 3, value, OPC_CUSTOM1)));
        try(mk_illegal("msus acc field", enc_dsp('h03, 2, 3, value, OPC_CUSTOM1)));
        try(mk_illegal("accwr acc field", enc_dsp('h0c, 2, 3, value, OPC_CUSTOM1)));
        try(mk_illegal("accclr acc field", enc_dsp('h0d, 0, 0, value, OPC_CUSTOM1)));
        try(mk_illegal("accrd acc field", enc_dsp('h08, 5, value, 4, OPC_CUSTOM1)));
        try(mk_illegal("accrdl acc field", enc_dsp('h09, 0, value, 4, OPC_CUSTOM1)));
      end
      if (value >= 32) begin
        try(mk_illegal("sslli imm6", enc_dsp('h05, value, 3, 4, OPC_CUSTOM0)));
        try(mk_illegal("clip imm6", enc_dsp('h0a, value, 3, 4, OPC_CUSTOM0)));
      end
    end
    // LPSETUP: loop rd[0], count in rs1, body length imm6 in the rs2 field
    for (int value = 0; value < 64; value++) begin
      dec_t lp;
      ins_t lp_ins;
      lp        = blank();
      lp.fu     = FU_SYS;
      lp.op     = OP_LPSETUP;
      lp.rs1    = reg_t'((value ^ 5) % 32);
      lp.rs1_re = 1'b1;
      // The decoder carries the loop and the body length to WB in the CSR field
      lp.csr    = CSR_W'({1'(value & 1), 6'(value)});
      lp_ins    = mk("lpsetup", enc_dsp('h10, value, (value ^ 5) % 32, value & 1, OPC_CUSTOM1), lp);
      try(lp_ins);
      if (value >= 2) begin
        lp    = illegal_dec();
        lp.fu = FU_SYS;
        lp.op = OP_LPSETUP;
        try(mk("lpsetup loop field", enc_dsp('h10, 3, 4, value, OPC_CUSTOM1), lp));
      end
    end
    $display("decoder: %0d illegal-form checks", checks - start_count);
  endtask

  // Registers above x31 only in the 64-register build
  task automatic run_register_range();
    int start_count;
    start_count = checks;
    for (int r = 30; r < 64; r++) begin
      try(ins_dsp3("sadd rd", FU_DSP, OP_SADD, 'h00, r, 1, 2));
      try(ins_dsp3("sadd rs1", FU_DSP, OP_SADD, 'h00, 1, r, 2));
      try(ins_dsp3("sadd rs2", FU_DSP, OP_SADD, 'h00, 1, 2, r));
      try(ins_dsp2("mov rs1", OP_MOV, 'h0c, 5, r));
      try(ins_dsp_imm("clip rd", OP_CLIP, 'h0a, r, 3, 7));
      try(ins_mac("mac rs2", OP_MAC, 'h00, 1, 3, r));
      try(ins_mac("accwr rs1", OP_ACCWR, 'h0c, 2, r, 3));
      try(ins_accrd("accrd rd", OP_ACCRD, 'h08, r, 1, 9));
      try(ins_dsp3("mulq31 rd", FU_MUL, OP_MULQ31, 'h11, r, r, r));
    end
    try(ins_dsp3("sadd x0", FU_DSP, OP_SADD, 'h00, 0, 0, 0));
    try(ins_accrd("accrdl x0", OP_ACCRDL, 'h09, 0, 3, 0));
    $display("decoder: %0d register-range checks", checks - start_count);
  endtask

  // Bundle environments
  logic [4:0] env_done;
  int         env_errors[5];

  decode_env #(
      .NUM_SLOTS(8),
      .SCHEME   (SCHEME_PAIRED),
      .NUM_REGS (64),
      .NAME     ("paired 8")
  ) u_env_p8 (
      .done_o  (env_done[0]),
      .errors_o(env_errors[0])
  );

  decode_env #(
      .NUM_SLOTS(4),
      .SCHEME   (SCHEME_DEDICATED),
      .NUM_REGS (32),
      .NAME     ("dedicated 4")
  ) u_env_d4 (
      .done_o  (env_done[1]),
      .errors_o(env_errors[1])
  );

  decode_env #(
      .NUM_SLOTS(4),
      .SCHEME   (SCHEME_PAIRED),
      .NUM_REGS (32),
      .NAME     ("paired 4")
  ) u_env_p4 (
      .done_o  (env_done[2]),
      .errors_o(env_errors[2])
  );

  decode_env #(
      .NUM_SLOTS(2),
      .SCHEME   (SCHEME_PAIRED),
      .NUM_REGS (32),
      .NAME     ("paired 2")
  ) u_env_p2 (
      .done_o  (env_done[3]),
      .errors_o(env_errors[3])
  );

  decode_env #(
      .NUM_SLOTS(2),
      .SCHEME   (SCHEME_DEDICATED),
      .NUM_REGS (32),
      .NAME     ("dedicated 2")
  ) u_env_d2 (
      .done_o  (env_done[4]),
      .errors_o(env_errors[4])
  );

  initial begin
    int total;
    errors = 0;
    checks = 0;
    $display("decoder: single-word decode");
    run_operations();
    run_illegal();
    run_register_range();
    $display("decoder: %0d checks, %0d failures", checks, errors);

    wait (&env_done);
    total = errors;
    foreach (env_errors[i]) begin
      total += env_errors[i];
    end
    if (total != 0) begin
      $display("TEST FAILED: %0d errors", total);
      $fatal(1, "decoder testbench failed");
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #50ms;
    $fatal(1, "TEST FAILED: timeout");
  end

endmodule
