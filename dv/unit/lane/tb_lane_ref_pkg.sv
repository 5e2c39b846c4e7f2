// Lane reference model

package tb_lane_ref_pkg;

  import cor_pkg::*;

  typedef logic signed [127:0] big_t;

  // One operation as the testbench offers it to a lane
  typedef struct {
    lane_rec_t rec;
    word_t     a;
    word_t     b;
    dword_t    acc_rr;
    dword_t    acc_ex2;
    logic      ecc_err;
    logic      ecc_fatal;
    logic      acc_fatal;
    word_t     csr_rdata;
    logic      csr_illegal;
    word_t     bank_data;
    word_t     rsp_word;
    cw32_t     flip;
    int        flip_count;
    logic      wrong_row;
    logic      fwd_err;
    logic      rsp_exc;
    logic      split;
  } stim_t;

  // What a lane must produce, with the fields that must match
  typedef struct {
    ck_rec_t rec;
    logic    result_known;
    logic    work;
    logic    mem_valid;
    logic    csr_read;
    logic    csr_will_write;
    logic    branch_valid;
    logic    ready;
  } expect_t;

  localparam big_t MIN32 = -(big_t'(1) <<< 31);
  localparam big_t MAX32 = (big_t'(1) <<< 31) - 1;
  localparam big_t MIN64 = -(big_t'(1) <<< 63);
  localparam big_t MAX64 = (big_t'(1) <<< 63) - 1;

  function automatic big_t sx(word_t v);
    return big_t'($signed(v));
  endfunction

  function automatic big_t ux(word_t v);
    return big_t'({96'b0, v});
  endfunction

  function automatic big_t sx64(dword_t v);
    return big_t'($signed(v));
  endfunction

  function automatic big_t sx16(logic [15:0] v);
    return big_t'($signed(v));
  endfunction

  function automatic big_t clamp(big_t v, big_t lo, big_t hi);
    if (v < lo) return lo;
    if (v > hi) return hi;
    return v;
  endfunction

  function automatic big_t pow2(int k);
    return big_t'(1) <<< k;
  endfunction

  // Floor of v / 2^k
  function automatic big_t floor_div(big_t v, int k);
    return v >>> k;
  endfunction

  // Hsiao columns, enumerated from their definition
  function automatic logic [6:0] weight_column(int weight, int index);
    int found = 0;
    for (int v = 0; v < 128; v++) begin
      if ($countones(v) == weight) begin
        if (found == index) return 7'(v);
        found++;
      end
    end
    return '0;
  endfunction

  // Word-address columns of the DTCM, from the specification's table
  localparam logic [6:0] DTCM_ADDR_COLUMN[17] = '{
      7'h6a,
      7'h56,
      7'h4b,
      7'h41,
      7'h55,
      7'h65,
      7'h48,
      7'h5c,
      7'h66,
      7'h69,
      7'h60,
      7'h50,
      7'h72,
      7'h44,
      7'h42,
      7'h53,
      7'h4d
  };

  function automatic cw32_t dtcm_encode(word_t data, logic [16:0] word_addr);
    logic [6:0] check = '0;
    for (int j = 0; j < 32; j++) if (data[j]) check ^= weight_column(3, j);
    for (int k = 0; k < 17; k++) if (word_addr[k]) check ^= DTCM_ADDR_COLUMN[k];
    return {check, data};
  endfunction

  function automatic logic is_in(op_e op, op_e first, op_e last);
    return op >= first && op <= last;
  endfunction

  // Reference divide, RISC-V rules
  function automatic word_t divide(op_e op, word_t a, word_t b);
    big_t q, r;
    case (op)
      OP_DIV: begin
        if (b == 0) return 32'hffff_ffff;
        if (a == 32'h8000_0000 && b == 32'hffff_ffff) return a;
        q = sx(a) / sx(b);
        return q[31:0];
      end
      OP_DIVU: begin
        if (b == 0) return 32'hffff_ffff;
        q = ux(a) / ux(b);
        return q[31:0];
      end
      OP_REM: begin
        if (b == 0) return a;
        if (a == 32'h8000_0000 && b == 32'hffff_ffff) return 0;
        r = sx(a) % sx(b);
        return r[31:0];
      end
      default: begin
        if (b == 0) return a;
        r = ux(a) % ux(b);
        return r[31:0];
      end
    endcase
  endfunction

  function automatic word_t count_sign_bits(word_t a);
    int n = 0;
    for (int i = 30; i >= 0; i--) begin
      if (a[i] != a[31]) break;
      n++;
    end
    return word_t'(n);
  endfunction

  // Compute the expected CK record of one lane
  function automatic expect_t reference(stim_t s, bit has_mac, bit has_mem);
    expect_t e;
    dec_t    d = s.rec.dec;
    op_e     op = d.op;
    word_t   pc = s.rec.grp.bundle_pc + 4 * s.rec.slot;
    word_t   b_eff = d.b_imm ? d.imm : s.b;
    word_t   addr = s.a + d.imm;
    big_t v, p;
    int    k;
    logic  taken;
    word_t target;
    logic  is_mem = is_in(op, OP_LB, OP_SW);
    logic  is_load = is_in(op, OP_LB, OP_LHU);
    logic  is_mul = is_in(op, OP_MUL, OP_ACCCLR) || is_in(op, OP_DIV, OP_REMU);
    logic  is_branch = is_in(op, OP_BEQ, OP_JALR);
    logic  is_csr = is_in(op, OP_CSRRW, OP_CSRRC);
    logic  csr_writes;
    word_t csr_src;
    logic  misaligned;
    logic  in_dtcm;
    logic  in_device;
    logic  in_window;
    int    size_bytes;
    word_t raw;
    word_t picked;

    e.rec = '0;
    e.result_known = 1'b0;
    e.work = 1'b0;
    e.mem_valid = 1'b0;
    e.csr_read = 1'b0;
    e.csr_will_write = 1'b0;
    e.branch_valid = 1'b0;
    e.ready = 1'b0;
    e.work = s.rec.valid && s.rec.role != ROLE_IDLE;
    e.rec.valid = 1'b1;
    e.rec.role = s.rec.role;
    e.rec.slot = s.rec.slot;
    e.rec.checked = s.rec.checked;
    e.rec.grp = s.rec.grp;
    e.rec.op = op;
    e.rec.rd = d.rd;
    e.rec.rd_we = e.work && d.rd_we;
    e.rec.acc = d.acc;
    e.rec.acc_we = e.work && d.acc_we;
    e.rec.ld_en = e.work && is_load;
    e.rec.st_en = e.work && is_in(op, OP_SB, OP_SW);
    e.rec.mem_size = SIZE_B;
    e.ready = !(is_load || is_in(op, OP_MUL, OP_ACCCLR) || is_in(op, OP_DIV, OP_REMU));

    // Results of every class
    case (op)
      OP_ADD: e.rec.result = s.a + b_eff;
      OP_SUB: e.rec.result = s.a - b_eff;
      OP_SLL: e.rec.result = s.a << b_eff[4:0];
      OP_SLT: e.rec.result = (sx(s.a) < sx(b_eff)) ? 1 : 0;
      OP_SLTU: e.rec.result = (s.a < b_eff) ? 1 : 0;
      OP_XOR: e.rec.result = s.a ^ b_eff;
      OP_SRL: e.rec.result = s.a >> b_eff[4:0];
      OP_SRA: begin
        v = sx(s.a) >>> b_eff[4:0];
        e.rec.result = v[31:0];
      end
      OP_OR: e.rec.result = s.a | b_eff;
      OP_AND: e.rec.result = s.a & b_eff;
      OP_LUI: e.rec.result = d.imm;
      OP_AUIPC: e.rec.result = pc + d.imm;
      OP_SADD: begin
        v = clamp(sx(s.a) + sx(b_eff), MIN32, MAX32);
        e.rec.result = v[31:0];
      end
      OP_SSUB: begin
        v = clamp(sx(s.a) - sx(b_eff), MIN32, MAX32);
        e.rec.result = v[31:0];
      end
      OP_SNEG: begin
        v = clamp(-sx(s.a), MIN32, MAX32);
        e.rec.result = v[31:0];
      end
      OP_SABS: begin
        v = sx(s.a);
        if (v < 0) v = -v;
        v = clamp(v, MIN32, MAX32);
        e.rec.result = v[31:0];
      end
      OP_SSLL: begin
        v = clamp(sx(s.a) * pow2(int'(b_eff & 31)), MIN32, MAX32);
        e.rec.result = v[31:0];
      end
      OP_MIN: e.rec.result = (sx(s.a) < sx(b_eff)) ? s.a : b_eff;
      OP_MAX: e.rec.result = (sx(s.a) > sx(b_eff)) ? s.a : b_eff;
      OP_MINU: e.rec.result = (s.a < b_eff) ? s.a : b_eff;
      OP_MAXU: e.rec.result = (s.a > b_eff) ? s.a : b_eff;
      OP_CLIP: begin
        k = int'(b_eff & 63);
        v = clamp(sx(s.a), -pow2(k), pow2(k) - 1);
        e.rec.result = v[31:0];
      end
      OP_CLS: e.rec.result = count_sign_bits(s.a);
      OP_MOV: e.rec.result = s.a;
      OP_JAL, OP_JALR: e.rec.result = pc + 4;
      OP_MUL: begin
        p = sx(s.a) * sx(s.b);
        e.rec.result = p[31:0];
      end
      OP_MULH: begin
        p = sx(s.a) * sx(s.b);
        e.rec.result = p[63:32];
      end
      OP_MULHSU: begin
        p = sx(s.a) * ux(s.b);
        e.rec.result = p[63:32];
      end
      OP_MULHU: begin
        p = ux(s.a) * ux(s.b);
        e.rec.result = p[63:32];
      end
      OP_MULQ15: begin
        p = sx16(s.a[15:0]) * sx16(s.b[15:0]);
        v = clamp(floor_div(p + pow2(14), 15), -pow2(15), pow2(15) - 1);
        e.rec.result = v[31:0];
      end
      OP_MULQ31: begin
        p = sx(s.a) * sx(s.b);
        v = clamp(floor_div(p + pow2(30), 31), MIN32, MAX32);
        e.rec.result = v[31:0];
      end
      OP_ACCRD: begin
        k = int'(b_eff & 63);
        v = sx64(s.acc_ex2) + ((k > 0) ? pow2(k - 1) : 0);
        v = clamp(floor_div(v, k), MIN32, MAX32);
        e.rec.result = v[31:0];
      end
      OP_ACCRDL: e.rec.result = s.acc_ex2[31:0];
      OP_ACCRDH: e.rec.result = s.acc_ex2[63:32];
      OP_DIV, OP_DIVU, OP_REM, OP_REMU: e.rec.result = divide(op, s.a, s.b);
      OP_CSRRW, OP_CSRRS, OP_CSRRC: e.rec.result = s.csr_rdata;
      default: e.rec.result = '0;
    endcase

    // Accumulator results
    p = sx(s.a) * sx(s.b);
    case (op)
      OP_MAC: begin
        v = sx64(s.acc_ex2) + p;
        e.rec.acc_result = v[63:0];
      end
      OP_MSU: begin
        v = sx64(s.acc_ex2) - p;
        e.rec.acc_result = v[63:0];
      end
      OP_MACS: begin
        v = clamp(sx64(s.acc_ex2) + p, MIN64, MAX64);
        e.rec.acc_result = v[63:0];
      end
      OP_MSUS: begin
        v = clamp(sx64(s.acc_ex2) - p, MIN64, MAX64);
        e.rec.acc_result = v[63:0];
      end
      OP_ACCWR: e.rec.acc_result = {s.b, s.a};
      default:  e.rec.acc_result = '0;
    endcase
    if (!e.rec.acc_we) e.rec.acc_result = '0;

    // Branches
    case (op)
      OP_BEQ: taken = s.a == s.b;
      OP_BNE: taken = s.a != s.b;
      OP_BLT: taken = sx(s.a) < sx(s.b);
      OP_BGE: taken = sx(s.a) >= sx(s.b);
      OP_BLTU: taken = s.a < s.b;
      OP_BGEU: taken = s.a >= s.b;
      OP_JAL, OP_JALR: taken = 1'b1;
      default: taken = 1'b0;
    endcase
    target = (op == OP_JALR) ? ((s.a + d.imm) & ~32'd1) : pc + d.imm;
    e.branch_valid = e.work && is_branch && !s.rec.exc_valid;
    e.rec.br_taken = e.work && taken;
    e.rec.br_target = taken ? target : '0;

    // Memory
    size_bytes = (op inside {OP_LB, OP_LBU, OP_SB}) ? 1 : (op inside {OP_LH, OP_LHU, OP_SH}) ? 2 : 4;
    misaligned = (addr % size_bytes) != 0;
    in_dtcm = addr >= DTCM_BASE && addr < DTCM_BASE + tb_lane_dtcm_bytes();
    in_window = addr >= LRW_BASE && addr < LRW_BASE + 32'h1000 && size_bytes == 4;
    // Every address above the 64 KiB register aperture belongs to the devices
    in_device = addr >= LRW_BASE + 32'h1_0000;
    if (is_mem) begin
      e.rec.mem_addr = addr;
      e.rec.mem_size = (size_bytes == 1) ? SIZE_B : (size_bytes == 2) ? SIZE_H : SIZE_W;
    end
    if (is_in(op, OP_SB, OP_SW)) begin
      for (int i = 0; i < size_bytes; i++) begin
        e.rec.st_data[8*((addr%4)+i)+:8] = s.b[8*i+:8];
        e.rec.st_strb[(addr%4)+i] = 1'b1;
      end
    end

    // CSR
    csr_src = d.csr_imm ? word_t'(d.imm[4:0]) : s.a;
    csr_writes = (op == OP_CSRRW) || (d.csr_imm ? d.imm[4:0] != 0 : d.rs1 != 0);
    if (is_csr) begin
      e.rec.csr = d.csr;
      e.rec.csr_we = e.work && csr_writes;
      e.rec.csr_wdata = (op == OP_CSRRW) ? csr_src : (op == OP_CSRRS) ? (s.csr_rdata | csr_src) :
          (s.csr_rdata & ~csr_src);
    end
    e.csr_read = e.work && is_csr && !s.rec.exc_valid;
    e.csr_will_write = is_csr && csr_writes;

    // Exceptions, the earliest cause wins
    if (e.work) begin
      e.rec.exc_valid = 1'b1;
      if (s.rec.exc_valid) begin
        e.rec.exc_cause = s.rec.exc_cause;
        e.rec.exc_tval  = s.rec.exc_tval;
      end else if ((is_mul && !has_mac) || (is_mem && !has_mem)) begin
        e.rec.exc_cause = EXC_ILLEGAL;
        e.rec.exc_tval  = s.rec.exc_tval;
      end else if (s.ecc_fatal || s.acc_fatal) begin
        // The value names the files, bit 0 the GPRs and bit 1 the accumulators
        e.rec.exc_cause = EXC_MACHINE_CHECK;
        e.rec.exc_tval  = word_t'({s.acc_fatal, s.ecc_fatal});
      end else if (is_csr && s.csr_illegal) begin
        e.rec.exc_cause = EXC_ILLEGAL;
        e.rec.exc_tval  = s.rec.exc_tval;
      end else if (is_branch && taken && target[1:0] != 0) begin
        e.rec.exc_cause = EXC_INSTR_MISALIGNED;
        e.rec.exc_tval  = target;
      end else if (is_mem && misaligned) begin
        e.rec.exc_cause = is_load ? EXC_LOAD_MISALIGNED : EXC_STORE_MISALIGNED;
        e.rec.exc_tval  = addr;
      end else if (is_mem && !in_dtcm && !in_window && !in_device) begin
        e.rec.exc_cause = is_load ? EXC_LOAD_ACCESS : EXC_STORE_ACCESS;
        e.rec.exc_tval  = addr;
      end else begin
        e.rec.exc_valid = 1'b0;
      end
    end
    e.mem_valid = has_mem && e.work && is_mem && !e.rec.exc_valid;

    // Load data and its check in EX2
    e.rec.ecc_err = e.work && s.ecc_err;
    e.rec.ecc_fatal = e.work && (s.ecc_fatal || s.acc_fatal);
    if (is_load) begin
      raw = s.rsp_word >> (8 * (addr % 4));
      case (op)
        OP_LB:   picked = {{24{raw[7]}}, raw[7:0]};
        OP_LBU:  picked = {24'b0, raw[7:0]};
        OP_LH:   picked = {{16{raw[15]}}, raw[15:0]};
        OP_LHU:  picked = {16'b0, raw[15:0]};
        default: picked = s.rsp_word;
      endcase
      e.rec.result = picked;
      if (e.mem_valid) begin
        if (s.flip_count == 1 || s.fwd_err) e.rec.ecc_err = 1'b1;
        if (s.rsp_exc) begin
          e.rec.exc_valid = 1'b1;
          e.rec.exc_cause = EXC_LOAD_ACCESS;
          e.rec.exc_tval  = addr;
        end else if (s.flip_count == 2 || s.wrong_row) begin
          // An uncorrectable word is replayed once, unless an operand or forwarding flag
          // withholds the group on every pass anyway
          e.rec.ecc_err   = 1'b1;
          e.rec.exc_valid = 1'b1;
          e.rec.exc_cause = (s.ecc_err || s.fwd_err) ? EXC_LOAD_ACCESS : EXC_LOAD_UNCORR;
          e.rec.exc_tval  = addr;
        end
      end
    end

    e.result_known = e.work && !e.rec.exc_valid;
    return e;
  endfunction

  // DTCM size of the lane under test
  function automatic word_t tb_lane_dtcm_bytes();
    return 32'h0004_0000;
  endfunction

endpackage
