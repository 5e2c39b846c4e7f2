// Checker self-test pattern records

`include "cor_assert.svh"

module cor_selftest_pattern
  import cor_pkg::*;
  import cor_sys_pkg::*;
  import cor_selftest_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 8,
    parameter scheme_e SCHEME = SCHEME_PAIRED,
    parameter int unsigned NUM_LANES = 8,
    parameter int unsigned NUM_PAIRS = 4
) (
    input pattern_t pattern_i,

    // Resume PC and loop registers of the commit gate. The byte offset inside a word is not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input word_t      arch_pc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input loop_regs_t loop_i,

    // Records for the checker
    output ck_rec_t [NUM_LANES-1:0] test_rec_o,
    output logic    [NUM_PAIRS-1:0] active_o,
    output logic                    stray_o,
    output logic    [NUM_PAIRS-1:0] pick_o,
    output logic    [NUM_PAIRS-1:0] trap_pairs_o,
    output logic                    forced_o,
    output logic                    irq_class_o,

    // Verdict changes for the gate
    output logic [NUM_PAIRS-1:0] compared_flip_o,
    output logic [NUM_PAIRS-1:0] mismatch_set_o,
    output logic                 ck_fail_flip_o
);

  localparam int unsigned OFFSET_W = $clog2(4 * NUM_SLOTS);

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

  // Place pair p on slot p of the group that starts at the resume PC. The pairs that run past
  // the bundle are left idle.
  slot_t arch_slot;
  slot_t top_slot;

  assign arch_slot = slot_t'(arch_pc_i[OFFSET_W-1:2]);

  always_comb begin
    for (int p = 0; p < NUM_PAIRS; p++) begin
      active_o[p] = 32'(arch_slot) + 32'(p) < NUM_SLOTS;
    end
    top_slot = (32'(arch_slot) + NUM_PAIRS <= NUM_SLOTS) ? slot_t'(32'(arch_slot) + NUM_PAIRS - 1)
                                                          : slot_t'(NUM_SLOTS - 1);
  end

  // Build the common group fields from the resume PC
  logic flip_main;
  logic [REC_W-1:0] flip_bits;
  grp_t group;
  loop_step_t loop_expect;

  always_comb begin
    pick_o = pattern_i.seed[NUM_PAIRS-1:0];
    if (pick_o == '0) begin
      pick_o[32'(pattern_i.pos)%NUM_PAIRS] = 1'b1;
    end
    pick_o = pick_o & active_o;
    if (pick_o == '0) begin
      pick_o[0] = 1'b1;
    end
    flip_main = pattern_i.seed[XLEN-1];
    flip_bits = REC_W'(1) << pattern_i.pos;
    forced_o = pattern_i.kind == CLASS_FLIP_FORCED;
    irq_class_o = pattern_i.kind == CLASS_IRQ;
    trap_pairs_o = (pattern_i.kind == CLASS_TRAP) ? pick_o : '0;
  end

  always_comb begin
    group = spread_group(pattern_i.seed ^ 32'h3c3c_a5a5);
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
      MODE_MANDATORY: group.req_pairs = MAX_PAIRS'(active_o);
      default: group.req_pairs = group.req_pairs & MAX_PAIRS'(active_o);
    endcase

    if (pattern_i.kind == CLASS_RESUME_PC) begin
      {group.bundle_pc, group.first_slot} = {group.bundle_pc, group.first_slot}
          ^ PC_FLIPS'(PC_FLIPS'(1) << pattern_i.pos);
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
  assign stray_o = group.first_slot > arch_slot;

  // Lay out both records of every pair, then flip the chosen bit
  always_comb begin
    for (int p = 0; p < NUM_PAIRS; p++) begin
      ck_rec_t base;
      base = spread(pattern_i.seed, 37 * p);
      base.valid = 1'b1;
      base.op = (base.op == OP_NONE) ? OP_ADD : base.op;
      base.slot = active_o[p] ? slot_t'(32'(arch_slot) + 32'(p)) : '0;
      base.checked = active_o[p];
      base.grp = group;
      base.exc_valid = trap_pairs_o[p];
      base.ecc_err = 1'b0;
      base.ecc_fatal = 1'b0;
      test_rec_o[p] = base;
      test_rec_o[p].role = active_o[p] ? ROLE_MAIN : ROLE_IDLE;
      test_rec_o[p+NUM_PAIRS] = base;
      test_rec_o[p+NUM_PAIRS].role = active_o[p] ? ROLE_SHADOW : ROLE_IDLE;
      if ((pattern_i.kind == CLASS_FLIP || forced_o) && pick_o[p]) begin
        if (flip_main) begin
          test_rec_o[p] = test_rec_o[p] ^ flip_bits;
        end else begin
          test_rec_o[p+NUM_PAIRS] = test_rec_o[p+NUM_PAIRS] ^ flip_bits;
        end
      end
    end
  end

  // Pick the verdict bit that the gate sees changed
  logic [NUM_PAIRS-1:0] verdict_bit;

  always_comb begin
    verdict_bit = '0;
    verdict_bit[32'(pattern_i.pos)%NUM_PAIRS] = 1'b1;
    compared_flip_o = '0;
    mismatch_set_o = '0;
    ck_fail_flip_o = 1'b0;
    if (pattern_i.kind == CLASS_VERDICT) begin
      if (32'(pattern_i.pos) < NUM_PAIRS) begin
        compared_flip_o = verdict_bit;
      end else if (32'(pattern_i.pos) < 2 * NUM_PAIRS) begin
        mismatch_set_o = verdict_bit;
      end else begin
        ck_fail_flip_o = 1'b1;
      end
    end
  end

  `COR_STATIC_ASSERT(g_lanes_paired, NUM_LANES == 2 * NUM_PAIRS, "self-test: lanes must be paired")

endmodule
