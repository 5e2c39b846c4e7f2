// Decoder testbench encoders and reference model

package decoder_tb_pkg;

  import cor_pkg::*;

  // Operation word with the decode expected from its fields
  typedef struct {
    string name;
    word_t word;
    dec_t  exp;
    bit    high_reg;
  } ins_t;

  // Encode the base formats
  function automatic word_t enc_r(int f7, int rs2, int rs1, int f3, int rd, logic [6:0] opc);
    return {7'(f7), 5'(rs2), 5'(rs1), 3'(f3), 5'(rd), opc};
  endfunction

  function automatic word_t enc_i(int imm, int rs1, int f3, int rd, logic [6:0] opc);
    return {12'(imm), 5'(rs1), 3'(f3), 5'(rd), opc};
  endfunction

  function automatic word_t enc_s(int imm, int rs2, int rs1, int f3, logic [6:0] opc);
    logic [11:0] v;
    v = 12'(imm);
    return {v[11:5], 5'(rs2), 5'(rs1), 3'(f3), v[4:0], opc};
  endfunction

  function automatic word_t enc_b(int imm, int rs2, int rs1, int f3);
    logic [12:0] v;
    v = 13'(imm);
    return {v[12], v[10:5], 5'(rs2), 5'(rs1), 3'(f3), v[4:1], v[11], OPC_BRANCH};
  endfunction

  function automatic word_t enc_u(int imm20, int rd, logic [6:0] opc);
    return {20'(imm20), 5'(rd), opc};
  endfunction

  function automatic word_t enc_j(int imm, int rd);
    logic [20:0] v;
    v = 21'(imm);
    return {v[20], v[10:1], v[11], v[19:12], 5'(rd), OPC_JAL};
  endfunction

  function automatic word_t enc_dsp(int f7, int rs2, int rs1, int rd, logic [6:0] opc);
    return {7'(f7), 6'(rs2), 6'(rs1), 6'(rd), opc};
  endfunction

  // Start an expectation
  function automatic dec_t blank();
    dec_t d;
    d    = '0;
    d.fu = FU_NONE;
    d.op = OP_NONE;
    return d;
  endfunction

  function automatic dec_t illegal_dec();
    dec_t d;
    d         = blank();
    d.illegal = 1'b1;
    return d;
  endfunction

  function automatic ins_t mk(string name, word_t word, dec_t exp);
    /*verilator no_inline_task*/
    ins_t i;
    i.name     = name;
    i.word     = word;
    i.exp      = exp;
    i.high_reg = 1'b0;
    return i;
  endfunction

  function automatic ins_t mk_illegal(string name, word_t word);
    /*verilator no_inline_task*/
    return mk(name, word, illegal_dec());
  endfunction

  function automatic int sext(int value, int bits);
    int shift;
    shift = 32 - bits;
    return (value <<< shift) >>> shift;
  endfunction

  function automatic dec_t with_rd(dec_t d, int rd);
    d.rd    = reg_t'(rd);
    d.rd_we = rd != 0;
    return d;
  endfunction

  function automatic dec_t with_rs1(dec_t d, int rs1);
    d.rs1    = reg_t'(rs1);
    d.rs1_re = 1'b1;
    return d;
  endfunction

  function automatic dec_t with_rs2(dec_t d, int rs2);
    d.rs2    = reg_t'(rs2);
    d.rs2_re = 1'b1;
    return d;
  endfunction

  function automatic dec_t with_op(fu_e fu, op_e op);
    dec_t d;
    d    = blank();
    d.fu = fu;
    d.op = op;
    return d;
  endfunction

  // RV32I and M operations
  function automatic ins_t ins_r(string name, fu_e fu, op_e op, int f7, int f3, int rd, int rs1,
                                 int rs2);
    /*verilator no_inline_task*/
    dec_t d;
    d = with_op(fu, op);
    d = with_rd(d, rd);
    d = with_rs1(d, rs1);
    d = with_rs2(d, rs2);
    return mk(name, enc_r(f7, rs2, rs1, f3, rd, OPC_OP), d);
  endfunction

  function automatic ins_t ins_imm(string name, op_e op, int f3, int rd, int rs1, int imm12);
    /*verilator no_inline_task*/
    dec_t d;
    d       = with_op(FU_ALU, op);
    d       = with_rd(d, rd);
    d       = with_rs1(d, rs1);
    d.b_imm = 1'b1;
    d.imm   = word_t'(sext(imm12, 12));
    return mk(name, enc_i(imm12, rs1, f3, rd, OPC_OP_IMM), d);
  endfunction

  function automatic ins_t ins_shift_imm(string name, op_e op, int f3, int f7, int rd, int rs1,
                                         int shamt);
    /*verilator no_inline_task*/
    dec_t d;
    int   imm12;
    imm12   = (f7 << 5) | shamt;
    d       = with_op(FU_ALU, op);
    d       = with_rd(d, rd);
    d       = with_rs1(d, rs1);
    d.b_imm = 1'b1;
    d.imm   = word_t'(sext(imm12, 12));
    return mk(name, enc_i(imm12, rs1, f3, rd, OPC_OP_IMM), d);
  endfunction

  function automatic ins_t ins_load(string name, op_e op, int f3, int rd, int rs1, int imm12);
    /*verilator no_inline_task*/
    dec_t d;
    d       = with_op(FU_MEM, op);
    d       = with_rd(d, rd);
    d       = with_rs1(d, rs1);
    d.b_imm = 1'b1;
    d.imm   = word_t'(sext(imm12, 12));
    return mk(name, enc_i(imm12, rs1, f3, rd, OPC_LOAD), d);
  endfunction

  function automatic ins_t ins_store(string name, op_e op, int f3, int rs2, int rs1, int imm12);
    /*verilator no_inline_task*/
    dec_t d;
    d     = with_op(FU_MEM, op);
    d     = with_rs1(d, rs1);
    d     = with_rs2(d, rs2);
    d.imm = word_t'(sext(imm12, 12));
    return mk(name, enc_s(imm12, rs2, rs1, f3, OPC_STORE), d);
  endfunction

  function automatic ins_t ins_branch(string name, op_e op, int f3, int rs1, int rs2, int offset);
    /*verilator no_inline_task*/
    dec_t d;
    d     = with_op(FU_BRANCH, op);
    d     = with_rs1(d, rs1);
    d     = with_rs2(d, rs2);
    d.imm = word_t'(sext(offset, 13));
    return mk(name, enc_b(offset, rs2, rs1, f3), d);
  endfunction

  function automatic ins_t ins_jal(int rd, int offset);
    /*verilator no_inline_task*/
    dec_t d;
    d       = with_op(FU_BRANCH, OP_JAL);
    d       = with_rd(d, rd);
    d.b_imm = 1'b1;
    d.imm   = word_t'(sext(offset, 21));
    return mk("jal", enc_j(offset, rd), d);
  endfunction

  function automatic ins_t ins_jalr(int rd, int rs1, int imm12);
    /*verilator no_inline_task*/
    dec_t d;
    d       = with_op(FU_BRANCH, OP_JALR);
    d       = with_rd(d, rd);
    d       = with_rs1(d, rs1);
    d.b_imm = 1'b1;
    d.imm   = word_t'(sext(imm12, 12));
    return mk("jalr", enc_i(imm12, rs1, 0, rd, OPC_JALR), d);
  endfunction

  function automatic ins_t ins_upper(string name, op_e op, logic [6:0] opc, int rd, int imm20);
    /*verilator no_inline_task*/
    dec_t d;
    d       = with_op(FU_ALU, op);
    d       = with_rd(d, rd);
    d.b_imm = 1'b1;
    d.imm   = word_t'(imm20) << 12;
    return mk(name, enc_u(imm20, rd, opc), d);
  endfunction

  function automatic ins_t ins_csr(string name, op_e op, int f3, int rd, int rs1, int csr);
    /*verilator no_inline_task*/
    dec_t d;
    d     = with_op(FU_SYS, op);
    d     = with_rd(d, rd);
    d.csr = 12'(csr);
    if (f3 >= 4) begin
      d.csr_imm = 1'b1;
      d.imm     = word_t'(rs1);
    end else begin
      d = with_rs1(d, rs1);
    end
    return mk(name, enc_i(csr, rs1, f3, rd, OPC_SYSTEM), d);
  endfunction

  function automatic ins_t ins_system(string name, op_e op, word_t word);
    /*verilator no_inline_task*/
    return mk(name, word, with_op(FU_SYS, op));
  endfunction

  // DSP operations
  function automatic ins_t ins_dsp3(string name, fu_e fu, op_e op, int f7, int rd, int rs1,
                                    int rs2);
    /*verilator no_inline_task*/
    dec_t d;
    ins_t i;
    d          = with_op(fu, op);
    d          = with_rd(d, rd);
    d          = with_rs1(d, rs1);
    d          = with_rs2(d, rs2);
    i          = mk(name, enc_dsp(f7, rs2, rs1, rd, OPC_CUSTOM0), d);
    i.high_reg = rd >= 32 || rs1 >= 32 || rs2 >= 32;
    return i;
  endfunction

  function automatic ins_t ins_dsp2(string name, op_e op, int f7, int rd, int rs1);
    /*verilator no_inline_task*/
    dec_t d;
    ins_t i;
    d          = with_op(FU_DSP, op);
    d          = with_rd(d, rd);
    d          = with_rs1(d, rs1);
    i          = mk(name, enc_dsp(f7, 0, rs1, rd, OPC_CUSTOM0), d);
    i.high_reg = rd >= 32 || rs1 >= 32;
    return i;
  endfunction

  function automatic ins_t ins_dsp_imm(string name, op_e op, int f7, int rd, int rs1, int imm6);
    /*verilator no_inline_task*/
    dec_t d;
    ins_t i;
    d          = with_op(FU_DSP, op);
    d          = with_rd(d, rd);
    d          = with_rs1(d, rs1);
    d.b_imm    = 1'b1;
    d.imm      = word_t'(imm6);
    i          = mk(name, enc_dsp(f7, imm6, rs1, rd, OPC_CUSTOM0), d);
    i.high_reg = rd >= 32 || rs1 >= 32;
    return i;
  endfunction

  function automatic ins_t ins_mac(string name, op_e op, int f7, int acc, int rs1, int rs2);
    /*verilator no_inline_task*/
    dec_t d;
    ins_t i;
    d          = with_op(FU_MUL, op);
    d          = with_rs1(d, rs1);
    d          = with_rs2(d, rs2);
    d.acc      = acc_t'(acc);
    d.acc_re   = op != OP_ACCWR;
    d.acc_we   = 1'b1;
    i          = mk(name, enc_dsp(f7, rs2, rs1, acc, OPC_CUSTOM1), d);
    i.high_reg = rs1 >= 32 || rs2 >= 32;
    return i;
  endfunction

  function automatic ins_t ins_accrd(string name, op_e op, int f7, int rd, int acc, int imm6);
    /*verilator no_inline_task*/
    dec_t d;
    ins_t i;
    d        = with_op(FU_MUL, op);
    d        = with_rd(d, rd);
    d.acc    = acc_t'(acc);
    d.acc_re = 1'b1;
    if (op == OP_ACCRD) begin
      d.b_imm = 1'b1;
      d.imm   = word_t'(imm6);
    end
    i          = mk(name, enc_dsp(f7, imm6, acc, rd, OPC_CUSTOM1), d);
    i.high_reg = rd >= 32;
    return i;
  endfunction

  function automatic ins_t ins_accclr(int acc);
    /*verilator no_inline_task*/
    dec_t d;
    d        = with_op(FU_MUL, OP_ACCCLR);
    d.acc    = acc_t'(acc);
    d.acc_we = 1'b1;
    return mk("accclr", enc_dsp('h0d, 0, 0, acc, OPC_CUSTOM1), d);
  endfunction

  function automatic ins_t ins_nop();
    /*verilator no_inline_task*/
    dec_t d;
    d       = with_op(FU_ALU, OP_ADD);
    d       = with_rs1(d, 0);
    d.b_imm = 1'b1;
    return mk("nop", NOP_WORD, d);
  endfunction

  // Pick a register field, sometimes x0, for a format of the given width
  function automatic int pick_reg(int bits);
    int r;
    r = $urandom_range(0, 9);
    if (r == 0) begin
      return 0;
    end
    return $urandom_range(1, (1 << bits) - 1);
  endfunction

  // Build one random operation of the listed kind, legal or not
  localparam int unsigned NUM_KINDS = 40;

  function automatic ins_t random_ins(int kind);
    /*verilator no_inline_task*/
    int rd;
    int rs1;
    int rs2;
    int drd;
    int drs1;
    int drs2;
    int acc;
    int imm12;
    int imm6;
    rd    = pick_reg(5);
    rs1   = pick_reg(5);
    rs2   = pick_reg(5);
    drd   = pick_reg(6);
    drs1  = pick_reg(6);
    drs2  = pick_reg(6);
    acc   = $urandom_range(0, 3);
    imm12 = sext($urandom_range(0, 4095), 12);
    imm6  = $urandom_range(0, 63);
    unique case (kind)
      0: return ins_r("add", FU_ALU, OP_ADD, 0, 0, rd, rs1, rs2);
      1: return ins_r("sub", FU_ALU, OP_SUB, 32, 0, rd, rs1, rs2);
      2: return ins_r("sra", FU_ALU, OP_SRA, 32, 5, rd, rs1, rs2);
      3: return ins_r("mul", FU_MUL, OP_MUL, 1, 0, rd, rs1, rs2);
      4: return ins_r("mulhu", FU_MUL, OP_MULHU, 1, 3, rd, rs1, rs2);
      5: return ins_r("div", FU_DIV, OP_DIV, 1, 4, rd, rs1, rs2);
      6: return ins_r("remu", FU_DIV, OP_REMU, 1, 7, rd, rs1, rs2);
      7: return ins_imm("addi", OP_ADD, 0, rd, rs1, imm12);
      8: return ins_imm("xori", OP_XOR, 4, rd, rs1, imm12);
      9: return ins_shift_imm("srai", OP_SRA, 5, 32, rd, rs1, $urandom_range(0, 31));
      10: return ins_load("lw", OP_LW, 2, rd, rs1, imm12);
      11: return ins_load("lbu", OP_LBU, 4, rd, rs1, imm12);
      12: return ins_store("sw", OP_SW, 2, rs2, rs1, imm12);
      13: return ins_store("sb", OP_SB, 0, rs2, rs1, imm12);
      14: return ins_branch("bne", OP_BNE, 1, rs1, rs2, sext($urandom_range(0, 4095), 12) * 2);
      15: return ins_jal(rd, sext($urandom_range(0, 'hfffff), 20) * 2);
      16: return ins_jalr(rd, rs1, imm12);
      17: return ins_upper("lui", OP_LUI, OPC_LUI, rd, $urandom_range(0, 'hfffff));
      18: return ins_upper("auipc", OP_AUIPC, OPC_AUIPC, rd, $urandom_range(0, 'hfffff));
      19: return ins_csr("csrrs", OP_CSRRS, 2, rd, rs1, 'hb00);
      20: return ins_csr("csrrwi", OP_CSRRW, 5, rd, rs1, 'h340);
      21: return ins_system("ecall", OP_ECALL, 32'h0000_0073);
      22: return ins_system("ebreak", OP_EBREAK, 32'h0010_0073);
      23: return ins_system("fence", OP_FENCE, 32'h0ff0_000f);
      24: return ins_dsp3("sadd", FU_DSP, OP_SADD, 'h00, drd, drs1, drs2);
      25: return ins_dsp3("maxu", FU_DSP, OP_MAXU, 'h09, drd, drs1, drs2);
      26: return ins_dsp3("mulq15", FU_MUL, OP_MULQ15, 'h10, drd, drs1, drs2);
      27: return ins_dsp2("mov", OP_MOV, 'h0c, drd, drs1);
      28: return ins_dsp_imm("clip", OP_CLIP, 'h0a, drd, drs1, imm6 & 31);
      29: return ins_mac("mac", OP_MAC, 'h00, acc, drs1, drs2);
      30: return ins_mac("accwr", OP_ACCWR, 'h0c, acc, drs1, drs2);
      31: return ins_accrd("accrd", OP_ACCRD, 'h08, drd, acc, imm6);
      32: return ins_accrd("accrdh", OP_ACCRDH, 'h0a, drd, acc, 0);
      33: return ins_accclr(acc);
      34: return mk_illegal("bad opcode", {25'($urandom), 7'h5b});
      35: return mk_illegal("sneg rs2", enc_dsp('h02, 1 + (imm6 & 31), drs1, drd, OPC_CUSTOM0));
      36: return ins_r("and", FU_ALU, OP_AND, 0, 7, rd, rs1, rs2);
      37: return ins_system("mret", OP_MRET, 32'h3020_0073);
      38: return ins_load("lh", OP_LH, 1, rd, rs1, imm12);
      default: return ins_nop();
    endcase
  endfunction

  // Reference (39,32) encoder, columns listed in ascending order of weight-3 values
  function automatic logic [6:0] column39(int bit_index);
    int found;
    found = 0;
    for (int value = 0; value < 128; value++) begin
      if ($countones(7'(value)) == 3) begin
        if (found == bit_index) begin
          return 7'(value);
        end
        found++;
      end
    end
    return '0;
  endfunction

  function automatic cw32_t encode39(word_t data);
    /*verilator no_inline_task*/
    logic [6:0] check;
    check = '0;
    for (int j = 0; j < 32; j++) begin
      if (data[j]) begin
        check ^= column39(j);
      end
    end
    return {check, data};
  endfunction

  // Apply the specification's decode rules for a build
  function automatic dec_t expected_dec(ins_t ins, int num_regs);
    /*verilator no_inline_task*/
    if (ins.high_reg && num_regs == 32) begin
      return illegal_dec();
    end
    return ins.exp;
  endfunction

endpackage
