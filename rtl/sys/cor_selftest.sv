// Periodic checker self-test

`include "cor_assert.svh"

// The assertions sample the reset in their disable condition.
/* verilator lint_off SYNCASYNCNET */

module cor_selftest
  import cor_pkg::*;
  import cor_sys_pkg::*;
  import cor_secded_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 8,
    parameter scheme_e SCHEME = SCHEME_PAIRED,
    parameter int unsigned NUM_LANES = (SCHEME == SCHEME_PAIRED) ? NUM_SLOTS : 2 * NUM_SLOTS,
    parameter int unsigned NUM_PAIRS = NUM_LANES / 2,
    parameter int unsigned NUM_MEM = (SCHEME == SCHEME_PAIRED && NUM_SLOTS == 2) ? 1 : 2,
    localparam int unsigned NUM_WR = (SCHEME == SCHEME_PAIRED) ? NUM_LANES : NUM_SLOTS,
    localparam int unsigned NUM_MAC = (NUM_PAIRS == 1) ? 2 : 4
) (
    input logic clk_i,
    input logic rst_ni,

    // ST_* registers. The select is implied by the write strobe.
    /* verilator lint_off UNUSEDSIGNAL */
    input  reg_req_t reg_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg_rsp_t reg_rsp_o,

    // Start of fetch, and the resume PC and loop registers of the commit gate
    input logic       fetch_enable_i,
    input word_t      arch_pc_i,
    input loop_regs_t loop_i,

    // Test group request to D
    output logic gap_o,

    // Checker inputs
    input  ck_rec_t [NUM_LANES-1:0] ck_i,
    input  logic    [NUM_LANES-1:0] wb_valid_i,
    input  logic                    busy_i,
    output ck_rec_t [NUM_LANES-1:0] ck_o,
    output logic                    test_ck_o,
    output logic                    test_wb_o,

    // Verdict from the checker into the gate
    input  logic [NUM_PAIRS-1:0] compared_i,
    input  logic [NUM_PAIRS-1:0] mismatch_i,
    input  logic                 ck_fail_i,
    output logic [NUM_PAIRS-1:0] compared_o,
    output logic [NUM_PAIRS-1:0] mismatch_o,
    output logic                 ck_fail_o,

    // Other gate inputs
    input  logic    irq_valid_i,
    input  irq_id_t irq_source_i,
    input  logic    irq_enable_i,
    input  logic    irq_hold_i,
    input  priv_e   priv_i,
    input  word_t   mtvec_i,
    input  word_t   mepc_i,
    output logic    irq_valid_o,
    output irq_id_t irq_source_o,
    output logic    irq_enable_o,
    output logic    irq_hold_o,
    output priv_e   priv_o,
    output word_t   mtvec_o,
    output word_t   mepc_o,

    // WB records and store data of the checker
    input wb_rec_t [NUM_LANES-1:0]      wb_i,
    input word_t   [  NUM_MEM-1:0]      wb_st_data_i,
    input logic    [  NUM_MEM-1:0][3:0] wb_st_strb_i,

    // Gate outputs read back in the test group. Only the captured fields are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input gpr_wr_t   [ NUM_WR-1:0] gpr_wr_i,
    input acc_wr_t   [NUM_MAC-1:0] acc_wr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [NUM_MEM-1:0] commit_st_i,
    input logic                    csr_we_i,
    input logic                    trap_i,
    input logic                    fatal_i,
    input logic                    commit_i,
    input logic                    withhold_i,
    input withhold_e               withhold_cause_i,
    input logic                    irq_take_i,

    // Failure report
    output logic  fail_o,
    output word_t fail_pattern_o,
    output logic  copy_err_o
);

  localparam int unsigned OFFSET_W = $clog2(4 * NUM_SLOTS);
  localparam int unsigned REC_W = $bits(ck_rec_t);
  localparam int unsigned POS_W = $clog2(REC_W);
  localparam int unsigned PC_FLIPS = XLEN + SLOT_W;
  localparam int unsigned NUM_VERDICT = 2 * NUM_PAIRS + 1;
  localparam int unsigned NUM_TRAP = 4;
  localparam int unsigned NUM_IRQ = 2;
  localparam int unsigned NUM_CLEAN = 4;
  localparam word_t SEED_RESET = 32'h5eed_c0de;
  localparam word_t LFSR_TAPS = 32'h8020_0003;

  // Register offsets inside the self-test window
  localparam logic [8:0] OFF_CTRL = 9'h000;
  localparam logic [8:0] OFF_PERIOD = 9'h004;
  localparam logic [8:0] OFF_STATUS = 9'h008;
  localparam logic [8:0] OFF_CAPTURE = 9'h00c;

  // Pattern classes, run in this order
  typedef enum logic [2:0] {
    CLASS_FLIP = 3'd0,
    CLASS_FLIP_FORCED = 3'd1,
    CLASS_RESUME_PC = 3'd2,
    CLASS_VERDICT = 3'd3,
    CLASS_TRAP = 3'd4,
    CLASS_IRQ = 3'd5,
    CLASS_CLEAN = 3'd6
  } class_e;

  // What the self-test reads back, laid out as ST_CAPTURE
  typedef struct packed {
    logic [2:0] zero;
    logic       ck_fail;
    logic [3:0] mismatch;
    logic       data_ok;
    logic       irq_take;
    logic       fatal;
    logic       trap;
    logic       commit;
    logic       withhold;
    withhold_e  cause;
    logic       csr_we;
    logic [1:0] store;
    logic [3:0] acc_we;
    logic [7:0] gpr_we;
  } capture_t;

  typedef struct packed {
    class_e           kind;
    logic [POS_W-1:0] pos;
    word_t            seed;
  } pattern_t;

  // Field classes of the lane record, one mask each
  function automatic ck_rec_t ecc_err_field();
    ck_rec_t mask;
    mask = '0;
    mask.ecc_err = 1'b1;
    return mask;
  endfunction

  function automatic ck_rec_t ecc_fatal_field();
    ck_rec_t mask;
    mask = '0;
    mask.ecc_fatal = 1'b1;
    return mask;
  endfunction

  // Fields that the checker compares but the gate does not
  function automatic ck_rec_t data_fields();
    ck_rec_t mask;
    mask = '0;
    mask.result = '1;
    mask.acc_result = '1;
    mask.st_data = '1;
    mask.st_strb = '1;
    return mask;
  endfunction

  localparam logic [REC_W-1:0] ECC_ERR_BITS = ecc_err_field();
  localparam logic [REC_W-1:0] ECC_FATAL_BITS = ecc_fatal_field();
  localparam logic [REC_W-1:0] DATA_BITS = data_fields();

  function automatic int unsigned mac_lane(int unsigned k);
    return (k < 2) ? k : NUM_PAIRS + k - 2;
  endfunction

  function automatic int unsigned class_length(class_e kind);
    unique case (kind)
      CLASS_FLIP, CLASS_FLIP_FORCED: return REC_W;
      CLASS_RESUME_PC: return PC_FLIPS;
      CLASS_VERDICT: return NUM_VERDICT;
      CLASS_TRAP: return NUM_TRAP;
      CLASS_IRQ: return NUM_IRQ;
      default: return NUM_CLEAN;
    endcase
  endfunction

  // Spread the seed over a whole lane record
  function automatic logic spread_bit(word_t seed, int unsigned k);
    return seed[k%XLEN] ^ seed[(7*k+3)%XLEN] ^ seed[(k/XLEN+11)%XLEN];
  endfunction

  function automatic logic [REC_W-1:0] spread(word_t seed, int unsigned amount);
    logic [REC_W-1:0] bits;
    for (int unsigned k = 0; k < REC_W; k++) begin
      bits[k] = spread_bit(seed, (k + amount) % REC_W);
    end
    return bits;
  endfunction

  function automatic grp_t spread_group(word_t seed);
    logic [$bits(grp_t)-1:0] bits;
    for (int unsigned k = 0; k < $bits(grp_t); k++) begin
      bits[k] = spread_bit(seed, k);
    end
    return bits;
  endfunction

  // Registers
  logic ctrl_d, ctrl_q;
  word_t period_d, period_q;
  word_t count_d, count_q;
  logic pending_d, pending_q;
  logic started_d, started_q;
  logic test_wb_d, test_wb_q;
  logic check_d, check_q;
  pattern_t pattern_d, pattern_q;
  capture_t capture_d, capture_q;
  capture_t expected_d, expected_q;
  capture_t expected_irq_d, expected_irq_q;
  logic irq_ok_d, irq_ok_q;
  logic passed_d, passed_q;
  logic [15:0] done_d, done_q;

  // Decode the register access
  logic [8:0] offset;
  logic hit_ctrl;
  logic hit_period;
  logic hit_status;
  logic hit_capture;

  assign offset = reg_req_i.addr[8:0];
  assign hit_ctrl = offset == OFF_CTRL;
  assign hit_period = offset == OFF_PERIOD;
  assign hit_status = offset == OFF_STATUS;
  assign hit_capture = offset == OFF_CAPTURE;

  always_comb begin
    reg_rsp_o.rdata = '0;
    reg_rsp_o.err = !(hit_ctrl || hit_period || hit_status || hit_capture)
        || (reg_req_i.write && (hit_status || hit_capture));
    if (!reg_req_i.write) begin
      unique case (1'b1)
        hit_ctrl: reg_rsp_o.rdata = word_t'(ctrl_q);
        hit_period: reg_rsp_o.rdata = period_q;
        hit_status: reg_rsp_o.rdata = {done_q, 15'd0, passed_q};
        hit_capture: reg_rsp_o.rdata = capture_q;
        default: reg_rsp_o.rdata = '0;
      endcase
    end
  end

  // Write the control and period registers
  always_comb begin
    ctrl_d   = ctrl_q;
    period_d = period_q;
    if (reg_req_i.commit && hit_ctrl && reg_req_i.strb[0]) begin
      ctrl_d = reg_req_i.wdata[0];
    end
    if (reg_req_i.commit && hit_period) begin
      for (int b = 0; b < XLEN / 8; b++) begin
        if (reg_req_i.strb[b]) begin
          period_d[8*b+:8] = reg_req_i.wdata[8*b+:8];
        end
      end
    end
  end

  // Fire in a cycle in which RR to WB hold no group, so the resume PC holds still and no group
  // follows the test group
  logic ck_empty;
  logic fire;

  always_comb begin
    ck_empty = 1'b1;
    for (int l = 0; l < NUM_LANES; l++) begin
      ck_empty = ck_empty && !ck_i[l].valid;
    end
  end

  assign fire  = pending_q && started_q && ck_empty && wb_valid_i == '0 && !busy_i;
  assign gap_o = pending_q;

  // Count the period, request the test, and step to the next pattern once checked
  logic [15:0] pos_next;
  word_t lfsr_next;

  assign lfsr_next = {pattern_q.seed[XLEN-2:0], ^(pattern_q.seed & LFSR_TAPS)};

  always_comb begin
    count_d   = count_q;
    pending_d = pending_q;
    pattern_d = pattern_q;
    pos_next  = 16'(pattern_q.pos) + 16'd1;

    if (!ctrl_q) begin
      count_d   = '0;
      pending_d = 1'b0;
    end else if (!pending_q && !test_wb_q && !check_q) begin
      count_d = count_q + 1'b1;
      if (count_q >= period_q) begin
        count_d   = '0;
        pending_d = 1'b1;
      end
    end

    if (fire) begin
      pending_d = 1'b0;
    end

    if (check_q) begin
      pattern_d.seed = lfsr_next;
      if (32'(pos_next) >= class_length(pattern_q.kind)) begin
        pattern_d.pos = '0;
        pattern_d.kind = (pattern_q.kind == CLASS_CLEAN) ? CLASS_FLIP : class_e'(pattern_q.kind + 1'b1);
      end else begin
        pattern_d.pos = POS_W'(pos_next);
      end
    end
  end

  assign started_d = started_q || fetch_enable_i;
  assign test_wb_d = fire;
  assign check_d   = test_wb_q;

  // Place pair p on slot p of the group that starts at the resume PC. The pairs that run past
  // the bundle are left idle.
  slot_t arch_slot;
  slot_t top_slot;
  logic [NUM_PAIRS-1:0] active;

  assign arch_slot = slot_t'(arch_pc_i[OFFSET_W-1:2]);

  always_comb begin
    for (int p = 0; p < NUM_PAIRS; p++) begin
      active[p] = 32'(arch_slot) + 32'(p) < NUM_SLOTS;
    end
    top_slot = (32'(arch_slot) + NUM_PAIRS <= NUM_SLOTS) ? slot_t'(32'(arch_slot) + NUM_PAIRS - 1)
                                                          : slot_t'(NUM_SLOTS - 1);
  end

  // Build the common group fields from the resume PC
  logic [NUM_PAIRS-1:0] pick;
  logic flip_main;
  logic [REC_W-1:0] flip_bits;
  grp_t group;
  loop_step_t loop_expect;
  logic stray;
  logic [NUM_PAIRS-1:0] trap_pairs;
  logic irq_class;
  logic forced;

  always_comb begin
    pick = pattern_q.seed[NUM_PAIRS-1:0];
    if (pick == '0) begin
      pick[32'(pattern_q.pos)%NUM_PAIRS] = 1'b1;
    end
    pick = pick & active;
    if (pick == '0) begin
      pick[0] = 1'b1;
    end
    flip_main = pattern_q.seed[XLEN-1];
    flip_bits = REC_W'(1) << pattern_q.pos;
    forced = pattern_q.kind == CLASS_FLIP_FORCED;
    irq_class = pattern_q.kind == CLASS_IRQ;
    trap_pairs = (pattern_q.kind == CLASS_TRAP) ? pick : '0;
  end

  always_comb begin
    group = spread_group(pattern_q.seed ^ 32'h3c3c_a5a5);
    group.bundle_pc = {arch_pc_i[XLEN-1:OFFSET_W], OFFSET_W'(0)};
    group.first_slot = arch_slot;
    if (group.last_slot < top_slot) begin
      group.last_slot = top_slot;
    end

    // Require every pair of a mandatory group, as steering does
    if (SCHEME == SCHEME_DEDICATED) begin
      group.mode = MODE_MANDATORY;
    end
    unique case (group.mode)
      MODE_OFF: group.req_pairs = '0;
      MODE_MANDATORY: group.req_pairs = MAX_PAIRS'(active);
      default: group.req_pairs = group.req_pairs & MAX_PAIRS'(active);
    endcase

    if (pattern_q.kind == CLASS_RESUME_PC) begin
      {group.bundle_pc, group.first_slot} = {group.bundle_pc, group.first_slot}
          ^ PC_FLIPS'(PC_FLIPS'(1) << pattern_q.pos);
    end

    // Carry the committed loop counts, and the count-down and next PC of a loop end
    loop_expect = loop_step(group.bundle_pc, loop_i.count, loop_i.start, loop_i.last);
    group.loop.count = loop_i.count;
    group.loop.counted = loop_expect.counted;
    if (group.bundle_end) begin
      group.next_pc = loop_expect.back ? loop_expect.target
                                       : group.bundle_pc + word_t'(4 * NUM_SLOTS);
    end
  end

  // A first slot flipped upwards leaves pair 0 ahead of its group
  assign stray = group.first_slot > arch_slot;

  // Lay out both records of every pair, then flip the chosen bit
  ck_rec_t [NUM_LANES-1:0] test_rec;

  always_comb begin
    for (int p = 0; p < NUM_PAIRS; p++) begin
      ck_rec_t base;
      base = spread(pattern_q.seed, 37 * p);
      base.valid = 1'b1;
      base.slot = active[p] ? slot_t'(32'(arch_slot) + 32'(p)) : '0;
      base.checked = active[p];
      base.grp = group;
      base.exc_valid = trap_pairs[p];
      base.ecc_err = 1'b0;
      base.ecc_fatal = 1'b0;
      test_rec[p] = base;
      test_rec[p].role = active[p] ? ROLE_MAIN : ROLE_IDLE;
      test_rec[p+NUM_PAIRS] = base;
      test_rec[p+NUM_PAIRS].role = active[p] ? ROLE_SHADOW : ROLE_IDLE;
      if ((pattern_q.kind == CLASS_FLIP || forced) && pick[p]) begin
        if (flip_main) begin
          test_rec[p] = test_rec[p] ^ flip_bits;
        end else begin
          test_rec[p+NUM_PAIRS] = test_rec[p+NUM_PAIRS] ^ flip_bits;
        end
      end
    end
  end

  // Drive the checker in the test cycle
  assign test_ck_o = fire;
  assign ck_o = fire ? test_rec : ck_i;

  // Drive the gate while the test group is in WB
  logic [NUM_PAIRS-1:0] verdict_bit;
  logic [NUM_PAIRS-1:0] compared_flip;
  logic [NUM_PAIRS-1:0] mismatch_set;
  logic ck_fail_flip;

  always_comb begin
    verdict_bit = '0;
    verdict_bit[32'(pattern_q.pos)%NUM_PAIRS] = 1'b1;
    compared_flip = '0;
    mismatch_set = '0;
    ck_fail_flip = 1'b0;
    if (pattern_q.kind == CLASS_VERDICT) begin
      if (32'(pattern_q.pos) < NUM_PAIRS) begin
        compared_flip = verdict_bit;
      end else if (32'(pattern_q.pos) < 2 * NUM_PAIRS) begin
        mismatch_set = verdict_bit;
      end else begin
        ck_fail_flip = 1'b1;
      end
    end
  end

  assign test_wb_o = test_wb_q;

  always_comb begin
    compared_o = compared_i;
    mismatch_o = mismatch_i;
    ck_fail_o = ck_fail_i;
    irq_valid_o = irq_valid_i;
    irq_source_o = irq_source_i;
    irq_enable_o = irq_enable_i;
    irq_hold_o = irq_hold_i;
    priv_o = priv_i;
    mtvec_o = mtvec_i;
    mepc_o = mepc_i;
    if (test_wb_q) begin
      compared_o = compared_i ^ compared_flip;
      mismatch_o = forced ? '0 : (mismatch_i | mismatch_set);
      ck_fail_o = forced ? 1'b0 : (ck_fail_i ^ ck_fail_flip);
      irq_valid_o = irq_class;
      irq_source_o = irq_id_t'(pattern_q.seed[15:10]);
      irq_enable_o = irq_class;
      irq_hold_o = irq_class && pattern_q.pos[0];
      priv_o = PRIV_M;
      mtvec_o = pattern_q.seed ^ 32'h0f0f_1234;
      mepc_o = pattern_q.seed ^ 32'h7777_4321;
    end
  end

  // Expected outcome, from the pattern alone
  logic flip_class;
  logic ecc_err_bit;
  logic ecc_fatal_bit;
  logic data_bit;
  logic [NUM_PAIRS:0] stop_scan;
  int unsigned stop;
  logic [NUM_LANES-1:0] lane_commit;
  logic at_boundary;

  assign flip_class = pattern_q.kind == CLASS_FLIP || forced;
  assign ecc_err_bit = ECC_ERR_BITS[pattern_q.pos];
  assign ecc_fatal_bit = ECC_FATAL_BITS[pattern_q.pos];
  assign data_bit = DATA_BITS[pattern_q.pos];
  assign at_boundary = arch_pc_i[OFFSET_W-1:0] == '0;

  // Find the first slot that stops the group, from a trap or a fatal ECC flag
  always_comb begin
    stop_scan = '0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      stop_scan[p] = trap_pairs[p] || (flip_class && !forced && ecc_fatal_bit && pick[p]);
    end
    stop_scan[NUM_PAIRS] = 1'b1;
    stop = NUM_PAIRS;
    for (int p = NUM_PAIRS; p >= 0; p--) begin
      if (stop_scan[p]) begin
        stop = p;
      end
    end
  end

  always_comb begin
    lane_commit = '0;
    for (int l = 0; l < NUM_PAIRS; l++) begin
      lane_commit[l] = l < stop && active[l];
    end
  end

  always_comb begin
    capture_t commit_view;
    commit_view = '0;
    commit_view.commit = 1'b1;
    commit_view.trap = stop < NUM_PAIRS;
    commit_view.fatal = flip_class && !forced && ecc_fatal_bit;
    for (int w = 0; w < NUM_WR; w++) begin
      commit_view.gpr_we[w] = lane_commit[w] && test_rec[w].rd_we;
      // A higher slot that writes the same register takes the write
      for (int v = 0; v < NUM_WR; v++) begin
        if (v != w && lane_commit[v] && test_rec[v].rd_we && test_rec[v].rd == test_rec[w].rd
            && test_rec[v].slot > test_rec[w].slot) begin
          commit_view.gpr_we[w] = 1'b0;
        end
      end
    end
    for (int k = 0; k < NUM_MAC; k++) begin
      commit_view.acc_we[k] = lane_commit[mac_lane(k)] && test_rec[mac_lane(k)].acc_we;
      for (int j = 0; j < NUM_MAC; j++) begin
        if (j != k && lane_commit[mac_lane(
                j
            )] && test_rec[mac_lane(
                j
            )].acc_we && test_rec[mac_lane(
                j
            )].acc == test_rec[mac_lane(
                k
            )].acc && test_rec[mac_lane(
                j
            )].slot > test_rec[mac_lane(
                k
            )].slot) begin
          commit_view.acc_we[k] = 1'b0;
        end
      end
    end
    for (int m = 0; m < NUM_MEM; m++) begin
      commit_view.store[m] = lane_commit[m] && test_rec[m].st_en;
    end
    for (int l = 0; l < NUM_PAIRS; l++) begin
      commit_view.csr_we = commit_view.csr_we
          || (lane_commit[l] && test_rec[l].csr_we && test_rec[l].op != OP_LPSETUP);
    end

    expected_d = commit_view;
    irq_ok_d   = 1'b0;
    unique case (pattern_q.kind)
      CLASS_FLIP, CLASS_FLIP_FORCED: begin
        if (ecc_err_bit) begin
          expected_d = '0;
          expected_d.withhold = 1'b1;
          expected_d.cause = WH_ECC;
        end else if (ecc_fatal_bit) begin
          // The two lanes of the pair disagree on the uncorrectable flag, which the gate
          // withholds as a control difference
          expected_d = '0;
          expected_d.withhold = 1'b1;
          expected_d.cause = WH_CONTROL;
        end else if (!ecc_fatal_bit && !forced) begin
          expected_d = '0;
          expected_d.withhold = 1'b1;
          expected_d.cause = WH_MISMATCH;
        end else if (!ecc_fatal_bit && !data_bit) begin
          expected_d = '0;
          expected_d.withhold = 1'b1;
          expected_d.cause = WH_CONTROL;
        end
      end
      CLASS_RESUME_PC: begin
        expected_d = '0;
        expected_d.withhold = 1'b1;
        expected_d.cause = WH_RESUME_PC;
      end
      CLASS_VERDICT: begin
        expected_d = '0;
        expected_d.withhold = 1'b1;
        expected_d.cause = (mismatch_set != '0) ? WH_MISMATCH : WH_CONTROL;
      end
      CLASS_IRQ: begin
        irq_ok_d = at_boundary && !pattern_q.pos[0];
      end
      default: ;
    endcase

    // The gate ranks the lane layout below a mismatch and an ECC flag only
    if (stray && !(expected_d.withhold && expected_d.cause inside {WH_MISMATCH, WH_ECC})) begin
      expected_d = '0;
      expected_d.withhold = 1'b1;
      expected_d.cause = WH_CONTROL;
    end

    // The checker's own verdict, read before the gate inputs are forced
    expected_d.data_ok = 1'b1;
    expected_d.ck_fail = flip_class;
    expected_d.mismatch = (flip_class && !ecc_err_bit && !ecc_fatal_bit) ? 4'(pick) : '0;

    // Entering an interrupt commits nothing. It is skipped while a replay is pending.
    expected_irq_d = '0;
    expected_irq_d.irq_take = 1'b1;
    expected_irq_d.data_ok = 1'b1;
  end

  // Build the WB records that the checker must have registered
  wb_rec_t [NUM_LANES-1:0] want;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      want[l].valid = test_rec[l].valid;
      want[l].role = test_rec[l].role;
      want[l].slot = test_rec[l].slot;
      want[l].checked = test_rec[l].checked;
      want[l].grp = test_rec[l].grp;
      want[l].op = test_rec[l].op;
      want[l].result_cw = secded39_encode(test_rec[l].result);
      want[l].rd = test_rec[l].rd;
      want[l].rd_we = test_rec[l].rd_we;
      want[l].acc_cw = secded72_encode(test_rec[l].acc_result);
      want[l].acc = test_rec[l].acc;
      want[l].acc_we = test_rec[l].acc_we;
      want[l].ld_en = test_rec[l].ld_en;
      want[l].st_en = test_rec[l].st_en;
      want[l].mem_addr = test_rec[l].mem_addr;
      want[l].mem_size = test_rec[l].mem_size;
      want[l].br_taken = test_rec[l].br_taken;
      want[l].br_target = test_rec[l].br_target;
      want[l].csr_we = test_rec[l].csr_we;
      want[l].csr = test_rec[l].csr;
      want[l].csr_wdata = test_rec[l].csr_wdata;
      want[l].exc_valid = test_rec[l].exc_valid;
      want[l].exc_cause = test_rec[l].exc_cause;
      want[l].exc_tval = test_rec[l].exc_tval;
      want[l].ecc_err = test_rec[l].ecc_err;
      want[l].ecc_fatal = test_rec[l].ecc_fatal;
    end
  end

  // Capture the gate outputs and check the WB records and the written data against the pattern
  logic data_ok;

  always_comb begin
    data_ok = compared_i == active && wb_i == want;
    for (int m = 0; m < NUM_MEM; m++) begin
      data_ok = data_ok && wb_st_data_i[m] == test_rec[m].st_data
          && wb_st_strb_i[m] == test_rec[m].st_strb;
    end
    for (int w = 0; w < NUM_WR; w++) begin
      data_ok = data_ok && gpr_wr_i[w].data == want[w].result_cw && gpr_wr_i[w].addr == want[w].rd;
    end
    for (int k = 0; k < NUM_MAC; k++) begin
      data_ok = data_ok && acc_wr_i[k].data == want[mac_lane(k)].acc_cw &&
          acc_wr_i[k].addr == want[mac_lane(k)].acc;
    end
  end

  always_comb begin
    capture_d = capture_q;
    if (test_wb_q) begin
      capture_d = '0;
      for (int w = 0; w < NUM_WR; w++) begin
        capture_d.gpr_we[w] = gpr_wr_i[w].en;
      end
      for (int k = 0; k < NUM_MAC; k++) begin
        capture_d.acc_we[k] = acc_wr_i[k].en;
      end
      capture_d.store[NUM_MEM-1:0] = commit_st_i;
      capture_d.csr_we = csr_we_i;
      capture_d.cause = withhold_cause_i;
      capture_d.withhold = withhold_i;
      capture_d.commit = commit_i;
      capture_d.trap = trap_i;
      capture_d.fatal = fatal_i;
      capture_d.irq_take = irq_take_i;
      capture_d.data_ok = data_ok;
      capture_d.mismatch[NUM_PAIRS-1:0] = mismatch_i;
      capture_d.ck_fail = ck_fail_i;
    end
  end

  // Compare in the cycle after the capture
  logic pass;

  assign pass = capture_q == expected_q
      || (irq_ok_q && {capture_q.irq_take, capture_q.commit, capture_q.withhold, capture_q.gpr_we,
                        capture_q.acc_we, capture_q.store, capture_q.csr_we, capture_q.data_ok}
          == {expected_irq_q.irq_take, expected_irq_q.commit, expected_irq_q.withhold,
              expected_irq_q.gpr_we, expected_irq_q.acc_we, expected_irq_q.store,
              expected_irq_q.csr_we, expected_irq_q.data_ok});

  always_comb begin
    passed_d = passed_q;
    done_d   = done_q;
    if (check_q) begin
      passed_d = pass;
      done_d   = done_q + 16'(done_q != '1);
    end
  end

  assign fail_o = check_q && !pass;
  assign fail_pattern_o = {13'd0, pattern_q.kind, 16'(pattern_q.pos)};

  // Hold every register in three copies
  logic [3:0] copy_err;

  localparam int unsigned CONTROL_W = 2 * XLEN + 6 + 16;
  localparam int unsigned EXPECT_W = 2 * $bits(capture_t) + 1;

  cor_tmr_reg #(
      .WIDTH(CONTROL_W)
  ) u_control (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .d_i({ctrl_d, period_d, count_d, pending_d, started_d, test_wb_d, check_d, passed_d, done_d}),
      .q_o({ctrl_q, period_q, count_q, pending_q, started_q, test_wb_q, check_q, passed_q, done_q}),
      .err_o(copy_err[0])
  );

  cor_tmr_reg #(
      .WIDTH      ($bits(pattern_t)),
      .RESET_VALUE({CLASS_FLIP, POS_W'(0), SEED_RESET})
  ) u_pattern (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (pattern_d),
      .q_o   (pattern_q),
      .err_o (copy_err[1])
  );

  cor_tmr_reg #(
      .WIDTH($bits(capture_t))
  ) u_capture (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (capture_d),
      .q_o   (capture_q),
      .err_o (copy_err[2])
  );

  cor_tmr_reg #(
      .WIDTH(EXPECT_W)
  ) u_expected (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .d_i   (test_wb_q ? {expected_d, expected_irq_d, irq_ok_d}
                        : {expected_q, expected_irq_q, irq_ok_q}),
      .q_o({expected_q, expected_irq_q, irq_ok_q}),
      .err_o(copy_err[3])
  );

  assign copy_err_o = |copy_err;

`ifndef SYNTHESIS
  // Report the tests that ran, so that a program run shows the self-test was active
  final begin
    if (done_q != '0) begin
      $display("%m: %0d self-tests, last %s", done_q, passed_q ? "passed" : "failed");
    end
  end
`endif

  `COR_ASSERT(a_fire_needs_empty_ck, fire |-> ck_empty)
  `COR_ASSERT(a_one_group_at_a_time, fire |-> !test_wb_q && !check_q)
  `COR_ASSERT(a_check_follows_capture, test_wb_q |=> check_q)
  `COR_ASSERT(a_off_is_quiet, !ctrl_q && !pending_q |-> !fire)
  `COR_ASSERT_KNOWN(a_outputs_known, {gap_o, test_ck_o, test_wb_o, fail_o})

endmodule
