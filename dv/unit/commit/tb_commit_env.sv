// Checker, commit gate and rollback against a reference model

module tb_commit_env
  import cor_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 8,
    parameter scheme_e SCHEME = SCHEME_PAIRED,
    parameter int unsigned NUM_CYCLES = 20000,
    parameter int unsigned SEED = 1,
    parameter string NAME = "paired8"
) (
    output logic        done_o,
    output int unsigned errors_o
);

  localparam int unsigned NUM_LANES = (SCHEME == SCHEME_PAIRED) ? NUM_SLOTS : 2 * NUM_SLOTS;
  localparam int unsigned NUM_PAIRS = NUM_LANES / 2;
  localparam int unsigned NUM_MEM = (SCHEME == SCHEME_PAIRED && NUM_SLOTS == 2) ? 1 : 2;
  localparam int unsigned NUM_WR = (SCHEME == SCHEME_PAIRED) ? NUM_LANES : NUM_SLOTS;
  localparam int unsigned NUM_MAC = (NUM_PAIRS == 1) ? 2 : 4;
  localparam int unsigned INC_W = $clog2(MAX_SLOTS + 1);
  localparam int unsigned RETRY_W = 4;
  localparam int unsigned BUNDLE_BYTES = 4 * NUM_SLOTS;
  localparam int unsigned H = NUM_PAIRS;
  localparam word_t CODE_MASK = 32'h0000_0ffc;
  localparam word_t BOOT_PC = 32'h0000_0100;
  localparam word_t MTVEC = 32'h0000_0800;

  // Operation kinds of the generated program
  typedef enum int {
    K_NOP,
    K_ALU,
    K_MAC,
    K_LOAD,
    K_STORE,
    K_BRANCH,
    K_CSR,
    K_MRET,
    K_FENCE
  } kind_e;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // Stimulus
  ck_rec_t [NUM_LANES-1:0] ck;
  logic hold_ck;
  logic fetch_enable;
  word_t mepc;
  logic ex1_leave;
  wb_rec_t [NUM_LANES-1:0] wb_flip;
  logic [NUM_PAIRS-1:0] mismatch_flip, compared_flip;
  logic ck_fail_flip;
  logic irq_valid, irq_enable, irq_hold, dbg_halt_req, test_group;
  priv_e priv;

  // Checker outputs
  wb_rec_t [NUM_LANES-1:0] wb;
  word_t [NUM_MEM-1:0] wb_st_data;
  logic [NUM_MEM-1:0][3:0] wb_st_strb;
  logic [NUM_PAIRS-1:0] compared, mismatch;
  field_mask_t [NUM_PAIRS-1:0] mask;
  logic ck_fail;
  logic [1:0] wb_div_commit;
  fwd_t [NUM_LANES-1:0] wb_fwd;
  acc_fwd_t [NUM_LANES-1:0] wb_acc_fwd;

  // Gate view after the injected flop flips
  wb_rec_t [NUM_LANES-1:0] wb_gate;
  logic [NUM_PAIRS-1:0] compared_gate, mismatch_gate;
  logic ck_fail_gate;

  assign wb_gate = wb ^ wb_flip;
  assign compared_gate = compared ^ compared_flip;
  assign mismatch_gate = mismatch ^ mismatch_flip;
  assign ck_fail_gate = ck_fail ^ ck_fail_flip;

  // Gate outputs
  gpr_wr_t [NUM_WR-1:0] gpr_wr;
  acc_wr_t [NUM_MAC-1:0] acc_wr;
  logic [NUM_MEM-1:0] commit_st;
  logic csr_we;
  logic [CSR_W-1:0] csr_waddr;
  word_t csr_wdata;
  logic trap;
  logic [XLEN-1:0] trap_cause;
  word_t trap_epc, trap_tval;
  logic mret, serialize, fatal;
  logic [INC_W-1:0] instret_inc;
  logic commit_valid, withhold, withhold_fast;
  withhold_e withhold_cause;
  logic btb_valid, btb_taken;
  word_t btb_pc, btb_target;
  word_t   arch_pc;
  commit_t commit;
  logic irq_take, dbg_take;

  // Rollback outputs
  logic redirect_valid, kill_all, sb_flush, replay_window;
  word_t redirect_pc;
  logic [NUM_LANES-1:0] div_flush;
  cw32_t record_pc;
  withhold_e record_cause;
  logic [NUM_PAIRS-1:0][RETRY_W-1:0] pair_retry;
  logic [RETRY_W-1:0] replay_count;
  logic [RETRY_W-1:0] pair_limit, replay_limit;
  logic [NUM_PAIRS-1:0] faulty;
  logic pair_marked, rb_fatal, rb_halt;

  // Repairs of the triplicated and encoded flops
  logic checker_copy_err, gate_copy_err, rb_copy_err;

  cor_checker #(
      .NUM_SLOTS(NUM_SLOTS),
      .SCHEME   (SCHEME)
  ) u_checker (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .ck_i        (ck),
      .hold_ck_i   (hold_ck),
      .kill_ck_i   (kill_all),
      .wb_o        (wb),
      .wb_st_data_o(wb_st_data),
      .wb_st_strb_o(wb_st_strb),
      .compared_o  (compared),
      .mismatch_o  (mismatch),
      .mask_o      (mask),
      .ck_fail_o   (ck_fail),
      .copy_err_o  (checker_copy_err),
      .wb_fwd_o    (wb_fwd),
      .wb_acc_fwd_o(wb_acc_fwd)
  );

  cor_ck_divide #(
      .NUM_SLOTS(NUM_SLOTS),
      .SCHEME   (SCHEME)
  ) u_ck_divide (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ck_i           (ck),
      .hold_ck_i      (hold_ck),
      .kill_ck_i      (kill_all),
      .wb_div_commit_o(wb_div_commit)
  );

  cor_commit_gate #(
      .NUM_SLOTS(NUM_SLOTS),
      .SCHEME   (SCHEME)
  ) u_gate (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .boot_addr_i       (BOOT_PC),
      .fetch_enable_i    (fetch_enable),
      .wb_i              (wb_gate),
      .wb_st_data_i      (wb_st_data),
      .wb_st_strb_i      (wb_st_strb),
      .compared_i        (compared_gate),
      .mismatch_i        (mismatch_gate),
      .ck_fail_i         (ck_fail_gate),
      .wb_div_commit_i   (priv == PRIV_M ? wb_div_commit[1] : wb_div_commit[0]),
      .mtvec_i           (MTVEC),
      .mepc_i            (mepc),
      .priv_i            (priv),
      .irq_valid_i       (irq_valid),
      .irq_source_i      ('0),
      .irq_enable_i      (irq_enable),
      .irq_hold_i        (irq_hold),
      .loop_i            ('0),
      .loop_setup_o      (),
      .loop_setup_field_o(),
      .loop_setup_count_o(),
      .loop_counted_o    (),
      .dbg_halt_req_i    (dbg_halt_req),
      .dbg_ebreak_en_i   (1'b0),
      .dbg_pc_we_i       (1'b0),
      .dbg_pc_i          ('0),
      .dbg_take_o        (dbg_take),
      .dbg_ebreak_o      (),
      .bundle_done_o     (),
      .test_i            (test_group),
      .irq_take_o        (irq_take),
      .gpr_wr_o          (gpr_wr),
      .acc_wr_o          (acc_wr),
      .commit_st_o       (commit_st),
      .csr_we_o          (csr_we),
      .csr_waddr_o       (csr_waddr),
      .csr_wdata_o       (csr_wdata),
      .trap_o            (trap),
      .trap_cause_o      (trap_cause),
      .trap_epc_o        (trap_epc),
      .trap_tval_o       (trap_tval),
      .mret_o            (mret),
      .serialize_o       (serialize),
      .instret_inc_o     (instret_inc),
      .fatal_o           (fatal),
      .commit_valid_o    (commit_valid),
      .withhold_o        (withhold),
      .withhold_cause_o  (withhold_cause),
      .withhold_fast_o   (withhold_fast),
      .btb_upd_valid_o   (btb_valid),
      .btb_upd_pc_o      (btb_pc),
      .btb_upd_taken_o   (btb_taken),
      .btb_upd_target_o  (btb_target),
      .arch_pc_o         (arch_pc),
      .commit_o          (commit),
      .copy_err_o        (gate_copy_err)
  );

  cor_rollback #(
      .NUM_SLOTS(NUM_SLOTS),
      .SCHEME   (SCHEME),
      .RETRY_W  (RETRY_W)
  ) u_rollback (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .ck_fail_i        (ck_fail_gate),
      .mismatch_i       (mismatch_gate),
      .mismatch_mask_i  (mask),
      .commit_i         (commit_valid),
      .withhold_i       (withhold),
      .withhold_cause_i (withhold_cause),
      .withhold_fast_i  (withhold_fast),
      .trap_i           (trap),
      .mret_i           (mret),
      .serialize_i      (serialize),
      .arch_pc_i        (arch_pc),
      .ex1_leave_i      (ex1_leave),
      .pair_fail_limit_i(pair_limit),
      .replay_limit_i   (replay_limit),
      .fatal_event_i    (fatal),
      .redirect_valid_o (redirect_valid),
      .redirect_pc_o    (redirect_pc),
      .kill_all_o       (kill_all),
      .sb_flush_o       (sb_flush),
      .div_flush_o      (div_flush),
      .replay_window_o  (replay_window),
      .record_pc_o      (record_pc),
      .record_cause_o   (record_cause),
      .retry_counts_o   (pair_retry),
      .replay_count_o   (replay_count),
      .faulty_pairs_o   (faulty),
      .pair_marked_o    (pair_marked),
      .fatal_o          (rb_fatal),
      .halt_o           (rb_halt),
      .copy_err_o       (rb_copy_err)
  );

  // Reference helpers

  int unsigned errors = 0;
  logic [63:0] rng_state = 64'h9e37_79b9_7f4a_7c15 ^ 64'(SEED);

  // Draw a pseudo-random word (xorshift64*)
  function automatic logic [31:0] rand32();
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return 32'((rng_state * 64'h2545_f491_4f6c_dd1d) >> 32);
  endfunction

  function automatic int unsigned rand_below(int unsigned limit);
    return rand32() % limit;
  endfunction

  function automatic bit chance(int unsigned percent);
    return rand_below(100) < percent;
  endfunction

  // Mix a PC and slot into stable program content
  function automatic logic [31:0] mix(word_t pc, int unsigned index);
    logic [31:0] x;
    x = pc * 32'h9e37_79b1 ^ (index * 32'h85eb_ca77) ^ (SEED * 32'hc2b2_ae3d);
    x ^= x >> 15;
    x *= 32'h2c1b_3c6d;
    x ^= x >> 12;
    x *= 32'h297a_2d39;
    x ^= x >> 15;
    return x;
  endfunction

  // Hsiao columns as listed in the specification
  logic [6:0] col39[32];
  logic [7:0] col72[64];

  initial begin
    int unsigned n;
    n = 0;
    for (int v = 0; v < 128 && n < 32; v++) begin
      if ($countones(v) == 3) begin
        col39[n] = 7'(v);
        n++;
      end
    end
    n = 0;
    for (int v = 0; v < 256 && n < 56; v++) begin
      if ($countones(v) == 3) begin
        col72[n] = 8'(v);
        n++;
      end
    end
    for (int v = 0; v < 256 && n < 64; v++) begin
      if ($countones(v) == 5) begin
        col72[n] = 8'(v);
        n++;
      end
    end
  end

  function automatic cw32_t enc39(word_t data);
    logic [6:0] check = '0;
    for (int j = 0; j < 32; j++) begin
      if (data[j]) check ^= col39[j];
    end
    return {check, data};
  endfunction

  function automatic cw64_t enc72(dword_t data);
    logic [7:0] check = '0;
    for (int j = 0; j < 64; j++) begin
      if (data[j]) check ^= col72[j];
    end
    return {check, data};
  endfunction

  // Slot roles of the bundle format
  function automatic bit is_mem_slot(int s);
    return s < int'(NUM_MEM);
  endfunction

  function automatic bit is_mul_slot(int s);
    if (SCHEME == SCHEME_DEDICATED) return s < 2;
    return s < 2 || (s >= int'(H) && s < int'(H) + 2);
  endfunction

  // Program content at a slot
  function automatic kind_e slot_kind(word_t bundle_pc, int s);
    logic [31:0] h = mix(bundle_pc, s);
    int unsigned pick = h % 100;
    if (pick < 30) return K_NOP;
    if (s == int'(NUM_SLOTS) - 1) begin
      if (pick < 55) return K_BRANCH;
      if (pick < 62) return K_CSR;
      if (pick < 66) return K_MRET;
      if (pick < 70) return K_FENCE;
    end
    if (is_mem_slot(s) && pick < 50) return (pick < 40) ? K_LOAD : K_STORE;
    if (is_mul_slot(s) && pick >= 85) return K_MAC;
    return K_ALU;
  endfunction

  // Build the record of the operation in a slot
  function automatic ck_rec_t slot_record(word_t bundle_pc, int s);
    ck_rec_t r = '0;
    logic [31:0] h1 = mix(bundle_pc, 16 + s);
    logic [31:0] h2 = mix(bundle_pc, 32 + s);
    logic [31:0] h3 = mix(bundle_pc, 48 + s);
    kind_e kind = slot_kind(bundle_pc, s);
    r.valid = 1'b1;
    r.slot = slot_t'(s);
    r.exc_tval = h3;
    unique case (kind)
      K_NOP:   ;
      K_ALU: begin
        r.op = OP_ADD;
        r.rd = reg_t'(h1[5:0]);
        r.rd_we = r.rd != '0;
        r.result = h2;
      end
      K_MAC: begin
        r.op = OP_MAC;
        r.acc = acc_t'(h1[1:0]);
        r.acc_we = 1'b1;
        r.acc_result = {h2, h3};
      end
      K_LOAD: begin
        r.op = OP_LW;
        r.rd = reg_t'(h1[5:0]);
        r.rd_we = r.rd != '0;
        r.result = h2;
        r.ld_en = 1'b1;
        r.mem_addr = DTCM_BASE | {16'd0, h3[15:2], 2'b00};
        r.mem_size = SIZE_W;
      end
      K_STORE: begin
        r.op = OP_SB;
        r.st_en = 1'b1;
        r.mem_addr = DTCM_BASE | {16'd0, h3[15:0]};
        r.mem_size = SIZE_B;
        r.st_data = h2;
        r.st_strb = size_strb(SIZE_B, h3[1:0]);
      end
      K_BRANCH: begin
        r.op = OP_BEQ;
        r.br_taken = h1[0];
        r.br_target = h2 & CODE_MASK;
      end
      K_CSR: begin
        r.op = OP_CSRRW;
        r.rd = reg_t'(h1[5:0]);
        r.rd_we = r.rd != '0;
        r.result = h2;
        r.csr_we = 1'b1;
        r.csr = h1[8] ? CSR_MSCRATCH : CSR_MTVAL;
        r.csr_wdata = h3;
      end
      K_MRET:  r.op = OP_MRET;
      K_FENCE: r.op = OP_FENCE;
      default: ;
    endcase
    return r;
  endfunction

  // Steer the group that starts at a PC into lane records
  function automatic void form_group(input word_t pc, input mode_e mode,
                                     output ck_rec_t [NUM_LANES-1:0] lanes);
    word_t bundle_pc = pc & ~word_t'(BUNDLE_BYTES - 1);
    int entry = int'((pc >> 2) & (NUM_SLOTS - 1));
    grp_t g = '0;
    bit split = 1'b0;
    bit [MAX_SLOTS-1:0] busy = '0;
    int lane_of_slot[MAX_SLOTS];
    bit shadowed[MAX_SLOTS];

    for (int s = 0; s < MAX_SLOTS; s++) begin
      lane_of_slot[s] = -1;
      shadowed[s] = 1'b0;
      if (s < int'(NUM_SLOTS) && s >= entry) busy[s] = slot_kind(bundle_pc, s) != K_NOP;
    end

    g.bundle_pc = bundle_pc;
    g.first_slot = slot_t'(entry);
    g.last_slot = slot_t'(NUM_SLOTS - 1);
    g.next_pc = bundle_pc + BUNDLE_BYTES;
    g.mode = mode;
    g.bundle_end = 1'b1;

    if (SCHEME == SCHEME_DEDICATED) begin
      for (int s = entry; s < int'(NUM_SLOTS); s++) begin
        lane_of_slot[s] = s;
        shadowed[s] = 1'b1;
      end
    end else if (mode == MODE_OFF) begin
      for (int s = entry; s < int'(NUM_SLOTS); s++) lane_of_slot[s] = s;
    end else if (mode == MODE_OPPORTUNISTIC) begin
      for (int s = entry; s < int'(NUM_SLOTS); s++) lane_of_slot[s] = s;
      for (int p = 0; p < int'(H); p++) begin
        if (!busy[p+H]) shadowed[p] = 1'b1;
      end
    end else begin
      for (int s = int'(H); s < int'(NUM_SLOTS); s++) begin
        if (busy[s] && entry < int'(H)) split = 1'b1;
      end
      if (entry >= int'(H)) begin
        for (int s = entry; s < int'(NUM_SLOTS); s++) begin
          lane_of_slot[s] = s - int'(H);
          shadowed[s] = 1'b1;
        end
      end else begin
        for (int s = entry; s < int'(H); s++) begin
          lane_of_slot[s] = s;
          shadowed[s] = 1'b1;
        end
        if (split) begin
          g.last_slot = slot_t'(H - 1);
          g.next_pc = bundle_pc + 4 * H;
          g.split = 1'b1;
          g.bundle_end = 1'b0;
        end
      end
    end

    // Require every pair that runs a shadowed slot
    for (int s = 0; s < int'(NUM_SLOTS); s++) begin
      if (lane_of_slot[s] >= 0 && busy[s] && shadowed[s]) g.req_pairs[lane_of_slot[s]] = 1'b1;
    end

    for (int l = 0; l < int'(NUM_LANES); l++) begin
      lanes[l] = '0;
      lanes[l].valid = 1'b1;
      lanes[l].role = ROLE_IDLE;
      lanes[l].grp = g;
    end
    for (int s = 0; s < int'(NUM_SLOTS); s++) begin
      if (lane_of_slot[s] >= 0 && busy[s]) begin
        int l = lane_of_slot[s];
        lanes[l] = slot_record(bundle_pc, s);
        lanes[l].grp = g;
        lanes[l].role = ROLE_MAIN;
        if (shadowed[s]) begin
          lanes[l].checked = 1'b1;
          lanes[l+H] = lanes[l];
          lanes[l+H].role = ROLE_SHADOW;
        end
      end
    end
  endfunction

  // Compare two records field by field
  function automatic field_mask_t ref_diff(ck_rec_t a, ck_rec_t b);
    field_mask_t m = '0;
    m[FLD_VALID] = !(a.valid && b.valid && a.role == ROLE_MAIN && b.role == ROLE_SHADOW
        && a.checked && b.checked && a.op == b.op);
    m[FLD_SLOT] = a.slot != b.slot;
    m[FLD_GROUP] = a.grp != b.grp;
    m[FLD_RESULT] = a.result != b.result;
    m[FLD_DEST] = {a.rd, a.rd_we} != {b.rd, b.rd_we};
    m[FLD_ACC] = {a.acc_result, a.acc, a.acc_we} != {b.acc_result, b.acc, b.acc_we};
    m[FLD_MEM_EN] = {a.ld_en, a.st_en} != {b.ld_en, b.st_en};
    m[FLD_MEM_ADDR] = {a.mem_addr, a.mem_size} != {b.mem_addr, b.mem_size};
    m[FLD_ST_DATA] = {a.st_data, a.st_strb} != {b.st_data, b.st_strb};
    m[FLD_BRANCH] = {a.br_taken, a.br_target} != {b.br_taken, b.br_target};
    m[FLD_CSR] = {a.csr_we, a.csr, a.csr_wdata} != {b.csr_we, b.csr, b.csr_wdata};
    m[FLD_EXC] = {a.exc_valid, a.exc_cause, a.exc_tval} != {b.exc_valid, b.exc_cause, b.exc_tval};
    return m;
  endfunction

  // Decide whether a pair is compared
  function automatic bit pair_checked(ck_rec_t a, ck_rec_t b);
    return (a.valid && b.valid && a.role == ROLE_MAIN && b.role == ROLE_SHADOW)
        || (a.valid && a.checked) || (b.valid && b.checked);
  endfunction

  // Flip one bit of one compared field
  function automatic void flip_ck(inout ck_rec_t r, input int field, input int unsigned bit_pick);
    unique case (field)
      0: r.slot[bit_pick%3] ^= 1'b1;
      1: r.grp.next_pc[bit_pick%32] ^= 1'b1;
      2: r.result[bit_pick%32] ^= 1'b1;
      3: r.rd[bit_pick%6] ^= 1'b1;
      4: r.rd_we ^= 1'b1;
      5: r.acc_result[bit_pick%64] ^= 1'b1;
      6: r.acc_we ^= 1'b1;
      7: r.st_en ^= 1'b1;
      8: r.mem_addr[bit_pick%32] ^= 1'b1;
      9: r.st_data[bit_pick%32] ^= 1'b1;
      10: r.br_target[bit_pick%32] ^= 1'b1;
      11: r.br_taken ^= 1'b1;
      12: r.csr_wdata[bit_pick%32] ^= 1'b1;
      13: r.exc_valid ^= 1'b1;
      14: r.op = (r.op == OP_ADD) ? OP_SUB : OP_ADD;
      15: r.grp.first_slot[bit_pick%3] ^= 1'b1;
      16: r.checked ^= 1'b1;
      17: r.ld_en ^= 1'b1;
      18: r.mem_size = (r.mem_size == SIZE_W) ? SIZE_H : SIZE_W;
      19: r.st_strb[bit_pick%4] ^= 1'b1;
      20: r.csr[bit_pick%12] ^= 1'b1;
      21: r.exc_tval[bit_pick%32] ^= 1'b1;
      22: r.grp.bundle_pc[bit_pick%32] ^= 1'b1;
      default: r.acc[bit_pick%2] ^= 1'b1;
    endcase
  endfunction

  localparam int NUM_CK_FIELDS = 24;

  // Flip one bit of one WB control field
  function automatic void flip_wb(inout wb_rec_t r, input int field, input int unsigned bit_pick);
    unique case (field)
      0: r.rd[bit_pick%6] ^= 1'b1;
      1: r.rd_we ^= 1'b1;
      2: r.acc[bit_pick%2] ^= 1'b1;
      3: r.acc_we ^= 1'b1;
      4: r.br_taken ^= 1'b1;
      5: r.br_target[bit_pick%32] ^= 1'b1;
      6: r.csr_we ^= 1'b1;
      7: r.st_en ^= 1'b1;
      8: r.ld_en ^= 1'b1;
      9: r.exc_valid ^= 1'b1;
      10: r.slot[bit_pick%3] ^= 1'b1;
      11: r.csr_wdata[bit_pick%32] ^= 1'b1;
      12: r.exc_cause = (r.exc_cause == EXC_ILLEGAL) ? EXC_BREAKPOINT : EXC_ILLEGAL;
      13: r.mem_addr[bit_pick%32] ^= 1'b1;
      14: r.mem_size = (r.mem_size == SIZE_W) ? SIZE_H : SIZE_W;
      default: r.op = (r.op == OP_MRET) ? OP_ADD : OP_MRET;
    endcase
  endfunction

  localparam int NUM_WB_FIELDS = 16;

  // Reference state

  ck_rec_t [NUM_LANES-1:0] ck_now, held_group;
  bit held;
  wb_rec_t [NUM_LANES-1:0] ref_wb;
  ck_rec_t [NUM_LANES-1:0] ref_wb_ck;
  logic [NUM_PAIRS-1:0] ref_compared, ck_compared;
  field_mask_t [NUM_PAIRS-1:0] ref_mask, ck_mask;
  logic ref_ck_fail, ck_ck_fail;
  word_t ref_pc, ref_mepc;
  bit ref_started;
  bit ref_slow, ref_window;
  logic [NUM_PAIRS-1:0][RETRY_W-1:0] ref_retry;
  logic [RETRY_W-1:0] ref_replay;
  cw32_t ref_record_pc;
  withhold_e ref_record_cause;
  logic [NUM_PAIRS-1:0] ref_faulty;
  bit ref_fatal;

  // Gate inputs as the reference sees them
  wb_rec_t [NUM_LANES-1:0] gv_wb;
  logic [NUM_PAIRS-1:0] gv_compared, gv_mismatch;
  logic gv_ck_fail;

  // Expected outputs of this cycle
  bit exp_withhold, exp_commit, exp_trap, exp_mret, exp_serialize, exp_fatal;
  withhold_e exp_cause;
  logic [XLEN-1:0] exp_trap_cause;
  word_t exp_epc, exp_tval, exp_next_pc;
  gpr_wr_t [NUM_WR-1:0] exp_gpr;
  acc_wr_t [NUM_MAC-1:0] exp_acc;
  logic [NUM_MEM-1:0] exp_st;
  bit exp_csr_we;
  logic [CSR_W-1:0] exp_csr_addr;
  word_t exp_csr_data;
  int unsigned exp_instret;
  bit exp_branch;
  word_t exp_branch_target;
  commit_t exp_commit_rec;
  bit exp_kill, exp_redirect;

  // Coverage counters
  int unsigned cov_commit, cov_trap, cov_mret, cov_bubble, cov_hold, cov_fatal;
  int unsigned cov_cause[5];
  int unsigned cov_field[NUM_FIELDS];
  int unsigned cov_trap_slot[MAX_SLOTS];
  int unsigned cov_partial, cov_split, cov_unchecked_flip, cov_wb_data_flip, cov_retry;
  int unsigned cov_marked, cov_replay_limit, cov_halt, cov_idle_flip;
  int unsigned cov_lost_withheld, cov_lost_trap;

  function automatic int lane_pair(int l);
    return (l < int'(H)) ? l : l - int'(H);
  endfunction

  function automatic int unsigned mac_lane(int unsigned k);
    return (k < 2) ? k : NUM_PAIRS + k - 2;
  endfunction

  // A lane that read an uncorrectable DTCM word
  function automatic bit lost_read(wb_rec_t r);
    return r.ecc_err && r.exc_valid && r.exc_cause == EXC_LOAD_UNCORR;
  endfunction

  // Evaluate the gate on the WB group as the gate sees it
  task automatic evaluate_gate();
    wb_rec_t [NUM_LANES-1:0] g = gv_wb;
    bit any_valid = 1'b0, all_valid = 1'b1, control_bad = 1'b0, ecc_err = 1'b0, ecc_any = 1'b0;
    bit pc_ok;
    word_t group_pc;
    int main_lane[MAX_SLOTS];
    bit fatal_slot[MAX_SLOTS];

    exp_withhold = 1'b0;
    exp_commit = 1'b0;
    exp_trap = 1'b0;
    exp_mret = 1'b0;
    exp_serialize = 1'b0;
    exp_fatal = 1'b0;
    exp_cause = WH_NONE;
    exp_trap_cause = '0;
    exp_epc = '0;
    exp_tval = '0;
    exp_next_pc = ref_pc;
    exp_gpr = '0;
    exp_acc = '0;
    exp_st = '0;
    exp_csr_we = 1'b0;
    exp_csr_addr = '0;
    exp_csr_data = '0;
    exp_instret = 0;
    exp_branch = 1'b0;
    exp_branch_target = '0;
    exp_commit_rec = '0;
    for (int w = 0; w < int'(NUM_WR); w++) begin
      exp_gpr[w].addr = g[w].rd;
      exp_gpr[w].data = g[w].result_cw;
    end
    for (int k = 0; k < int'(NUM_MAC); k++) begin
      exp_acc[k].addr = g[mac_lane(k)].acc;
      exp_acc[k].data = g[mac_lane(k)].acc_cw;
    end

    for (int l = 0; l < int'(NUM_LANES); l++) begin
      any_valid |= g[l].valid;
      all_valid &= g[l].valid;
      if (g[l].valid && g[l].role != ROLE_IDLE) begin
        // Only the first pass of a group withholds for an uncorrectable DTCM read
        if (!(ref_replay != 0 && lost_read(g[l]))) ecc_err |= g[l].ecc_err;
        ecc_any |= g[l].ecc_err | g[l].ecc_fatal;
      end
    end
    if (!any_valid) return;

    // Control copies
    if (!all_valid) control_bad = 1'b1;
    for (int l = 1; l < int'(NUM_LANES); l++) begin
      if (g[l].grp != g[0].grp) control_bad = 1'b1;
    end
    for (int p = 0; p < int'(H); p++) begin
      wb_rec_t a = g[p];
      wb_rec_t b = g[p+H];
      bit claimed = (a.valid && b.valid && a.role == ROLE_MAIN && b.role == ROLE_SHADOW)
          || (a.valid && a.checked) || (b.valid && b.checked);
      if (claimed != gv_compared[p]) control_bad = 1'b1;
      if (gv_compared[p]) begin
        if (!(a.valid && b.valid && a.role == ROLE_MAIN && b.role == ROLE_SHADOW && a.checked
              && b.checked))
          control_bad = 1'b1;
        if ({a.slot, a.op, a.rd, a.rd_we, a.acc, a.acc_we, a.ld_en, a.st_en, a.mem_addr,
             a.mem_size, a.br_taken, a.br_target, a.csr_we, a.csr, a.csr_wdata, a.exc_valid,
             a.exc_cause, a.exc_tval, a.ecc_fatal}
            != {b.slot, b.op, b.rd, b.rd_we, b.acc, b.acc_we, b.ld_en, b.st_en, b.mem_addr,
                b.mem_size, b.br_taken, b.br_target, b.csr_we, b.csr, b.csr_wdata, b.exc_valid,
                b.exc_cause, b.exc_tval, b.ecc_fatal})
          control_bad = 1'b1;
      end
    end

    // Busy lanes outside the required pairs of a mandatory group, and main lanes off their slots
    for (int l = 0; l < int'(NUM_LANES); l++) begin
      bit busy = g[l].valid && g[l].role != ROLE_IDLE;
      bit owner = g[l].valid && g[l].role == ROLE_MAIN;
      if (busy && (SCHEME == SCHEME_DEDICATED || g[0].grp.mode == MODE_MANDATORY)
          && !g[0].grp.req_pairs[lane_pair(l)])
        control_bad = 1'b1;
      if (owner && (g[l].slot < g[0].grp.first_slot || g[l].slot > g[0].grp.last_slot))
        control_bad = 1'b1;
      if (owner && g[l].op == OP_NONE && !g[l].exc_valid) control_bad = 1'b1;
      for (int o = l + 1; o < int'(NUM_LANES); o++) begin
        if (owner && g[o].valid && g[o].role == ROLE_MAIN && g[o].slot == g[l].slot)
          control_bad = 1'b1;
      end
    end
    if (gv_ck_fail != ((|gv_mismatch) || ecc_any)) control_bad = 1'b1;
    if (((g[0].grp.req_pairs | g[H].grp.req_pairs) & ~MAX_PAIRS'(gv_compared)) != '0) begin
      control_bad = 1'b1;
    end

    group_pc = g[0].grp.bundle_pc + 4 * g[0].grp.first_slot;
    pc_ok = (g[0].grp.bundle_pc % BUNDLE_BYTES) == 0 && group_pc == ref_pc && ref_started;

    if (|gv_mismatch) exp_cause = WH_MISMATCH;
    else if (ecc_err) exp_cause = WH_ECC;
    else if (control_bad) exp_cause = WH_CONTROL;
    else if (!pc_ok) exp_cause = WH_RESUME_PC;
    exp_withhold = exp_cause != WH_NONE;
    if (exp_withhold) return;

    // Walk the slots in order up to the first exception
    exp_commit = 1'b1;
    exp_commit_rec.valid = 1'b1;
    exp_commit_rec.bundle_pc = g[0].grp.bundle_pc;
    for (int s = 0; s < MAX_SLOTS; s++) begin
      main_lane[s]  = -1;
      fatal_slot[s] = 1'b0;
    end
    for (int l = 0; l < int'(NUM_LANES); l++) begin
      if (g[l].valid && g[l].role == ROLE_MAIN && l < int'(NUM_WR)) main_lane[g[l].slot] = l;
      if (g[l].valid && g[l].role != ROLE_IDLE && g[l].ecc_fatal) fatal_slot[g[l].slot] = 1'b1;
    end
    for (int s = 0; s < MAX_SLOTS; s++) begin
      int l = main_lane[s];
      if (fatal_slot[s] || (l >= 0 && g[l].exc_valid)) begin
        exp_trap = 1'b1;
        exp_fatal = fatal_slot[s];
        exp_trap_cause = fatal_slot[s] ? XLEN'(EXC_MACHINE_CHECK)
            : lost_read(g[l]) ? XLEN'(EXC_LOAD_ACCESS) : XLEN'(g[l].exc_cause);
        if (!fatal_slot[s] && lost_read(g[l])) cov_lost_trap++;
        exp_tval = fatal_slot[s] ? '0 : g[l].exc_tval;
        exp_epc = g[0].grp.bundle_pc + 4 * s;
        cov_trap_slot[s]++;
        break;
      end
      if (l >= 0) begin
        exp_instret++;
        exp_commit_rec.slot[s].valid = 1'b1;
        // A higher slot's write to the same register stands, whatever lane it runs on
        if (l < int'(NUM_WR) && g[l].rd_we) begin
          for (int w = 0; w < int'(NUM_WR); w++) begin
            if (exp_gpr[w].en && exp_gpr[w].addr == g[l].rd) exp_gpr[w].en = 1'b0;
          end
          exp_gpr[l].en = 1'b1;
        end
        // Only a lane with an accumulator port writes, so only such a lane overwrites
        for (int k = 0; k < int'(NUM_MAC); k++) begin
          if (int'(mac_lane(k)) == l && g[l].acc_we) begin
            for (int j = 0; j < int'(NUM_MAC); j++) begin
              if (exp_acc[j].en && exp_acc[j].addr == g[l].acc) exp_acc[j].en = 1'b0;
            end
            exp_acc[k].en = 1'b1;
          end
        end
        if (l < int'(NUM_MEM) && g[l].st_en) exp_st[l] = 1'b1;
        if (g[l].csr_we) begin
          exp_csr_we   = 1'b1;
          exp_csr_addr = g[l].csr;
          exp_csr_data = g[l].csr_wdata;
        end
        if (g[l].op == OP_MRET) exp_mret = 1'b1;
        if (g[l].op inside {OP_CSRRW, OP_CSRRS, OP_CSRRC, OP_MRET, OP_WFI, OP_FENCE, OP_FENCE_I})
          exp_serialize = 1'b1;
        if (g[l].br_taken) begin
          exp_branch = 1'b1;
          exp_branch_target = g[l].br_target;
        end
        exp_commit_rec.slot[s].rd_we  = g[l].rd_we;
        exp_commit_rec.slot[s].acc_we = g[l].acc_we;
        exp_commit_rec.slot[s].ld_en  = g[l].ld_en;
        exp_commit_rec.slot[s].st_en  = g[l].st_en;
        if (g[l].rd_we) begin
          exp_commit_rec.slot[s].rd = g[l].rd;
          // Show the data that the write port corrects to, which is the unflipped result
          exp_commit_rec.slot[s].rd_data = ref_wb[l].result_cw[31:0];
        end
        if (g[l].acc_we) begin
          exp_commit_rec.slot[s].acc = g[l].acc;
          exp_commit_rec.slot[s].acc_data = ref_wb[l].acc_cw[63:0];
        end
        if (g[l].ld_en || g[l].st_en) exp_commit_rec.slot[s].mem_addr = g[l].mem_addr;
        if (l < int'(NUM_MEM) && g[l].st_en) begin
          exp_commit_rec.slot[s].st_data = ref_wb_ck[l].st_data;
          exp_commit_rec.slot[s].st_strb = ref_wb_ck[l].st_strb;
        end
      end
    end

    // A committing group arms exactly the ports it enables
    for (int w = 0; w < int'(NUM_WR); w++) exp_gpr[w].armed = exp_gpr[w].en;
    for (int k = 0; k < int'(NUM_MAC); k++) exp_acc[k].armed = exp_acc[k].en;

    if (exp_trap) exp_next_pc = MTVEC;
    else if (exp_mret) exp_next_pc = ref_mepc;
    else if (exp_branch) exp_next_pc = exp_branch_target;
    else exp_next_pc = g[0].grp.next_pc;
    exp_commit_rec.trap = exp_trap;
    exp_commit_rec.cause = exp_trap_cause;
    exp_commit_rec.epc = exp_epc;
    exp_commit_rec.tval = exp_tval;
    exp_commit_rec.next_pc = exp_next_pc;
  endtask

  // Report one difference
  task automatic fail(input string what);
    errors++;
    if (errors <= 20) begin
      $display("[%s] ERROR at %0t: %s", NAME, $time, what);
    end
  endtask

  // Compare every output with the reference
  task automatic compare_outputs();
    bit any_valid = 1'b0;
    for (int l = 0; l < int'(NUM_LANES); l++) begin
      any_valid |= ref_wb[l].valid;
      if (wb[l].valid != ref_wb[l].valid) fail($sformatf("WB lane %0d valid", l));
    end
    if (any_valid) begin
      if (wb != ref_wb) fail("WB records differ from the encoded CK records");
      if (compared != ref_compared) fail("compared pairs");
      if (mask != ref_mask) fail($sformatf("mask %h expected %h", mask, ref_mask));
      if (ck_fail != ref_ck_fail) fail("ck_fail");
      for (int p = 0; p < int'(H); p++) begin
        if (mismatch[p] != (|ref_mask[p])) fail("mismatch bit");
      end
    end else if (compared != '0 || mask != '0 || ck_fail) begin
      fail("verdict on a bubble");
    end

    if (arch_pc != ref_pc) fail($sformatf("resume PC %h expected %h", arch_pc, ref_pc));
    if (withhold != exp_withhold)
      fail($sformatf("withhold %0d expected %0d", withhold, exp_withhold));
    if (exp_withhold && withhold_cause != exp_cause)
      fail($sformatf("withhold cause %s expected %s", withhold_cause.name(), exp_cause.name()));
    if (withhold_fast != (exp_withhold && gv_ck_fail)) fail("withhold fast flag");
    if (commit_valid != exp_commit) fail("commit valid");
    for (int w = 0; w < int'(NUM_WR); w++) begin
      if (gpr_wr[w].en != exp_gpr[w].en) fail($sformatf("GPR port %0d enable", w));
      if (gpr_wr[w].en && !gpr_wr[w].armed) fail($sformatf("GPR port %0d enabled unarmed", w));
      if (exp_commit && gpr_wr[w].armed != exp_gpr[w].armed)
        fail($sformatf("GPR port %0d armed", w));
      if (exp_gpr[w].en && gpr_wr[w] != exp_gpr[w]) fail($sformatf("GPR port %0d write", w));
      if (exp_gpr[w].en && gpr_wr[w].data != enc39(gpr_wr[w].data[31:0]) && wb_flip == '0)
        fail("GPR codeword");
    end
    for (int k = 0; k < int'(NUM_MAC); k++) begin
      if (acc_wr[k].en != exp_acc[k].en) fail($sformatf("accumulator port %0d enable", k));
      if (acc_wr[k].en && !acc_wr[k].armed)
        fail($sformatf("accumulator port %0d enabled unarmed", k));
      if (exp_commit && acc_wr[k].armed != exp_acc[k].armed)
        fail($sformatf("accumulator port %0d armed", k));
      if (exp_acc[k].en && acc_wr[k] != exp_acc[k]) fail($sformatf("accumulator port %0d", k));
      if (exp_acc[k].en && acc_wr[k].data != enc72(acc_wr[k].data[63:0]) && wb_flip == '0)
        fail("accumulator codeword");
    end
    if (commit_st != exp_st) fail("store commit");
    if (csr_we != exp_csr_we || (exp_csr_we && (csr_waddr != exp_csr_addr
                                                || csr_wdata != exp_csr_data)))
      fail("CSR write");
    if (trap != exp_trap) fail("trap");
    if (exp_trap && (trap_cause != exp_trap_cause || trap_epc != exp_epc || trap_tval != exp_tval))
      fail($sformatf(
           "trap cause %0d epc %h tval %h expected %0d %h %h",
           trap_cause,
           trap_epc,
           trap_tval,
           exp_trap_cause,
           exp_epc,
           exp_tval
           ));
    if (fatal != (exp_trap && exp_fatal)) fail("fatal flag");
    if (mret != exp_mret) fail("mret");
    if (serialize != exp_serialize) fail("serialize");
    if (int'(instret_inc) != exp_instret)
      fail($sformatf("instret %0d expected %0d", instret_inc, exp_instret));
    if (btb_valid != (exp_commit && ref_wb[0].grp.bundle_end && !exp_trap)) fail("BTB valid");
    if (btb_valid && (btb_pc != gv_wb[0].grp.bundle_pc || btb_taken != exp_branch
                      || btb_target != exp_branch_target))
      fail("BTB update");
    if (commit != exp_commit_rec) fail("commit record");

    // Rollback
    exp_redirect = gv_ck_fail || ref_slow;
    exp_kill = gv_ck_fail || exp_withhold || exp_trap || exp_mret || exp_serialize || ref_slow;
    if (redirect_valid != exp_redirect) fail("redirect valid");
    if (redirect_valid && redirect_pc != ref_pc) fail("redirect PC");
    if (kill_all != exp_kill) fail("kill");
    if (sb_flush != (exp_withhold || ref_slow)) fail("store-buffer flush");
    for (int l = 0; l < int'(NUM_LANES); l++) begin
      if (div_flush[l] != (any_valid && ref_mask[lane_pair(l)][FLD_RESULT])) fail("divider flush");
    end
    if (replay_window != (ref_window || exp_withhold)) fail("replay window");
    if (record_pc != ref_record_pc || record_cause != ref_record_cause) fail("rollback record");
    if (pair_retry != ref_retry || replay_count != ref_replay) fail("retry counters");
    if (faulty != ref_faulty) fail("faulty-pair vector");
    if (rb_fatal != ref_fatal) fail("sticky fatal flag");
    if (rb_halt != ref_no_pair_left(ref_faulty)) fail("halt");
    if (pair_marked != ((ref_limit_pairs() & ~ref_faulty) != '0)) fail("pair marked pulse");
    if (rb_halt) cov_halt++;
    if (checker_copy_err || gate_copy_err || rb_copy_err) fail("copy repair without an upset");

    // No write of a failing group may leave the gate
    if (exp_withhold) begin
      bit any_write = (|commit_st) || csr_we || trap || mret;
      for (int w = 0; w < int'(NUM_WR); w++) any_write |= gpr_wr[w].en;
      for (int k = 0; k < int'(NUM_MAC); k++) any_write |= acc_wr[k].en;
      if (any_write) fail("write from a withheld group");
    end
  endtask

  // Pairs that reach the failure limit in this cycle, and the replay limit
  function automatic logic [NUM_PAIRS-1:0] ref_limit_pairs();
    logic [NUM_PAIRS-1:0] hit;
    hit = '0;
    for (int p = 0; p < int'(H); p++) begin
      int next;
      next   = (ref_retry[p] == 15) ? 15 : int'(ref_retry[p]) + 1;
      hit[p] = exp_withhold && gv_mismatch[p] && pair_limit != 0 && next >= int'(pair_limit);
    end
    return hit;
  endfunction

  function automatic bit ref_replay_hit();
    int next;
    next = (ref_replay == 15) ? 15 : int'(ref_replay) + 1;
    return exp_withhold && replay_limit != 0 && next >= int'(replay_limit);
  endfunction

  // Multiply and memory slots run only on pairs 0 and 1, and the dedicated scheme has no spare
  function automatic bit ref_no_pair_left(logic [NUM_PAIRS-1:0] marked);
    if (SCHEME == SCHEME_DEDICATED) return marked != '0;
    if (H == 1) return marked[0];
    return marked[0] && marked[1];
  endfunction

  // Advance the rollback reference
  task automatic step_rollback();
    logic [NUM_PAIRS-1:0] marks;
    marks = ref_limit_pairs();
    if ((marks & ~ref_faulty) != '0) cov_marked++;
    if (ref_replay_hit()) cov_replay_limit++;
    ref_fatal = ref_fatal || ref_no_pair_left(ref_faulty | marks) || ref_replay_hit() ||
        (exp_trap && exp_fatal);
    ref_faulty = ref_faulty | marks;
    if (exp_withhold) begin
      ref_record_pc = enc39(ref_pc);
      ref_record_cause = exp_cause;
      ref_replay = (&ref_replay) ? ref_replay : ref_replay + 1;
      if (ref_replay >= 2) cov_retry++;
      for (int p = 0; p < int'(H); p++) begin
        if (!gv_mismatch[p]) ref_retry[p] = '0;
        else ref_retry[p] = (&ref_retry[p]) ? ref_retry[p] : ref_retry[p] + 1;
      end
    end else if (exp_commit) begin
      ref_replay = '0;
      ref_retry  = '0;
    end
    if (exp_withhold) ref_window = 1'b1;
    else if (ex1_leave && !exp_kill) ref_window = 1'b0;
    ref_slow = (exp_withhold && !gv_ck_fail) || exp_trap || exp_mret || exp_serialize;
  endtask

  // Hold a clean group at the boot PC in WB before fetch is enabled
  task automatic check_enable_gate();
    bit seen_withhold = 1'b0;
    $display("[%s] group before fetch enable", NAME);
    form_group(BOOT_PC, MODE_MANDATORY, ck_now);
    ck = ck_now;
    hold_ck = 1'b0;
    @(posedge clk);
    #1 ck = '0;
    repeat (3) begin
      @(negedge clk);
      if (commit_valid) fail("commit before fetch was enabled");
      if (withhold && withhold_cause == WH_RESUME_PC) seen_withhold = 1'b1;
      @(posedge clk);
      #1;
    end
    if (!seen_withhold) fail("group before fetch enable not withheld for the resume PC");

    // Reset again so that the reference starts clean
    rst_n = 1'b0;
    @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  // Reset the reference with the design
  task automatic reset_reference();
    ref_pc = '0;
    ref_started = 1'b0;
    ref_mepc = 32'h0000_0104;
    ref_slow = 1'b0;
    ref_window = 1'b0;
    ref_retry = '0;
    ref_replay = '0;
    ref_record_pc = '0;
    ref_record_cause = WH_NONE;
    ref_faulty = '0;
    ref_fatal = 1'b0;
    ref_wb = '0;
    ref_wb_ck = '0;
    ref_compared = '0;
    ref_mask = '0;
    ref_ck_fail = 1'b0;
    held = 1'b0;
  endtask

  // Make a lane's record an uncorrectable DTCM read
  function automatic ck_rec_t lost_record(ck_rec_t r, word_t addr);
    r.ld_en = 1'b1;
    r.mem_addr = addr;
    r.ecc_err = 1'b1;
    r.exc_valid = 1'b1;
    r.exc_cause = EXC_LOAD_UNCORR;
    r.exc_tval = addr;
    return r;
  endfunction

  // Build the next CK group, with at most one upset
  task automatic make_ck_group(input word_t pc);
    mode_e mode;
    int pick;
    if (SCHEME == SCHEME_DEDICATED) mode = MODE_MANDATORY;
    else mode = mode_e'(rand_below(3));
    if (chance(4)) begin
      pc = (pc + 4 * (1 + rand_below(NUM_SLOTS))) & CODE_MASK;
    end
    form_group(pc, mode, ck_now);
    if (ck_now[0].grp.split) cov_split++;

    // Raise an exception in a random busy slot
    if (chance(8)) begin
      int l = int'(rand_below(NUM_WR));
      if (ck_now[l].role == ROLE_MAIN) begin
        exc_e cause_list[5] = '{
            EXC_ILLEGAL,
            EXC_LOAD_ACCESS,
            EXC_STORE_MISALIGNED,
            EXC_ECALL_M,
            EXC_BREAKPOINT
        };
        ck_now[l].exc_valid = 1'b1;
        ck_now[l].exc_cause = cause_list[rand_below(5)];
        ck_now[l].exc_tval  = rand32();
        if (ck_now[l].checked && l < int'(H)) begin
          ck_now[l+H].exc_valid = 1'b1;
          ck_now[l+H].exc_cause = ck_now[l].exc_cause;
          ck_now[l+H].exc_tval  = ck_now[l].exc_tval;
        end
      end
    end

    // Inject one upset in CK
    pick = int'(rand_below(100));
    if (pick < 14) begin
      int l = int'(rand_below(NUM_LANES));
      int field = int'(rand_below(NUM_CK_FIELDS));
      bit checked_pair = pair_checked(ck_now[lane_pair(l)], ck_now[lane_pair(l)+int'(H)]);
      // Moving an unchecked operation to another slot is outside the fault model
      if (field == 0 && !checked_pair) field = 2;
      flip_ck(ck_now[l], field, rand32());
      if (!checked_pair) cov_unchecked_flip++;
    end else if (pick < 18) begin
      int l = int'(rand_below(NUM_LANES));
      ck_now[l].ecc_err = 1'b1;
    end else if (pick < 21) begin
      // A double error in the file reaches both lanes of a pair, a flip of the flag only one
      int l = int'(rand_below(NUM_LANES));
      ck_now[l].ecc_fatal = 1'b1;
      if (chance(75)) ck_now[(l < int'(H)) ? l + int'(H) : l - int'(H)].ecc_fatal = 1'b1;
    end else if (pick < 25) begin
      // An uncorrectable DTCM read, which both lanes of a checked pair see alike
      int l = int'(rand_below(NUM_WR));
      if (ck_now[l].role == ROLE_MAIN) begin
        word_t addr = rand32();
        ck_now[l] = lost_record(ck_now[l], addr);
        if (ck_now[l].checked && l < int'(H)) ck_now[l+H] = lost_record(ck_now[l+H], addr);
      end
    end
  endtask

  // Reference verdict of the CK group
  task automatic check_ck_group();
    bit lane_flag = 1'b0;
    ck_compared = '0;
    ck_mask = '0;
    for (int p = 0; p < int'(H); p++) begin
      if (pair_checked(ck_now[p], ck_now[p+H])) begin
        ck_compared[p] = 1'b1;
        ck_mask[p] = ref_diff(ck_now[p], ck_now[p+H]);
      end
    end
    for (int l = 0; l < int'(NUM_LANES); l++) begin
      if (ck_now[l].valid && ck_now[l].role != ROLE_IDLE
          && (ck_now[l].ecc_err || ck_now[l].ecc_fatal))
        lane_flag = 1'b1;
    end
    ck_ck_fail = lane_flag || (|ck_mask);
  endtask

  // Encode a CK group into the WB form
  function automatic wb_rec_t [NUM_LANES-1:0] to_wb(ck_rec_t [NUM_LANES-1:0] c);
    wb_rec_t [NUM_LANES-1:0] w;
    for (int l = 0; l < int'(NUM_LANES); l++) begin
      w[l] = '{
          valid: c[l].valid,
          role: c[l].role,
          slot: c[l].slot,
          checked: c[l].checked,
          grp: c[l].grp,
          op: c[l].op,
          result_cw: enc39(c[l].result),
          rd: c[l].rd,
          rd_we: c[l].rd_we,
          acc_cw: enc72(c[l].acc_result),
          acc: c[l].acc,
          acc_we: c[l].acc_we,
          ld_en: c[l].ld_en,
          st_en: c[l].st_en,
          mem_addr: c[l].mem_addr,
          mem_size: c[l].mem_size,
          br_taken: c[l].br_taken,
          br_target: c[l].br_target,
          csr_we: c[l].csr_we,
          csr: c[l].csr,
          csr_wdata: c[l].csr_wdata,
          exc_valid: c[l].exc_valid,
          exc_cause: c[l].exc_cause,
          exc_tval: c[l].exc_tval,
          ecc_err: c[l].ecc_err,
          ecc_fatal: c[l].ecc_fatal
      };
    end
    return w;
  endfunction

  // Choose flop upsets between the checker and the gate
  task automatic choose_wb_flips();
    bit any_valid = 1'b0;
    wb_flip = '0;
    mismatch_flip = '0;
    compared_flip = '0;
    ck_fail_flip = 1'b0;
    for (int l = 0; l < int'(NUM_LANES); l++) any_valid |= ref_wb[l].valid;
    if (any_valid && chance(7)) begin
      pick_wb_flip();
    end
    gv_wb = ref_wb ^ wb_flip;
    gv_compared = ref_compared ^ compared_flip;
    for (int p = 0; p < int'(H); p++) gv_mismatch[p] = |ref_mask[p];
    gv_mismatch ^= mismatch_flip;
    gv_ck_fail = ref_ck_fail ^ ck_fail_flip;
  endtask

  // Flip one control, data or verdict flop
  task automatic pick_wb_flip();
    unique case (rand_below(
        9
    ))
      0, 1, 2: begin
        int p = int'(rand_below(H));
        int l = chance(50) ? p : p + int'(H);
        wb_rec_t r = ref_wb[l];
        if (ref_compared[p]) begin
          flip_wb(r, int'(rand_below(NUM_WB_FIELDS)), rand32());
          wb_flip[l] = r ^ ref_wb[l];
        end
      end
      3: begin
        int l = int'(rand_below(NUM_LANES));
        int unsigned bit_pick = rand_below(32);
        wb_rec_t r = ref_wb[l];
        r.grp.next_pc[bit_pick] ^= 1'b1;
        wb_flip[l] = r ^ ref_wb[l];
      end
      4: begin
        int l = int'(rand_below(NUM_LANES));
        wb_flip[l].result_cw[rand_below(39)] = 1'b1;
        wb_flip[l].acc_cw[rand_below(72)] = 1'b1;
        cov_wb_data_flip++;
      end
      5: mismatch_flip[rand_below(H)] = 1'b1;
      6: compared_flip[rand_below(H)] = 1'b1;
      7: begin
        // Turn an idle lane busy, which no pair compares
        int l = int'(rand_below(NUM_LANES));
        wb_rec_t r = ref_wb[l];
        if (r.valid && r.role == ROLE_IDLE) begin
          r.role = ROLE_MAIN;
          wb_flip[l] = r ^ ref_wb[l];
          cov_idle_flip++;
        end
      end
      default: ck_fail_flip = 1'b1;
    endcase
  endtask

  // Flip one copy of each triplicated or encoded flop and expect one cycle of repair
  task automatic copy_repair_one(input string what, input int unsigned target);
    logic value;
    ck = '0;
    hold_ck = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    if (checker_copy_err || gate_copy_err || rb_copy_err) fail({what, ": repair flag before the upset"});
    unique case (target)
      0: begin
        value = u_rollback.state_q[1][0];
        force u_rollback.state_q[1][0] = !value;
      end
      1: begin
        value = u_checker.u_st_strb.copy_q[2][0];
        force u_checker.u_st_strb.copy_q[2][0] = !value;
      end
      2: begin
        value = u_checker.st_cw_q[0][3];
        force u_checker.st_cw_q[0][3] = !value;
      end
      3: begin
        value = u_gate.pc_q[1][5];
        force u_gate.pc_q[1][5] = !value;
      end
      default: begin
        value = u_gate.deferred_q[2];
        force u_gate.deferred_q[2] = !value;
      end
    endcase
    #1;
    unique case (target)
      0: release u_rollback.state_q[1][0];
      1: release u_checker.u_st_strb.copy_q[2][0];
      2: release u_checker.st_cw_q[0][3];
      3: release u_gate.pc_q[1][5];
      default: release u_gate.deferred_q[2];
    endcase
    #1;
    if (!(target == 0 ? rb_copy_err : (target >= 3 ? gate_copy_err : checker_copy_err))) begin
      fail({what, ": upset not reported"});
    end
    @(posedge clk);
    #1;
    if (checker_copy_err || gate_copy_err || rb_copy_err) fail({what, ": copy not rewritten"});
    $display("[%s] %s repaired and reported", NAME, what);
  endtask

  task automatic copy_repair_test();
    copy_repair_one("rollback state copy", 0);
    copy_repair_one("store strobe copy", 1);
    copy_repair_one("store data codeword", 2);
    copy_repair_one("resume PC copy", 3);
    copy_repair_one("interrupt let-through copy", 4);
  endtask

  // Interrupt entry beside divides

  // Build a group of one bundle with operations in its first two slots. OP_NONE leaves a slot
  // empty. Every busy slot sits on its own lane, checked in the dedicated scheme.
  function automatic void entry_group(input word_t bundle_pc, input int first, input int last,
                                      input op_e first_op, input bit first_exc,
                                      input op_e second_op,
                                      output ck_rec_t [NUM_LANES-1:0] lanes);
    grp_t g = '0;
    g.bundle_pc = bundle_pc;
    g.first_slot = slot_t'(first);
    g.last_slot = slot_t'(last);
    g.bundle_end = last == int'(NUM_SLOTS) - 1;
    g.split = !g.bundle_end || first != 0;
    g.second = first != 0;
    g.next_pc = g.bundle_end ? bundle_pc + BUNDLE_BYTES : bundle_pc + word_t'(4 * (last + 1));
    g.mode = (SCHEME == SCHEME_DEDICATED) ? MODE_MANDATORY : MODE_OFF;
    for (int l = 0; l < int'(NUM_LANES); l++) begin
      lanes[l] = '0;
      lanes[l].valid = 1'b1;
      lanes[l].role = ROLE_IDLE;
      lanes[l].grp = g;
    end
    for (int s = first; s <= first + 1 && s <= last; s++) begin
      op_e op = (s == first) ? first_op : second_op;
      if (op != OP_NONE) begin
        lanes[s].role = ROLE_MAIN;
        lanes[s].slot = slot_t'(s);
        lanes[s].op = op;
        lanes[s].rd = reg_t'(8 + s);
        lanes[s].rd_we = op != OP_MRET;
        lanes[s].result = 32'h0000_1000 + 32'(s);
        if (s == first && first_exc) begin
          lanes[s].exc_valid = 1'b1;
          lanes[s].exc_cause = EXC_ILLEGAL;
        end
        if (SCHEME == SCHEME_DEDICATED) begin
          g.req_pairs[s] = 1'b1;
          lanes[s].checked = 1'b1;
          lanes[s+int'(H)] = lanes[s];
          lanes[s+int'(H)].role = ROLE_SHADOW;
        end
      end
    end
    for (int l = 0; l < int'(NUM_LANES); l++) begin
      lanes[l].grp = g;
    end
  endfunction

  // Place one group in WB and check whether it commits or an entry or a halt takes its place
  word_t entry_pc;

  task automatic entry_step(input string what, input int first, input int last,
                            input op_e first_op, input bit first_exc, input op_e second_op,
                            input bit want_commit, input bit want_entry, input bit want_halt);
    ck_rec_t [NUM_LANES-1:0] lanes;
    entry_group(entry_pc & ~word_t'(BUNDLE_BYTES - 1), first, last, first_op, first_exc,
                second_op, lanes);
    @(negedge clk);
    ck = lanes;
    hold_ck = 1'b0;
    @(posedge clk);
    #1 ck = '0;
    if (withhold || commit_valid != want_commit || irq_take != want_entry
        || dbg_take != want_halt) begin
      fail($sformatf("%s: withhold %b commit %b entry %b halt %b, expected commit %b entry %b halt %b",
                     what, withhold, commit_valid, irq_take, dbg_take, want_commit, want_entry,
                     want_halt));
    end
    if (!test_group && want_entry) begin
      entry_pc = MTVEC;
    end else if (!test_group && want_commit) begin
      entry_pc = (first_op == OP_MRET && priv == PRIV_M) ? mepc
                 : (first_exc ? MTVEC : lanes[0].grp.next_pc);
    end

    // Leave a bubble for the slow redirect of an entry, a trap or a return
    repeat (2) @(posedge clk);
    #1;
    if (arch_pc != entry_pc) fail($sformatf("%s: resume PC %h, expected %h", what, arch_pc, entry_pc));
  endtask

  task automatic entry_test();
    localparam word_t RETURN_PC = 32'h0000_0400;
    $display("[%s] interrupt entry beside divides", NAME);
    rst_n = 1'b0;
    ck = '0;
    hold_ck = 1'b0;
    @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);
    #1;
    entry_pc = BOOT_PC;
    mepc = RETURN_PC;
    irq_valid = 1'b1;
    irq_enable = 1'b1;

    entry_step("a divide goes ahead of a waiting entry", 0, NUM_SLOTS - 1, OP_ADD, 1'b0, OP_DIVU,
               1'b1, 1'b0, 1'b0);
    entry_step("the next boundary enters", 0, NUM_SLOTS - 1, OP_ADD, 1'b0, OP_DIVU, 1'b0, 1'b1,
               1'b0);
    entry_step("the entry clears the let-through", 0, NUM_SLOTS - 1, OP_ADD, 1'b0, OP_DIVU, 1'b1,
               1'b0, 1'b0);

    irq_valid = 1'b0;
    entry_step("a boundary commit with no interrupt", 0, NUM_SLOTS - 1, OP_ADD, 1'b0, OP_ADD,
               1'b1, 1'b0, 1'b0);
    irq_valid = 1'b1;
    entry_step("the let-through after a commit with no interrupt", 0, NUM_SLOTS - 1, OP_ADD, 1'b0,
               OP_DIV, 1'b1, 1'b0, 1'b0);
    irq_hold = 1'b1;
    entry_step("a held entry", 0, NUM_SLOTS - 1, OP_ADD, 1'b0, OP_REM, 1'b1, 1'b0, 1'b0);
    irq_hold = 1'b0;
    entry_step("the entry after a hold", 0, NUM_SLOTS - 1, OP_ADD, 1'b0, OP_REMU, 1'b0, 1'b1,
               1'b0);

    entry_step("a divide behind an exception", 0, NUM_SLOTS - 1, OP_ADD, 1'b1, OP_DIVU, 1'b0,
               1'b1, 1'b0);
    priv = PRIV_U;
    entry_step("a divide behind an MRET in user mode", 0, NUM_SLOTS - 1, OP_MRET, 1'b0, OP_DIVU,
               1'b0, 1'b1, 1'b0);
    priv = PRIV_M;
    entry_step("a divide beside an MRET in machine mode", 0, NUM_SLOTS - 1, OP_MRET, 1'b0,
               OP_DIVU, 1'b1, 1'b0, 1'b0);
    entry_step("the entry at the return target", 0, NUM_SLOTS - 1, OP_ADD, 1'b0, OP_ADD, 1'b0,
               1'b1, 1'b0);

    test_group = 1'b1;
    entry_step("a test group", 0, NUM_SLOTS - 1, OP_ADD, 1'b0, OP_DIVU, 1'b0, 1'b1, 1'b0);
    test_group = 1'b0;
    entry_step("a divide after a test group", 0, NUM_SLOTS - 1, OP_ADD, 1'b0, OP_DIVU, 1'b1, 1'b0,
               1'b0);
    test_group = 1'b1;
    entry_step("a test group after a let-through", 0, NUM_SLOTS - 1, OP_ADD, 1'b0, OP_DIVU, 1'b0,
               1'b1, 1'b0);
    test_group = 1'b0;
    entry_step("the entry after a test group", 0, NUM_SLOTS - 1, OP_ADD, 1'b0, OP_DIVU, 1'b0,
               1'b1, 1'b0);

    $display("[%s] halts beside divides", NAME);
    dbg_halt_req = 1'b1;
    entry_step("a halt replaces a divide", 0, NUM_SLOTS - 1, OP_ADD, 1'b0, OP_DIVU, 1'b0, 1'b0,
               1'b1);
    dbg_halt_req = 1'b0;
    entry_step("a divide after a halt", 0, NUM_SLOTS - 1, OP_ADD, 1'b0, OP_DIVU, 1'b1, 1'b0,
               1'b0);
    dbg_halt_req = 1'b1;
    entry_step("a halt after a let-through", 0, NUM_SLOTS - 1, OP_ADD, 1'b0, OP_DIVU, 1'b0, 1'b0,
               1'b1);
    dbg_halt_req = 1'b0;
    entry_step("the entry after a halt", 0, NUM_SLOTS - 1, OP_ADD, 1'b0, OP_DIVU, 1'b0, 1'b1,
               1'b0);
    irq_valid = 1'b0;
    dbg_halt_req = 1'b1;
    entry_step("a halt with no interrupt", 0, NUM_SLOTS - 1, OP_ADD, 1'b0, OP_DIVU, 1'b0, 1'b0,
               1'b1);
    dbg_halt_req = 1'b0;
    irq_valid = 1'b1;

    $display("[%s] interrupt entry beside a split bundle", NAME);
    entry_step("a first group with a divide", 0, 0, OP_DIVU, 1'b0, OP_NONE, 1'b1, 1'b0, 1'b0);
    entry_step("the second group", 1, NUM_SLOTS - 1, OP_ADD, 1'b0, OP_NONE, 1'b1, 1'b0, 1'b0);
    entry_step("the entry after the split bundle", 0, 0, OP_DIVU, 1'b0, OP_NONE, 1'b0, 1'b1,
               1'b0);

    irq_valid = 1'b0;
    irq_enable = 1'b0;
  endtask

  // Main loop

  initial begin
    done_o = 1'b0;
    errors_o = 0;
    ck = '0;
    hold_ck = 1'b0;
    fetch_enable = 1'b0;
    mepc = '0;
    ex1_leave = 1'b0;
    wb_flip = '0;
    mismatch_flip = '0;
    compared_flip = '0;
    ck_fail_flip = 1'b0;
    irq_valid = 1'b0;
    irq_enable = 1'b0;
    irq_hold = 1'b0;
    dbg_halt_req = 1'b0;
    test_group = 1'b0;
    priv = PRIV_M;
    cov_commit = 0;
    cov_trap = 0;
    cov_mret = 0;
    cov_bubble = 0;
    cov_hold = 0;
    cov_fatal = 0;
    cov_partial = 0;
    cov_split = 0;
    cov_unchecked_flip = 0;
    cov_wb_data_flip = 0;
    cov_retry = 0;
    cov_marked = 0;
    cov_replay_limit = 0;
    cov_halt = 0;
    cov_idle_flip = 0;
    cov_lost_withheld = 0;
    cov_lost_trap = 0;
    pair_limit = 4'd3;
    replay_limit = 4'd8;
    foreach (cov_cause[i]) cov_cause[i] = 0;
    foreach (cov_field[i]) cov_field[i] = 0;
    foreach (cov_trap_slot[i]) cov_trap_slot[i] = 0;
    reset_reference();
    mepc = ref_mepc;
    $display("[%s] start: %0d slots, %0d lanes, %0d cycles", NAME, NUM_SLOTS, NUM_LANES,
             NUM_CYCLES);

    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    check_enable_gate();
    reset_reference();
    mepc = ref_mepc;

    for (int unsigned cycle = 0; cycle < NUM_CYCLES; cycle++) begin
      bit kill_now, hold_now;

      // Vary the limits: reset values first, then tight ones, then both off
      if (cycle == NUM_CYCLES / 4) begin
        pair_limit   = 4'd2;
        replay_limit = 4'd3;
      end else if (cycle == NUM_CYCLES / 2) begin
        pair_limit   = 4'd3;
        replay_limit = 4'd8;
      end else if (cycle == 3 * NUM_CYCLES / 4) begin
        pair_limit   = 4'd0;
        replay_limit = 4'd0;
      end

      // Reset in the middle of traffic
      if (cycle == NUM_CYCLES / 2) begin
        $display("[%s] reset under traffic at cycle %0d", NAME, cycle);
        rst_n = 1'b0;
        fetch_enable = 1'b0;
        ck = '0;
        hold_ck = 1'b0;
        wb_flip = '0;
        mismatch_flip = '0;
        compared_flip = '0;
        ck_fail_flip = 1'b0;
        @(posedge clk);
        #1 rst_n = 1'b1;
        reset_reference();
        mepc = ref_mepc;
      end

      // Start fetch a few cycles after reset
      if (!ref_started) begin
        @(negedge clk);
        fetch_enable = 1'b1;
        @(posedge clk);
        #1;
        ref_started = 1'b1;
        ref_pc = BOOT_PC;
        continue;
      end

      // Evaluate the group now in WB
      choose_wb_flips();
      evaluate_gate();

      // Drive the next CK group, keeping a held one in place
      if (held) begin
        ck_now = held_group;
      end else if (chance(10)) begin
        ck_now = '0;
      end else begin
        make_ck_group(exp_commit ? exp_next_pc : ref_pc);
      end
      check_ck_group();
      hold_now = chance(6);
      ex1_leave = chance(25);
      ck = ck_now;
      hold_ck = hold_now;

      @(negedge clk);
      compare_outputs();

      // Collect coverage
      if (exp_withhold) begin
        cov_cause[exp_cause]++;
        for (int p = 0; p < int'(H); p++) begin
          for (int f = 0; f < int'(NUM_FIELDS); f++) begin
            if (ref_mask[p][f]) cov_field[f]++;
          end
        end
      end
      if (exp_withhold && exp_cause == WH_ECC) begin
        for (int l = 0; l < int'(NUM_LANES); l++) begin
          if (gv_wb[l].valid && gv_wb[l].role == ROLE_MAIN && lost_read(gv_wb[l])) begin
            cov_lost_withheld++;
            break;
          end
        end
      end
      if (exp_commit) cov_commit++;
      if (exp_trap) cov_trap++;
      if (exp_trap && exp_fatal) cov_fatal++;
      if (exp_trap && exp_instret > 0) cov_partial++;
      if (exp_mret) cov_mret++;
      if (hold_now) cov_hold++;
      if (ck_now[0].valid == 1'b0) cov_bubble++;

      // Advance the reference to the next cycle
      kill_now = exp_kill;
      step_rollback();
      if (exp_trap) ref_mepc = exp_epc;
      if (exp_commit) ref_pc = exp_next_pc;
      if (kill_now || hold_now) begin
        ref_wb = to_wb(ck_now);
        for (int l = 0; l < int'(NUM_LANES); l++) ref_wb[l].valid = 1'b0;
        ref_wb_ck = '0;
        ref_compared = '0;
        ref_mask = '0;
        ref_ck_fail = 1'b0;
      end else begin
        ref_wb = to_wb(ck_now);
        ref_wb_ck = ck_now;
        ref_compared = ck_compared;
        ref_mask = ck_mask;
        ref_ck_fail = ck_ck_fail;
      end
      held = hold_now && !kill_now && ck_now[0].valid;
      held_group = ck_now;

      @(posedge clk);
      #1;
      mepc = ref_mepc;
      wb_flip = '0;
      mismatch_flip = '0;
      compared_flip = '0;
      ck_fail_flip = 1'b0;

      if (cycle % 5000 == 4999) begin
        $display("[%s] cycle %0d: %0d commits, %0d traps, %0d errors", NAME, cycle + 1, cov_commit,
                 cov_trap, errors);
      end
    end

    // Report coverage and demand that every case was reached
    $display("[%s] commits %0d, traps %0d (partial %0d, machine check %0d), mret %0d", NAME,
             cov_commit, cov_trap, cov_partial, cov_fatal, cov_mret);
    $display("[%s] withholds: mismatch %0d, ECC %0d, control %0d, resume PC %0d", NAME,
             cov_cause[WH_MISMATCH], cov_cause[WH_ECC], cov_cause[WH_CONTROL],
             cov_cause[WH_RESUME_PC]);
    $display("[%s] holds %0d, bubbles %0d, splits %0d, WB data flips %0d, repeated failures %0d",
             NAME, cov_hold, cov_bubble, cov_split, cov_wb_data_flip, cov_retry);
    for (int c = 1; c < 5; c++) begin
      if (cov_cause[c] == 0) fail($sformatf("withhold cause %0d never reached", c));
    end
    for (int f = 0; f < int'(NUM_FIELDS); f++) begin
      if (cov_field[f] == 0) fail($sformatf("mismatch field %0d never reached", f));
    end
    for (int s = 0; s < int'(NUM_SLOTS); s++) begin
      if (cov_trap_slot[s] == 0) fail($sformatf("no trap in slot %0d", s));
    end
    if (cov_commit == 0 || cov_mret == 0 || cov_partial == 0 || cov_fatal == 0 || cov_hold == 0)
      fail("a basic case was never reached");
    if (SCHEME == SCHEME_PAIRED && NUM_SLOTS > 2 && cov_split == 0) fail("no split group");
    if (cov_retry == 0) fail("no second failure of one bundle");
    $display("[%s] pairs marked faulty %0d, replay limits reached %0d, halted cycles %0d", NAME,
             cov_marked, cov_replay_limit, cov_halt);
    if (cov_marked == 0) fail("no pair reached the failure limit");
    if (cov_replay_limit == 0) fail("no bundle reached the replay limit");
    if (cov_halt == 0) fail("no halt for a missing operation class");
    if (cov_idle_flip == 0) fail("no idle lane turned busy");
    $display("[%s] uncorrectable DTCM reads: %0d withheld, %0d trapped in a replay", NAME,
             cov_lost_withheld, cov_lost_trap);
    if (cov_lost_withheld == 0 || cov_lost_trap == 0) fail("no uncorrectable DTCM read both ways");

    copy_repair_test();
    entry_test();

    errors_o = errors;
    done_o   = 1'b1;
    $display("[%s] done with %0d errors", NAME, errors);
  end

endmodule
