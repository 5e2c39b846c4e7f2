// Lane unit testbench

`include "cor_assert.svh"

module tb_lane;

  import cor_pkg::*;
  import tb_lane_ref_pkg::*;

  localparam int unsigned NUM_SLOTS = 8;
  localparam int unsigned NUM_PAIRS = 4;
  localparam int unsigned ITCM_BYTES = 128 * 1024;
  localparam int unsigned DTCM_BYTES = 256 * 1024;
  localparam int NUM_OPS = 40000;
  localparam int DIV_CYCLES = cor_ex_pkg::DIV_CYCLES;
  localparam int MAX_ERRORS = 10;

  typedef enum int {
    CLASS_ALU,
    CLASS_DSP,
    CLASS_BRANCH,
    CLASS_LOAD,
    CLASS_STORE,
    CLASS_MUL,
    CLASS_ACC,
    CLASS_DIV,
    CLASS_CSR,
    CLASS_OTHER,
    NUM_CLASSES
  } op_class_e;

  // Stage content of the testbench pipeline model
  typedef struct {
    bit valid;
    int index;
    bit held;
    bit captured;
  } stage_t;

  logic      clk;
  logic      rst_n;

  lane_rec_t ex1_rec;
  br_pre_t   ex1_br;
  logic      br_agrees_a;
  logic      br_agrees_b;
  logic      br_agrees_c;
  word_t     ex1_a;
  word_t     ex1_b;
  dword_t    ex1_acc;
  logic      ex1_ecc_err;
  logic      ex1_ecc_fatal;
  logic      ex1_acc_fatal;
  logic      hold_ex1;
  logic      kill_ex1;
  logic      hold_ex2;
  logic      kill_ex2;
  logic      hold_ck;
  logic      kill_ck;
  word_t     csr_rdata;
  logic      csr_illegal;
  logic      div_block;
  logic      withhold;
  logic      entry;
  logic      mem_wait;
  mem_rsp_t  mem_rsp;
  dword_t    ex2_acc;

  // Drive the branch parts that RR computes ahead of EX1
  word_t pre_slot_pc;

  always_comb begin
    pre_slot_pc = ex1_rec.grp.bundle_pc + 32'(ex1_rec.slot) * 4;
    ex1_br.predicted = ex1_rec.pred.taken ? ex1_rec.pred.target : ex1_rec.grp.next_pc;
    ex1_br.target = pre_slot_pc + ex1_rec.dec.imm;
    ex1_br.target_misaligned = ex1_br.target % 4 != 0;
    ex1_br.target_agrees = ex1_br.target == ex1_br.predicted;
    ex1_br.fall_agrees = ex1_rec.grp.next_pc == ex1_br.predicted;
  end

  // Outputs of the lane with every unit (A), its partner (C) and the plain lane (B)
  logic div_ex2_a, div_ex2_b, div_ex2_c;
  cor_ex_pkg::div_peer_t div_peer_a, div_peer_b, div_peer_c;
  logic [6:0] rr_check_a, rr_check_b;
  logic div_wait_a, div_wait_b, div_wait_c;
  logic br_valid_c, br_taken_c, csr_rd_c, csr_will_write_c, acc_re_c;
  word_t br_target_c;
  mem_req_t mem_req_c;
  logic [CSR_W-1:0] csr_raddr_c;
  dword_t acc_base_c;
  acc_t acc_idx_c;
  fwd_t ex2_fwd_c, ck_fwd_c;
  ck_rec_t ck_c;
  acc_fwd_t ck_acc_fwd_c;
  logic br_valid_a, br_valid_b;
  logic br_taken_a, br_taken_b;
  word_t br_target_a, br_target_b;
  mem_req_t mem_req_a, mem_req_b;
  logic [CSR_W-1:0] csr_raddr_a, csr_raddr_b;
  logic csr_rd_a, csr_rd_b;
  logic csr_will_write_a, csr_will_write_b;
  dword_t acc_base_a, acc_base_b;
  logic acc_re_a, acc_re_b;
  acc_t acc_idx_a, acc_idx_b;
  fwd_t ex2_fwd_a, ex2_fwd_b;
  ck_rec_t ck_a, ck_b;
  fwd_t ck_fwd_a, ck_fwd_b;
  acc_fwd_t ck_acc_fwd_a, ck_acc_fwd_b;

  cor_lane #(
      .LANE        (0),
      .HAS_MAC     (1'b1),
      .HAS_MEM_PATH(1'b1),
      .NUM_SLOTS   (NUM_SLOTS),
      .NUM_PAIRS   (NUM_PAIRS),
      .ITCM_BYTES  (ITCM_BYTES),
      .DTCM_BYTES  (DTCM_BYTES)
  ) u_lane_a (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .ex1_rec_i       (ex1_rec),
      .ex1_br_i       (ex1_br),
      .ex1_a_i         (ex1_a),
      .ex1_b_i         (ex1_b),
      .ex1_acc_i       (ex1_acc),
      .ex1_ecc_err_i   (ex1_ecc_err),
      .ex1_gpr_fatal_i (ex1_ecc_fatal),
      .ex1_acc_fatal_i (ex1_acc_fatal),
      .hold_ex1_i      (hold_ex1),
      .kill_ex1_i      (kill_ex1),
      .hold_ex2_i      (hold_ex2),
      .kill_ex2_i      (kill_ex2),
      .hold_ck_i       (hold_ck),
      .kill_ck_i       (kill_ck),
      .br_valid_o      (br_valid_a),
      .br_taken_o      (br_taken_a),
      .br_target_o     (br_target_a),
      .br_agrees_o     (br_agrees_a),
      .mem_req_o       (mem_req_a),
      .csr_raddr_o     (csr_raddr_a),
      .csr_rd_o        (csr_rd_a),
      .csr_will_write_o(csr_will_write_a),
      .csr_rdata_i     (csr_rdata),
      .csr_illegal_i   (csr_illegal),
      .mpu_deny_i       (1'b0),
      .div_block_i      (div_block),
      .withhold_i       (withhold),
      .div_a_check_i    (rr_check_a),
      .div_b_check_i    (rr_check_b),
      .div_peer_i       (div_peer_c),
      .div_peer_o       (div_peer_a),
      .div_discard_i    (1'b0),
      .div_entry_i      (entry),
      .div_ex2_o        (div_ex2_a),
      .div_wait_o       (div_wait_a),
      .div_exc_o        (),
      .div_skip_i       (1'b0),
      .div_cut_i        (1'b0),
      .mem_rsp_i       (mem_rsp),
      .mem_wait_i       (mem_wait),
      .ex2_acc_base_o  (acc_base_a),
      .ex2_acc_re_o    (acc_re_a),
      .ex2_acc_o       (acc_idx_a),
      .ex2_acc_i       (ex2_acc),
      .ex2_fwd_o       (ex2_fwd_a),
      .ck_rec_o        (ck_a),
      .ck_fwd_o        (ck_fwd_a),
      .ck_acc_fwd_o    (ck_acc_fwd_a)
  );

  cor_lane #(
      .LANE        (2),
      .HAS_MAC     (1'b0),
      .HAS_MEM_PATH(1'b0),
      .NUM_SLOTS   (NUM_SLOTS),
      .NUM_PAIRS   (NUM_PAIRS),
      .ITCM_BYTES  (ITCM_BYTES),
      .DTCM_BYTES  (DTCM_BYTES)
  ) u_lane_b (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .ex1_rec_i       (ex1_rec),
      .ex1_br_i       (ex1_br),
      .ex1_a_i         (ex1_a),
      .ex1_b_i         (ex1_b),
      .ex1_acc_i       (ex1_acc),
      .ex1_ecc_err_i   (ex1_ecc_err),
      .ex1_gpr_fatal_i (ex1_ecc_fatal),
      .ex1_acc_fatal_i (ex1_acc_fatal),
      .hold_ex1_i      (hold_ex1),
      .kill_ex1_i      (kill_ex1),
      .hold_ex2_i      (hold_ex2),
      .kill_ex2_i      (kill_ex2),
      .hold_ck_i       (hold_ck),
      .kill_ck_i       (kill_ck),
      .br_valid_o      (br_valid_b),
      .br_taken_o      (br_taken_b),
      .br_target_o     (br_target_b),
      .br_agrees_o     (br_agrees_b),
      .mem_req_o       (mem_req_b),
      .csr_raddr_o     (csr_raddr_b),
      .csr_rd_o        (csr_rd_b),
      .csr_will_write_o(csr_will_write_b),
      .csr_rdata_i     (csr_rdata),
      .csr_illegal_i   (csr_illegal),
      .mpu_deny_i       (1'b0),
      .div_block_i      (div_block),
      .withhold_i       (withhold),
      .div_a_check_i    (rr_check_a),
      .div_b_check_i    (rr_check_b),
      .div_peer_i       ('0),
      .div_peer_o       (div_peer_b),
      .div_discard_i    (1'b0),
      .div_entry_i      (entry),
      .div_ex2_o        (div_ex2_b),
      .div_wait_o       (div_wait_b),
      .div_exc_o        (),
      .div_skip_i       (1'b0),
      .div_cut_i        (1'b0),
      .mem_rsp_i       (mem_rsp),
      .mem_wait_i       (mem_wait),
      .ex2_acc_base_o  (acc_base_b),
      .ex2_acc_re_o    (acc_re_b),
      .ex2_acc_o       (acc_idx_b),
      .ex2_acc_i       (ex2_acc),
      .ex2_fwd_o       (ex2_fwd_b),
      .ck_rec_o        (ck_b),
      .ck_fwd_o        (ck_fwd_b),
      .ck_acc_fwd_o    (ck_acc_fwd_b)
  );
  cor_lane #(
      .LANE        (NUM_PAIRS),
      .HAS_MAC     (1'b1),
      .HAS_MEM_PATH(1'b1),
      .NUM_SLOTS   (NUM_SLOTS),
      .NUM_PAIRS   (NUM_PAIRS),
      .ITCM_BYTES  (ITCM_BYTES),
      .DTCM_BYTES  (DTCM_BYTES)
  ) u_lane_c (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .ex1_rec_i        (ex1_rec),
      .ex1_br_i        (ex1_br),
      .ex1_a_i          (ex1_a),
      .ex1_b_i          (ex1_b),
      .ex1_acc_i        (ex1_acc),
      .ex1_ecc_err_i    (ex1_ecc_err),
      .ex1_gpr_fatal_i  (ex1_ecc_fatal),
      .ex1_acc_fatal_i  (ex1_acc_fatal),
      .hold_ex1_i       (hold_ex1),
      .kill_ex1_i       (kill_ex1),
      .hold_ex2_i       (hold_ex2),
      .kill_ex2_i       (kill_ex2),
      .hold_ck_i        (hold_ck),
      .kill_ck_i        (kill_ck),
      .br_valid_o       (br_valid_c),
      .br_taken_o       (br_taken_c),
      .br_target_o      (br_target_c),
      .br_agrees_o      (br_agrees_c),
      .mem_req_o        (mem_req_c),
      .csr_raddr_o      (csr_raddr_c),
      .csr_rd_o         (csr_rd_c),
      .csr_will_write_o (csr_will_write_c),
      .csr_rdata_i      (csr_rdata),
      .csr_illegal_i    (csr_illegal),
      .mpu_deny_i       (1'b0),
      .div_block_i      (div_block),
      .withhold_i       (withhold),
      .div_a_check_i    (rr_check_a),
      .div_b_check_i    (rr_check_b),
      .div_peer_i       (div_peer_a),
      .div_peer_o       (div_peer_c),
      .div_discard_i    (1'b0),
      .div_entry_i      (entry),
      .div_ex2_o        (div_ex2_c),
      .div_wait_o       (div_wait_c),
      .div_exc_o        (),
      .div_skip_i       (1'b0),
      .div_cut_i        (1'b0),
      .mem_rsp_i        (mem_rsp),
      .mem_wait_i       (mem_wait),
      .ex2_acc_base_o   (acc_base_c),
      .ex2_acc_re_o     (acc_re_c),
      .ex2_acc_o        (acc_idx_c),
      .ex2_acc_i        (ex2_acc),
      .ex2_fwd_o        (ex2_fwd_c),
      .ck_rec_o         (ck_c),
      .ck_fwd_o         (ck_fwd_c),
      .ck_acc_fwd_o     (ck_acc_fwd_c)
  );

  // Operation table and scoreboard
  stim_t ops[$];
  stage_t st_ex1, st_ex2, st_ck;
  int issued;
  int errors;
  int cycle;
  int checked_records;
  int class_count     [NUM_CLASSES];
  int div_fresh, div_reused, kills, resets;
  int branch_agreed, branch_disagreed;
  int pending_replay[$];

  // Divider model, one owner per stage and one kept result per engine
  typedef struct {
    bit active;
    bit engine;
    bit reused;
    bit faulted;
    int done_at;
    int index;
  } div_owner_t;

  typedef struct {
    bit    valid;
    bit    reusable;
    op_e   op;
    word_t a;
    word_t b;
    word_t where;
  } keep_model_t;

  div_owner_t  div_ex1;
  div_owner_t  div_ex2;
  keep_model_t keep_model[2];
  int div_restarts, div_faults, captures, withholds;

  // Split bundle {div, rem} of the same operands, replayed from the rem slot
  stim_t split_div[$];
  int    split_rem_index;
  bit    split_withhold;
  int    split_replays, split_reuses;

  // Next operation to enter EX1, drawn ahead so that RR can present its check bits
  stim_t upcoming;
  bit    upcoming_valid;
  int    corrections;

  // Cycle controls
  bit stall_ex2_r, stall_ck_r, bank_stall_r;
  int kill_depth;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Report a failed comparison
  task automatic fail(string what);
    errors++;
    $display("ERROR: cycle %0d: %s", cycle, what);
    if (errors >= MAX_ERRORS) begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
  endtask

  // Draw an operand with corner values
  function automatic word_t pick_word();
    int r = $urandom_range(0, 99);
    if (r < 6) return 32'h0;
    if (r < 10) return 32'h1;
    if (r < 16) return 32'hffff_ffff;
    if (r < 22) return 32'h8000_0000;
    if (r < 28) return 32'h7fff_ffff;
    if (r < 32) return 32'hffff_8000;
    if (r < 36) return 32'h0000_8000;
    if (r < 40) return 32'h0000_7fff;
    if (r < 50) return word_t'($urandom_range(0, 255)) - 32'd128;
    return $urandom();
  endfunction

  function automatic dword_t pick_dword();
    int r = $urandom_range(0, 99);
    if (r < 8) return 64'h7fff_ffff_ffff_ffff;
    if (r < 16) return 64'h8000_0000_0000_0000;
    if (r < 22) return 64'h7fff_ffff_0000_0000;
    if (r < 28) return 64'h0000_0000_7fff_ffff;
    if (r < 32) return 64'hffff_ffff_8000_0000;
    if (r < 36) return 64'h3fff_ffff_ffff_ffff;
    if (r < 40) return 64'h0;
    if (r < 50) return {{32{1'b1}}, $urandom()};
    return {$urandom(), $urandom()};
  endfunction

  function automatic bit coin();
    return $urandom_range(0, 1) == 1;
  endfunction

  function automatic op_e random_op(op_e first, op_e last);
    return op_e'($urandom_range(int'(first), int'(last)));
  endfunction

  function automatic op_e pick_op(op_class_e c);
    case (c)
      CLASS_ALU: return random_op(OP_ADD, OP_AUIPC);
      CLASS_DSP: return random_op(OP_SADD, OP_MOV);
      CLASS_BRANCH: return random_op(OP_BEQ, OP_JALR);
      CLASS_LOAD: return random_op(OP_LB, OP_LHU);
      CLASS_STORE: return random_op(OP_SB, OP_SW);
      CLASS_MUL: return random_op(OP_MUL, OP_MULQ31);
      CLASS_ACC: return random_op(OP_MAC, OP_ACCCLR);
      CLASS_DIV: return random_op(OP_DIV, OP_REMU);
      CLASS_CSR: return random_op(OP_CSRRW, OP_CSRRC);
      default: return random_op(OP_ECALL, OP_FENCE_I);
    endcase
  endfunction

  function automatic op_class_e class_of(op_e op);
    if (is_in(op, OP_ADD, OP_AUIPC)) return CLASS_ALU;
    if (is_in(op, OP_SADD, OP_MOV)) return CLASS_DSP;
    if (is_in(op, OP_BEQ, OP_JALR)) return CLASS_BRANCH;
    if (is_in(op, OP_LB, OP_LHU)) return CLASS_LOAD;
    if (is_in(op, OP_SB, OP_SW)) return CLASS_STORE;
    if (is_in(op, OP_MUL, OP_MULQ31)) return CLASS_MUL;
    if (is_in(op, OP_MAC, OP_ACCCLR)) return CLASS_ACC;
    if (is_in(op, OP_DIV, OP_REMU)) return CLASS_DIV;
    if (is_in(op, OP_CSRRW, OP_CSRRC)) return CLASS_CSR;
    return CLASS_OTHER;
  endfunction

  // Pick a memory address of one of the interesting kinds
  function automatic word_t pick_address(int size_bytes);
    int    r = $urandom_range(0, 99);
    word_t offset = $urandom_range(0, DTCM_BYTES / 4 - 1) * 4;
    if (r < 70) return DTCM_BASE + offset + word_t'($urandom_range(0, 3) & ~(size_bytes - 1));
    if (r < 80) return DTCM_BASE + offset + word_t'($urandom_range(1, 3));
    if (r < 84) return ITCM_BASE + offset;
    if (r < 88) return DTCM_BASE + DTCM_BYTES + offset;
    if (r < 92) return LRW_BASE + (offset & 32'hfffc);
    if (r < 96) return DTCM_BASE - 4;
    return $urandom() & ~32'h3;
  endfunction

  // Build one random operation
  function automatic stim_t make_op();
    stim_t s;
    int r = $urandom_range(0, 99);
    op_class_e c;
    op_e op;
    int size_bytes;
    word_t addr;
    logic [16:0] word_addr;
    bit accrd_boundary = 1'b0;
    dword_t boundary[5] = '{
        64'h7fff_ffff,
        64'h7fff_fffe,
        64'hffff_ffff_8000_0000,
        64'hffff_ffff_8000_0001,
        64'h0
    };

    if (r < 12) c = CLASS_ALU;
    else if (r < 26) c = CLASS_DSP;
    else if (r < 34) c = CLASS_BRANCH;
    else if (r < 44) c = CLASS_LOAD;
    else if (r < 51) c = CLASS_STORE;
    else if (r < 65) c = CLASS_MUL;
    else if (r < 80) c = CLASS_ACC;
    else if (r < 88) c = CLASS_DIV;
    else if (r < 96) c = CLASS_CSR;
    else c = CLASS_OTHER;
    op = pick_op(c);

    s.rec = '0;
    s.ecc_err = 1'b0;
    s.ecc_fatal = 1'b0;
    s.acc_fatal = 1'b0;
    s.csr_rdata = '0;
    s.csr_illegal = 1'b0;
    s.bank_data = '0;
    s.rsp_word = '0;
    s.flip = '0;
    s.flip_count = 0;
    s.wrong_row = 1'b0;
    s.fwd_err = 1'b0;
    s.rsp_exc = 1'b0;
    s.rec.valid = 1'b1;
    r = $urandom_range(0, 99);
    s.rec.role = (r < 80) ? ROLE_MAIN : (r < 92) ? ROLE_SHADOW : ROLE_IDLE;
    s.rec.slot = slot_t'($urandom_range(0, NUM_SLOTS - 1));
    s.rec.checked = coin();
    s.rec.grp.bundle_pc = $urandom_range(0, ITCM_BYTES / 32 - 1) * 32;
    s.rec.grp.first_slot = slot_t'($urandom_range(0, 7));
    s.rec.grp.last_slot = slot_t'($urandom_range(0, 7));
    s.rec.grp.next_pc = $urandom() & ~32'h3;
    s.rec.grp.mode = mode_e'($urandom_range(0, 2));
    s.rec.grp.split = coin();
    s.rec.grp.second = coin();
    s.rec.grp.bundle_end = coin();
    s.rec.pred.taken = coin();
    s.rec.pred.target = $urandom();
    s.rec.exc_tval = $urandom();

    s.rec.dec.op = op;
    s.rec.dec.rd = reg_t'($urandom_range(0, 63));
    s.rec.dec.rs1 = reg_t'(($urandom_range(0, 3) == 0) ? 0 : $urandom_range(1, 63));
    s.rec.dec.rs2 = reg_t'($urandom_range(0, 63));
    s.rec.dec.acc = acc_t'($urandom_range(0, 3));
    s.rec.dec.csr = 12'($urandom());
    s.a = pick_word();
    s.b = pick_word();

    // Fill the decode fields of each class
    case (c)
      CLASS_ALU: begin
        s.rec.dec.rd_we = s.rec.dec.rd != 0;
        if (op == OP_LUI || op == OP_AUIPC) begin
          s.rec.dec.b_imm = 1'b1;
          s.rec.dec.imm   = $urandom() & 32'hffff_f000;
        end else if (op != OP_SUB && coin()) begin
          s.rec.dec.b_imm = 1'b1;
          s.rec.dec.imm = (op inside {OP_SLL, OP_SRL, OP_SRA}) ? $urandom_range(0, 31) :
              word_t'($signed(12'($urandom())));
        end
      end
      CLASS_DSP: begin
        s.rec.dec.rd_we = s.rec.dec.rd != 0;
        if (op == OP_CLIP || (op == OP_SSLL && coin())) begin
          s.rec.dec.b_imm = 1'b1;
          s.rec.dec.imm   = $urandom_range(0, 31);
        end
      end
      CLASS_BRANCH: begin
        s.rec.dec.rd_we = (op == OP_JAL || op == OP_JALR) && s.rec.dec.rd != 0;
        s.rec.dec.imm   = word_t'($signed(13'($urandom()))) & ~32'h1;
        if ($urandom_range(0, 3) != 0) s.rec.dec.imm &= ~32'h3;
        if ($urandom_range(0, 2) == 0) s.b = s.a;

        // Predict the real target or the fall-through now and then, so both agree
        r = $urandom_range(0, 3);
        if (r == 0) begin
          s.rec.pred.taken  = 1'b1;
          s.rec.pred.target = (op == OP_JALR) ? ((s.a + s.rec.dec.imm) & ~32'h1) :
              s.rec.grp.bundle_pc + 32'(s.rec.slot) * 4 + s.rec.dec.imm;
        end else if (r == 1) begin
          s.rec.pred.taken  = 1'b1;
          s.rec.pred.target = s.rec.grp.next_pc;
        end
      end
      CLASS_LOAD, CLASS_STORE: begin
        s.rec.dec.rd_we = (c == CLASS_LOAD) && s.rec.dec.rd != 0;
        size_bytes = (op inside {OP_LB, OP_LBU, OP_SB}) ? 1 : (op inside {OP_LH, OP_LHU, OP_SH}) ?
            2 : 4;
        s.rec.dec.imm = word_t'($signed(12'($urandom())));
        addr = pick_address(size_bytes);
        s.a = addr - s.rec.dec.imm;
        word_addr = 17'(addr[18:2]);
        s.bank_data = $urandom();
        s.rsp_word = ($urandom_range(0, 9) == 0) ? $urandom() : s.bank_data;
        r = $urandom_range(0, 99);
        if (r < 8) begin
          s.flip_count = 1;
          s.flip[$urandom_range(0, 38)] = 1'b1;
        end else if (r < 13) begin
          s.flip_count = 2;
          s.flip[$urandom_range(0, 18)] = 1'b1;
          s.flip[$urandom_range(19, 38)] = 1'b1;
        end else if (r < 16) begin
          s.wrong_row = 1'b1;
        end
        s.fwd_err = $urandom_range(0, 29) == 0;
        s.rsp_exc = $urandom_range(0, 29) == 0;
      end
      CLASS_MUL: begin
        s.rec.dec.rd_we = s.rec.dec.rd != 0;
        if ($urandom_range(0, 4) == 0) begin
          s.a = (coin()) ? 32'h8000_0000 : 32'h0000_8000;
          s.b = s.a;
        end else if ($urandom_range(0, 4) == 0) begin
          // Keep random upper halves, which MULQ15 must ignore
          s.a = {16'($urandom()), 16'h8000};
          s.b = {16'($urandom()), coin() ? 16'h8000 : 16'h7fff};
        end
      end
      CLASS_ACC: begin
        if (op inside {OP_ACCRD, OP_ACCRDL, OP_ACCRDH}) begin
          s.rec.dec.rd_we  = s.rec.dec.rd != 0;
          s.rec.dec.acc_re = 1'b1;
          if (op == OP_ACCRD) begin
            s.rec.dec.b_imm = 1'b1;
            s.rec.dec.imm   = $urandom_range(0, 63);
            if (coin()) begin
              s.rec.dec.imm = $urandom_range(1, 32);
              s.acc_ex2 = (dword_t'(boundary[$urandom_range(0, 4)]) << s.rec.dec.imm) |
                  ({$urandom(), $urandom()} & ((64'd1 << s.rec.dec.imm) - 1));
              s.acc_rr = s.acc_ex2;
              accrd_boundary = 1'b1;
            end
          end
        end else begin
          s.rec.dec.acc_we = 1'b1;
          s.rec.dec.acc_re = op inside {OP_MAC, OP_MSU, OP_MACS, OP_MSUS};
        end
      end
      CLASS_DIV: begin
        s.rec.dec.rd_we = s.rec.dec.rd != 0;
        r = $urandom_range(0, 9);
        if (r == 0) s.b = 0;
        else if (r == 1) begin
          s.a = 32'h8000_0000;
          s.b = 32'hffff_ffff;
        end
      end
      CLASS_CSR: begin
        s.rec.dec.rd_we = s.rec.dec.rd != 0;
        s.rec.dec.csr_imm = coin();
        s.rec.dec.imm = ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(1, 31);
        s.csr_rdata = pick_word();
        s.csr_illegal = $urandom_range(0, 9) == 0;
      end
      default: ;
    endcase

    // Rare errors and decode exceptions
    s.ecc_err   = $urandom_range(0, 49) == 0;
    s.ecc_fatal = $urandom_range(0, 49) == 0;
    s.acc_fatal = $urandom_range(0, 49) == 0;
    if ($urandom_range(0, 49) == 0) begin
      s.rec.exc_valid = 1'b1;
      s.rec.exc_cause = (coin()) ? EXC_ILLEGAL : EXC_INSTR_ACCESS;
    end
    if (!accrd_boundary) begin
      s.acc_rr  = pick_dword();
      s.acc_ex2 = ($urandom_range(0, 3) == 0) ? s.acc_rr : pick_dword();
    end
    return s;
  endfunction

  // Queue a divide and the remainder of the same operands as the two groups of a bundle
  function automatic void queue_split_divide();
    stim_t first, second;
    first = make_op();
    while (class_of(first.rec.dec.op) != CLASS_DIV) first = make_op();
    first.rec.dec.op = coin() ? OP_DIV : OP_DIVU;
    first.rec.role = ROLE_MAIN;
    first.rec.checked = 1'b1;
    first.rec.exc_valid = 1'b0;
    first.ecc_err = 1'b0;
    first.ecc_fatal = 1'b0;
    first.acc_fatal = 1'b0;
    first.rec.slot = '0;
    first.rec.grp.second = 1'b0;
    second = first;
    second.rec.dec.op = (first.rec.dec.op == OP_DIV) ? OP_REM : OP_REMU;
    second.rec.slot = slot_t'(NUM_PAIRS);
    second.rec.grp.second = 1'b1;
    split_div.push_back(first);
    split_div.push_back(second);
  endfunction

  // Codeword that the bank returns for a load
  function automatic cw32_t bank_codeword(stim_t s);
    word_t addr = s.a + s.rec.dec.imm;
    logic [16:0] word_addr = 17'(addr[18:2]);
    if (s.wrong_row) word_addr[$urandom_range(0, 16)] ^= 1'b1;
    return dtcm_encode(s.bank_data, word_addr) ^ s.flip;
  endfunction

  // Compare one record against the reference
  task automatic check_record(string name, ck_rec_t got, expect_t e);
    ck_rec_t want = e.rec;
    if (got.valid !== 1'b1 || got.role !== want.role || got.slot !== want.slot ||
        got.checked !== want.checked || got.grp !== want.grp) begin
      fail($sformatf("%s: group fields differ (op %s)", name, want.op.name()));
    end
    if (got.rd_we !== want.rd_we || got.acc_we !== want.acc_we || got.ld_en !== want.ld_en ||
        got.st_en !== want.st_en || got.br_taken !== want.br_taken || got.csr_we !== want.csr_we) begin
      fail($sformatf(
           "%s: enables differ (op %s) got %b%b%b%b%b%b want %b%b%b%b%b%b",
           name,
           want.op.name(),
           got.rd_we,
           got.acc_we,
           got.ld_en,
           got.st_en,
           got.br_taken,
           got.csr_we,
           want.rd_we,
           want.acc_we,
           want.ld_en,
           want.st_en,
           want.br_taken,
           want.csr_we
           ));
    end
    if (got.exc_valid !== want.exc_valid || (want.exc_valid && (got.exc_cause !== want.exc_cause ||
        got.exc_tval !== want.exc_tval))) begin
      fail($sformatf(
           "%s: exception differs (op %s) got %b %s %h want %b %s %h",
           name,
           want.op.name(),
           got.exc_valid,
           got.exc_cause.name(),
           got.exc_tval,
           want.exc_valid,
           want.exc_cause.name(),
           want.exc_tval
           ));
    end
    if (got.ecc_err !== want.ecc_err || got.ecc_fatal !== want.ecc_fatal) begin
      fail($sformatf(
           "%s: ECC flags differ (op %s) got %b%b want %b%b",
           name,
           want.op.name(),
           got.ecc_err,
           got.ecc_fatal,
           want.ecc_err,
           want.ecc_fatal
           ));
    end
    if (!e.work) return;
    if (got.op !== want.op || got.rd !== want.rd || got.acc !== want.acc) begin
      fail($sformatf("%s: operation fields differ (op %s)", name, want.op.name()));
    end
    if (got.mem_addr !== want.mem_addr || got.mem_size !== want.mem_size || (e.result_known &&
        (got.st_data !== want.st_data || got.st_strb !== want.st_strb))) begin
      fail($sformatf(
           "%s: memory fields differ (op %s) got %h %0d %h %b want %h %0d %h %b",
           name,
           want.op.name(),
           got.mem_addr,
           got.mem_size,
           got.st_data,
           got.st_strb,
           want.mem_addr,
           want.mem_size,
           want.st_data,
           want.st_strb
           ));
    end
    if (got.br_target !== want.br_target) begin
      fail($sformatf(
           "%s: branch target differs (op %s) got %h want %h",
           name,
           want.op.name(),
           got.br_target,
           want.br_target
           ));
    end
    if (got.csr !== want.csr || got.csr_wdata !== want.csr_wdata) begin
      fail($sformatf(
           "%s: CSR fields differ (op %s) got %h %h want %h %h",
           name,
           want.op.name(),
           got.csr,
           got.csr_wdata,
           want.csr,
           want.csr_wdata
           ));
    end
    if (e.result_known && (got.result !== want.result || got.acc_result !== want.acc_result)) begin
      fail($sformatf(
           "%s: result differs (op %s) got %h %h want %h %h",
           name,
           want.op.name(),
           got.result,
           got.acc_result,
           want.result,
           want.acc_result
           ));
    end
  endtask

  // Check the registered views after a clock edge
  task automatic check_registers();
    expect_t ea, eb;
    stim_t s;

    if (ck_a.valid !== st_ck.valid || ck_b.valid !== st_ck.valid || ck_c.valid !== st_ck.valid) begin
      fail($sformatf("CK valid got %b %b %b want %b", ck_a.valid, ck_b.valid, ck_c.valid,
                     st_ck.valid));
    end
    if (st_ck.valid) begin
      s  = ops[st_ck.index];
      ea = reference(s, 1'b1, 1'b1);
      eb = reference(s, 1'b0, 1'b0);
      check_record("lane A", ck_a, ea);
      check_record("lane B", ck_b, eb);
      check_record("lane C", ck_c, ea);
      if (st_ck.index == split_rem_index) begin
        stim_t replay = s;
        replay.rec.grp.second = 1'b0;
        split_withhold = 1'b1;
        split_rem_index = -1;
        split_div.push_back(replay);
      end
      checked_records++;
      class_count[class_of(s.rec.dec.op)]++;
      if (ck_fwd_a.valid !== 1'b1 || ck_fwd_a.rd !== ck_a.rd || ck_fwd_a.rd_we !== ck_a.rd_we ||
          ck_fwd_a.ready !== 1'b1 || ck_fwd_a.data !== ck_a.result) begin
        fail("CK bypass view differs from the CK record");
      end
      if (ck_acc_fwd_a.valid !== 1'b1 || ck_acc_fwd_a.acc !== ck_a.acc ||
          ck_acc_fwd_a.acc_we !== ck_a.acc_we || ck_acc_fwd_a.data !== ck_a.acc_result) begin
        fail("CK accumulator view differs from the CK record");
      end
    end

    if (ex2_fwd_a.valid !== st_ex2.valid) begin
      fail($sformatf("EX2 view valid got %b want %b", ex2_fwd_a.valid, st_ex2.valid));
    end
    if (st_ex2.valid) begin
      s  = ops[st_ex2.index];
      ea = reference(s, 1'b1, 1'b1);
      if (ex2_fwd_a.rd_we !== ea.rec.rd_we || (ea.work && ex2_fwd_a.rd !== ea.rec.rd)) begin
        fail("EX2 view destination differs");
      end
      if (ea.work && ex2_fwd_a.ready !== ea.ready) begin
        fail($sformatf("EX2 view ready differs (op %s)", s.rec.dec.op.name()));
      end
      if (ea.result_known && ea.ready && ex2_fwd_a.data !== ea.rec.result) begin
        fail($sformatf(
             "EX2 view data differs (op %s) got %h want %h",
             s.rec.dec.op.name(),
             ex2_fwd_a.data,
             ea.rec.result
             ));
      end
      if (acc_re_a !== (ea.work && s.rec.dec.acc_re) || (acc_re_a && acc_idx_a !== s.rec.dec.acc)) begin
        fail("EX2 accumulator read differs");
      end
      if (!st_ex2.captured && acc_base_a !== (st_ex2.held ? s.acc_ex2 : s.acc_rr)) begin
        fail($sformatf(
             "carried accumulator differs got %h want %h",
             acc_base_a,
             st_ex2.held ? s.acc_ex2 : s.acc_rr
             ));
      end
    end
  endtask

  // Slot address and divide test of an operation
  function automatic word_t where_of(stim_t s);
    return s.rec.grp.bundle_pc + word_t'({s.rec.slot, 2'b00});
  endfunction

  function automatic bit fresh_divide(stim_t s);
    return s.rec.role != ROLE_IDLE && is_in(s.rec.dec.op, OP_DIV, OP_REMU) && !s.rec.exc_valid &&
        !s.ecc_fatal && !s.acc_fatal;
  endfunction

  // A kept result matches on the operation and the operands, wherever the divide sits
  function automatic bit keep_hit(stim_t s);
    for (int e = 0; e < 2; e++) begin
      if (keep_model[e].valid && keep_model[e].reusable && keep_model[e].op == s.rec.dec.op &&
          keep_model[e].a == divide_operand(s) && keep_model[e].b == s.b) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Engine of a new divide: that of a kept result it reuses, else the second engine for a
  // second group, and never the engine that the group in EX2 holds
  function automatic bit pick_engine(stim_t s);
    bit engine = s.rec.grp.second;
    for (int e = 1; e >= 0; e--) begin
      if (keep_model[e].valid && keep_model[e].reusable && keep_model[e].op == s.rec.dec.op &&
          keep_model[e].a == divide_operand(s) && keep_model[e].b == s.b) begin
        engine = 1'(e);
      end
    end
    if (s.rec.grp.second && div_ex2.active && div_ex2.engine == engine) engine = !engine;
    return engine;
  endfunction

  // Check the divider wait before the clock edge
  task automatic check_divider();
    bit want_wait;

    // A planted flip may or may not change the result, so a restart is taken when seen
    if (div_ex2.active && div_ex2.faulted && cycle == div_ex2.done_at &&
        u_lane_a.gen_div.u_div.retry[div_ex2.engine]) begin
      div_ex2.done_at += DIV_CYCLES;
      div_restarts++;
    end

    // The compare in the ready cycle is registered, and the group leaves in the cycle after it
    want_wait = div_ex2.active && cycle <= div_ex2.done_at;
    if (div_ex2_a !== div_ex2.active || div_ex2_c !== div_ex2.active || div_ex2_b !== 1'b0) begin
      fail($sformatf("EX2 divide owner got %b %b want %b", div_ex2_a, div_ex2_c, div_ex2.active));
    end
    if (div_wait_a !== want_wait || div_wait_c !== want_wait || div_wait_b !== 1'b0) begin
      fail($sformatf(
           "divide wait got %b %b want %b (ready in cycle %0d)",
           div_wait_a,
           div_wait_c,
           want_wait,
           div_ex2.done_at
           ));
    end
  endtask

  // Check the EX1 outputs before the clock edge
  task automatic check_ex1();
    expect_t ea, eb;
    stim_t s;

    check_divider();
    if (st_ex1.valid) begin
      s  = ops[st_ex1.index];
      ea = reference(s, 1'b1, 1'b1);
    end
    if (!st_ex1.valid) begin
      if (mem_req_a.valid !== 1'b0 || br_valid_a !== 1'b0 || csr_rd_a !== 1'b0) begin
        fail("EX1 outputs active without a group");
      end
      return;
    end

    eb = reference(s, 1'b0, 1'b0);
    if (mem_req_a.valid !== ea.mem_valid || mem_req_b.valid !== 1'b0) begin
      fail($sformatf(
           "memory request valid got %b want %b (op %s addr %h)",
           mem_req_a.valid,
           ea.mem_valid,
           s.rec.dec.op.name(),
           s.a + s.rec.dec.imm
           ));
    end
    if (ea.mem_valid && (mem_req_a.addr !== ea.rec.mem_addr ||
        mem_req_a.size !== ea.rec.mem_size || mem_req_a.load !== ea.rec.ld_en ||
        mem_req_a.store !== ea.rec.st_en || mem_req_a.slot !== s.rec.slot ||
        mem_req_a.sign_ext !== (s.rec.dec.op inside {OP_LB, OP_LH}) ||
        (ea.rec.st_en && mem_req_a.st_data !== ea.rec.st_data))) begin
      fail($sformatf("memory request fields differ (op %s)", s.rec.dec.op.name()));
    end
    if (br_valid_a !== ea.branch_valid || br_valid_b !== eb.branch_valid) begin
      fail("branch valid differs");
    end
    if (ea.branch_valid && (br_taken_a !== ea.rec.br_taken ||
        (ea.rec.br_taken && br_target_a !== ea.rec.br_target))) begin
      fail($sformatf("branch outcome differs (op %s)", s.rec.dec.op.name()));
    end
    if (ea.branch_valid) begin
      word_t predicted_next;
      word_t actual_next;
      predicted_next = s.rec.pred.taken ? s.rec.pred.target : s.rec.grp.next_pc;
      actual_next = ea.rec.br_taken ? ea.rec.br_target : s.rec.grp.next_pc;
      if (br_agrees_a !== (predicted_next == actual_next)
          || br_agrees_c !== (predicted_next == actual_next)) begin
        fail($sformatf("branch agreement with the prediction differs (op %s)",
                       s.rec.dec.op.name()));
      end
      if (predicted_next == actual_next) branch_agreed++;
      else branch_disagreed++;
    end
    if (csr_rd_a !== (ea.csr_read && !kill_ex1) || (ea.csr_read && csr_raddr_a !== s.rec.dec.csr)) begin
      fail("CSR read request differs");
    end
    if (csr_will_write_a !== ea.csr_will_write || csr_will_write_c !== ea.csr_will_write) begin
      fail($sformatf("CSR write notice differs (op %s)", s.rec.dec.op.name()));
    end
  endtask

  // Advance the testbench pipeline model at a clock edge
  task automatic advance_model();
    stim_t s;
    bit    leave_ex1;

    // Start or reuse the EX1 group's divide unless EX2 is held, which split issue (these lanes
    // sit in an 8-slot paired build) turns into a hold of every divide but a second group's
    if (st_ex1.valid && !div_ex1.active && !kill_ex1) begin
      s = ops[st_ex1.index];
      if (fresh_divide(s) && !(hold_ex2 && !s.rec.grp.second
                               && (div_ex2.active || NUM_SLOTS > NUM_PAIRS))) begin
        div_ex1.active = 1'b1;
        div_ex1.engine = pick_engine(s);
        div_ex1.reused = keep_hit(s);
        div_ex1.faulted = 1'b0;
        div_ex1.done_at = cycle + (div_ex1.reused ? 1 : DIV_CYCLES);
        div_ex1.index = st_ex1.index;
        if (!div_ex1.reused && divide_operand(s) != s.a) corrections++;
        if (div_ex1.reused) div_reused++;
        else div_fresh++;
      end
    end

    // Keep every compared result, mark kept results on a withhold or an entry
    if (div_ex2.active && cycle == div_ex2.done_at) begin
      s = ops[div_ex2.index];
      keep_model[div_ex2.engine] = '{1'b1, 1'b0, s.rec.dec.op, s.a, s.b, where_of(s)};
    end
    if (div_ex1.active && cycle == div_ex1.done_at) begin
      s = ops[div_ex1.index];
      keep_model[div_ex1.engine] = '{1'b1, 1'b0, s.rec.dec.op, s.a, s.b, where_of(s)};
    end
    if (withhold || entry) begin
      foreach (keep_model[e]) keep_model[e].reusable = keep_model[e].valid;
    end

    // Move the owners with their groups
    if (kill_ex2) div_ex2.active = 1'b0;
    else if (!hold_ex2) begin
      div_ex2 = div_ex1;
      div_ex2.active = div_ex1.active && st_ex1.valid && !hold_ex1 && !kill_ex1;
    end
    if (kill_ex1 || (st_ex1.valid && !hold_ex1)) div_ex1.active = 1'b0;

    // Stage registers, each obeying its hold and kill
    if (kill_ck) st_ck.valid = 0;
    else if (!hold_ck) begin
      st_ck = st_ex2;
      st_ck.valid = st_ex2.valid && !hold_ex2 && !kill_ex2;
    end
    if (kill_ex2) st_ex2.valid = 0;
    else if (!hold_ex2) begin
      leave_ex1 = st_ex1.valid && !hold_ex1 && !kill_ex1;
      st_ex2 = st_ex1;
      st_ex2.valid = leave_ex1;
      st_ex2.held = 0;
      st_ex2.captured = 0;
    end else if (st_ex2.valid) begin
      st_ex2.held = 1;
      if (!mem_wait && !st_ex2.captured) begin
        st_ex2.captured = 1;
        captures++;
      end
    end

    // Replay killed operations now and then
    if (kill_ex1 && st_ex1.valid && coin()) pending_replay.push_back(st_ex1.index);
    if (kill_ex2 && st_ex2.valid && coin()) pending_replay.push_back(st_ex2.index);

    if (kill_ex1) begin
      st_ex1.valid = 0;
    end else if (!hold_ex1) begin
      st_ex1.valid = 0;
      if (issued < NUM_OPS && upcoming_valid && $urandom_range(0, 9) != 0) begin
        st_ex1.valid = 1;
        ops.push_back(upcoming);
        upcoming_valid = 1'b0;
        if (ops[$].split) begin
          if (ops[$].rec.grp.second) split_rem_index = ops.size() - 1;
          if (!ops[$].rec.grp.second && ops[$].rec.slot != 0) begin
            split_replays++;
            if (keep_hit(ops[$])) split_reuses++;
          end
        end
        // A second group follows a first group, as steering issues them
        if (ops.size() > 1 && ops[ops.size()-2].rec.grp.second && ops.size() - 1 != split_rem_index)
          ops[$].rec.grp.second = 1'b0;
        st_ex1.index = ops.size() - 1;
        issued++;
      end
    end
  endtask

  // Draw the next operation for EX1
  function automatic stim_t draw_next();
    stim_t next;
    if (split_div.size() == 0 && $urandom_range(0, 49) == 0) queue_split_divide();
    if (split_div.size() > 0) begin
      next = split_div.pop_front();
      next.split = 1'b1;
    end else if (pending_replay.size() > 0 && coin()) begin
      next = ops[pending_replay.pop_front()];
      next.split = 1'b0;
    end else if (ops.size() > 0 && class_of(ops[$].rec.dec.op) == CLASS_DIV
                 && $urandom_range(0, 2) == 0) begin
      next = ops[$];
      next.split = 1'b0;
    end else begin
      next = make_op();
      next.split = 1'b0;
    end
    return next;
  endfunction

  // Flip one operand bit of a divide that reads the register file with a correctable error
  function automatic word_t divide_operand(stim_t s);
    if (s.ecc_err && is_in(s.rec.dec.op, OP_DIV, OP_REMU)) return s.a ^ (32'h1 << s.b[4:0]);
    return s.a;
  endfunction

  // Drive the inputs for the cycle
  task automatic drive_inputs();
    stim_t s;

    ex1_rec = '0;
    ex1_a = $urandom();
    ex1_b = $urandom();
    ex1_acc = {$urandom(), $urandom()};
    ex1_ecc_err = 1'b0;
    ex1_ecc_fatal = 1'b0;
    ex1_acc_fatal = 1'b0;
    csr_rdata = $urandom();
    csr_illegal = coin();
    if (st_ex1.valid) begin
      s = ops[st_ex1.index];
      ex1_rec = s.rec;
      ex1_acc = s.acc_rr;
      ex1_ecc_err = s.ecc_err;
      ex1_ecc_fatal = s.ecc_fatal;
      ex1_acc_fatal = s.acc_fatal;
      csr_rdata = s.csr_rdata;
      csr_illegal = s.csr_illegal;
      // Operands may change once the divide has started, the divider keeps its own copy
      if (!(div_ex1.active && coin())) begin
        ex1_a = divide_operand(s);
        ex1_b = s.b;
      end
    end

    // Present the check bits of the next group's file reads
    if (!upcoming_valid && issued < NUM_OPS) begin
      upcoming = draw_next();
      upcoming_valid = 1'b1;
    end
    rr_check_a = 7'($urandom());
    rr_check_b = 7'($urandom());
    if (upcoming_valid) begin
      rr_check_a = 7'(dtcm_encode(upcoming.a, '0) >> 32);
      rr_check_b = 7'(dtcm_encode(upcoming.b, '0) >> 32);
    end

    mem_rsp = '0;
    mem_rsp.bank_cw = 39'({$urandom(), $urandom()});
    mem_rsp.word = $urandom();
    ex2_acc = {$urandom(), $urandom()};
    // A group that has taken its EX2 results sees other values from then on
    if (st_ex2.valid && !st_ex2.captured) begin
      s = ops[st_ex2.index];
      ex2_acc = s.acc_ex2;
      if (is_in(s.rec.dec.op, OP_LB, OP_LHU)) begin
        mem_rsp.valid = 1'b1;
        mem_rsp.bank_cw = bank_codeword(s);
        mem_rsp.word = s.rsp_word;
        mem_rsp.fwd_err = s.fwd_err;
        mem_rsp.exc_valid = s.rsp_exc;
        mem_rsp.exc_cause = EXC_LOAD_ACCESS;
      end
    end
  endtask

  // Plant a flip in the partner's engine while a checked divide runs
  task automatic plant_divider_fault();
    stim_t s;
    if (!div_ex2.active || div_ex2.reused || div_ex2.faulted || cycle >= div_ex2.done_at - 2) return;
    s = ops[st_ex2.index];
    if (!s.rec.checked || s.rec.role == ROLE_IDLE || $urandom_range(0, 3) != 0) return;
    if (div_ex2.engine) begin
      u_lane_c.gen_div.u_div.gen_engine[1].u_engine.remainder_q[0] =
          !u_lane_c.gen_div.u_div.gen_engine[1].u_engine.remainder_q[0];
    end else begin
      u_lane_c.gen_div.u_div.gen_engine[0].u_engine.remainder_q[0] =
          !u_lane_c.gen_div.u_div.gen_engine[0].u_engine.remainder_q[0];
    end
    div_ex2.faulted = 1'b1;
    div_faults++;
  endtask

  // Holds follow the divide waits within the cycle, as in the core
  always_comb begin
    hold_ck   = stall_ck_r;
    hold_ex2  = stall_ex2_r || stall_ck_r || div_wait_a || div_wait_c;
    hold_ex1  = bank_stall_r || hold_ex2;
    mem_wait  = stall_ex2_r;
    div_block = (div_ex2_a || div_ex2_c) && hold_ex2;
  end

  initial begin
    errors = 0;
    issued = 0;
    cycle = 0;
    checked_records = 0;
    div_fresh = 0;
    branch_agreed = 0;
    branch_disagreed = 0;
    div_reused = 0;
    kills = 0;
    resets = 0;
    foreach (class_count[i]) class_count[i] = 0;
    st_ex1 = '{default: 0};
    st_ex2 = '{default: 0};
    st_ck = '{default: 0};
    div_ex1 = '{default: 0};
    div_ex2 = '{default: 0};
    foreach (keep_model[e]) keep_model[e].valid = 1'b0;
    div_restarts = 0;
    div_faults = 0;
    split_rem_index = -1;
    split_withhold = 1'b0;
    split_replays = 0;
    split_reuses = 0;
    corrections = 0;
    upcoming_valid = 1'b0;
    captures = 0;
    withholds = 0;
    stall_ex2_r = 0;
    stall_ck_r = 0;
    bank_stall_r = 0;
    kill_ex1 = 0;
    kill_ex2 = 0;
    kill_ck = 0;
    withhold = 0;
    entry = 0;
    ex1_rec = '0;
    mem_rsp = '0;

    $display("tb_lane: %0d operations on a checked pair of lanes with every unit and a plain lane",
             NUM_OPS);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while (issued < NUM_OPS || st_ex1.valid || st_ex2.valid || st_ck.valid) begin
      @(negedge clk);
      cycle++;
      check_registers();

      // Reset in mid-traffic, twice per run
      if (cycle == 20000 || cycle == 60000) begin
        rst_n = 1'b0;
        st_ex1.valid = 0;
        st_ex2.valid = 0;
        st_ck.valid = 0;
        div_ex1 = '{default: 0};
        div_ex2 = '{default: 0};
        foreach (keep_model[e]) keep_model[e].valid = 1'b0;
        resets++;
        ex1_rec = '0;
        mem_rsp = '0;
        $display("tb_lane: cycle %0d, core reset in mid-traffic", cycle);
        @(negedge clk);
        rst_n = 1'b1;
        check_registers();
      end

      // Pick this cycle's stalls, kills and divider controls
      stall_ex2_r = $urandom_range(0, 99) < 8;
      stall_ck_r = $urandom_range(0, 99) < 3;
      bank_stall_r = $urandom_range(0, 99) < 5;
      kill_depth = ($urandom_range(0, 99) < 3) ? $urandom_range(1, 3) : 0;
      kill_ex1 = kill_depth >= 1;
      kill_ex2 = kill_depth >= 2;
      kill_ck = kill_depth >= 3;
      if (kill_depth > 0) kills++;
      withhold = $urandom_range(0, 99) < 4 || split_withhold;
      split_withhold = 1'b0;
      if (withhold) withholds++;
      entry = !withhold && $urandom_range(0, 99) < 2;
      drive_inputs();
      plant_divider_fault();

      #1;
      check_ex1();
      @(posedge clk);
      advance_model();

      if (cycle % 20000 == 0) begin
        $display("tb_lane: cycle %0d, %0d issued, %0d records checked, %0d errors", cycle, issued,
                 checked_records, errors);
      end
    end

    $display("tb_lane: %0d records checked in %0d cycles, %0d kills, %0d resets", checked_records,
             cycle, kills, resets);
    $display("tb_lane: %0d divides ran, %0d reused a kept result, %0d withholds", div_fresh,
             div_reused, withholds);
    $display("tb_lane: %0d flips planted in a partner divider, %0d restarts, %0d EX2 captures",
             div_faults, div_restarts, captures);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      automatic op_class_e class_id = op_class_e'(c);
      $display("tb_lane:   %-12s %0d", class_id.name(), class_count[c]);
      if (class_count[c] < 100) begin
        fail($sformatf("class %s was checked only %0d times", class_id.name(), class_count[c]));
      end
    end
    $display("tb_lane: %0d split divide bundles replayed from the rem slot, %0d reused the remainder",
             split_replays, split_reuses);
    $display("tb_lane: %0d branches agreed with the prediction, %0d disagreed", branch_agreed,
             branch_disagreed);
    if (branch_agreed < 100 || branch_disagreed < 100) begin
      fail("branch agreement or disagreement was checked fewer than 100 times");
    end
    $display("tb_lane: %0d divides read an operand with a corrected bit", corrections);
    if (split_reuses == 0 || div_reused == 0 || div_restarts == 0 || captures == 0 || resets == 0 || kills == 0 ||
        corrections == 0) begin
      fail("divide reuse, divider restart, operand correction, EX2 capture, reset or kill never happened");
    end
    if (errors != 0) begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
