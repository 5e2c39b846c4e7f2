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
    input pattern_t                 pattern_i,
    input logic     [          1:0] pair_i,
    input logic     [NUM_PAIRS-1:0] active_i,

    // Bundle PC of the resume PC, which starts a bundle in every test
    input word_t base_pc_i,

    // Bundle PC that the records and the PC words of the signature are taken from
    output word_t pattern_pc_o,

    // Records for the checker
    output ck_rec_t [NUM_LANES-1:0] test_rec_o,
    output logic    [NUM_PAIRS-1:0] pick_o,
    output logic                    forced_o,
    output logic                    stray_o,
    output logic                    pc_flip_o,
    output logic                    loop_flip_o,

    // Gate inputs while the group is in WB
    output logic       [NUM_PAIRS-1:0] compared_flip_o,
    output logic       [NUM_PAIRS-1:0] mismatch_set_o,
    output logic                       ck_fail_flip_o,
    output logic                       irq_valid_o,
    output irq_id_t                    irq_source_o,
    output logic                       irq_hold_o,
    output priv_e                      priv_o,
    output word_t                      mtvec_o,
    output word_t                      mepc_o,
    output loop_regs_t                 loop_o
);

  localparam int unsigned OWNER_W = (NUM_LANES > 1) ? $clog2(NUM_LANES) : 1;
  localparam int unsigned OFFSET_W = $clog2(4 * NUM_SLOTS);
  localparam int unsigned SPARE_SLOTS = NUM_SLOTS - NUM_PAIRS;
  localparam int unsigned LOOP_POS_W = $clog2(LOOP_W);

  // Record bits that hold a PC, which the signature takes relative to the bundle PC, and the
  // role bits, which differ between main and shadow
  function automatic ck_rec_t pc_field();
    ck_rec_t mask;
    mask = '0;
    mask.grp.bundle_pc = '1;
    mask.grp.next_pc = '1;
    mask.br_target = '1;
    return mask;
  endfunction

  function automatic ck_rec_t role_field();
    ck_rec_t mask;
    mask = '0;
    mask.role = role_e'(2'b11);
    return mask;
  endfunction

  function automatic ck_rec_t lane_field();
    ck_rec_t mask;
    mask = '0;
    mask.valid = 1'b1;
    mask.slot = '1;
    mask.checked = 1'b1;
    return mask;
  endfunction

  localparam logic [REC_W-1:0] PC_BITS = pc_field();
  localparam logic [REC_W-1:0] ROLE_BITS = role_field();
  localparam logic [REC_W-1:0] LANE_BITS = lane_field();

  // Expand the seed over a record or a group. The last word is cut to the record's width.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [REC_W-1:0] spread(word_t seed, int unsigned lane);
    logic [REC_WORDS*XLEN-1:0] bits;
    for (int unsigned w = 0; w < REC_WORDS; w++) begin
      bits[w*XLEN+:XLEN] = pattern_word(seed, w, lane);
    end
    return bits[REC_W-1:0];
  endfunction

  function automatic grp_t spread_group(word_t seed);
    logic [REC_WORDS*XLEN-1:0] bits;
    for (int unsigned w = 0; w < REC_WORDS; w++) begin
      bits[w*XLEN+:XLEN] = pattern_word(seed ^ GROUP_KEY, w, GROUP_LANE);
    end
    return bits[GRP_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Words of the loop registers, trap targets, branch target and test choices
  word_t [SYSTEM_WORDS-1:0] system;
  logic sweep;
  word_t base;

  always_comb begin
    for (int unsigned w = 0; w < SYSTEM_WORDS; w++) begin
      system[w] = pattern_word(pattern_i.seed ^ SYSTEM_KEY, w, SYSTEM_LANE);
    end
  end

  // Take the records from a random bundle PC in the last tests of the resume PC class, where
  // the group is withheld anyway, so that the gate's PC logic sees more than one bundle PC
  assign sweep = pattern_i.kind == CLASS_RESUME_PC && 32'(pattern_i.pos) >= PC_FLIPS;
  assign base = sweep ? {system[8][XLEN-1:OFFSET_W], OFFSET_W'(0)} : base_pc_i;
  assign pattern_pc_o = base;

  // Choose the layout and the variant of the test
  logic trap_class;
  logic commit_class;
  logic unpaired;
  logic focus;
  logic same_dest;
  logic collide;
  logic [2:0] trap_kind;
  logic extra_traps;
  logic [OWNER_W-1:0] slot_key;
  logic [OWNER_W-1:0] slot_turn;
  logic [OWNER_W-1:0] focus_owner;
  logic [OWNER_W-1:0] trap_owner;
  logic [OWNER_W-1:0] collide_first;
  logic [OWNER_W-1:0] collide_second;
  logic [OWNER_W-1:0] collide_step;
  logic [LOOP_POS_W-1:0] loop_bit;
  logic hit_loop;

  always_comb begin
    trap_class = pattern_i.kind == CLASS_TRAP;
    commit_class = pattern_i.kind == CLASS_COMMIT;
    unpaired = SCHEME == SCHEME_PAIRED && (trap_class || commit_class) && pattern_i.pos[0];
    focus = commit_class && pattern_i.pos[1];
    same_dest = commit_class && !pattern_i.pos[1] && pattern_i.pos[2];
    collide = unpaired && commit_class && !pattern_i.pos[1] && pattern_i.pos[7:6] == 2'd3;
    trap_kind = pattern_i.pos[3:1];
    extra_traps = trap_class && pattern_i.pos[5];
    slot_key = OWNER_W'(system[10]);
    slot_turn = OWNER_W'(system[11][10:8]);
    focus_owner = unpaired ? OWNER_W'(pattern_i.pos[5:3])
                           : OWNER_W'(32'(pattern_i.pos[5:3]) % NUM_PAIRS);
    collide_first = OWNER_W'(system[11][2:0]);
    collide_step = OWNER_W'(system[11][5:3]);
    if (collide_step == '0) begin
      collide_step = OWNER_W'(1);
    end
    collide_second = collide_first ^ collide_step;
    trap_owner = OWNER_W'(pair_i);
    if (unpaired && pattern_i.pos[4]) begin
      trap_owner = OWNER_W'(32'(pair_i) + NUM_PAIRS);
    end
    loop_flip_o = pattern_i.kind == CLASS_VERDICT && 32'(pattern_i.pos) >= NUM_VERDICT;
    loop_bit = LOOP_POS_W'(32'(pattern_i.pos) - NUM_VERDICT);
    hit_loop = loop_bit[5];
  end

  // Drive the loop registers. A loop ends on the test bundle, or elsewhere, with a count of 0,
  // 1, a small count or any count. A test that flips a loop register bit ends the bundle on the
  // loop of that bit and keeps the other loop elsewhere, so that every bit decides the outcome.
  loop_regs_t loop;

  always_comb begin
    for (int unsigned i = 0; i < NUM_LOOPS; i++) begin
      unique case (system[4][2*i+:2])
        2'd0: loop.count[i] = '0;
        2'd1: loop.count[i] = word_t'(1);
        2'd2: loop.count[i] = word_t'(system[i][3:0]);
        default: loop.count[i] = system[i];
      endcase
      loop.start[i] = base + system[2+i];
      loop.last[i]  = base;
      if (!system[4][4+i]) begin
        loop.last[i] = base + {system[2+i][15:0], system[2+i][31:16]};
      end
      if (loop_flip_o) begin
        if (i == 32'(hit_loop)) begin
          loop.count[i] = system[i] | word_t'(2);
          loop.last[i]  = base;
        end else begin
          loop.last[i] = base + (system[2+i] | word_t'(1));
        end
      end
    end
    loop_o = loop;
    if (loop_flip_o) begin
      loop_o = loop ^ (LOOP_W'(1) << loop_bit);
    end
  end

  assign mtvec_o = base + system[5];
  assign mepc_o  = base + {system[5][15:0], system[4][31:16]};
  assign priv_o  = (system[4][8] && !(trap_class && trap_kind == 3'd3)) ? PRIV_M : PRIV_U;

  // Pick the pair under test
  logic flip_class;
  logic [REC_W-1:0] flip_bits;

  always_comb begin
    pick_o = NUM_PAIRS'(1) << pair_i;
    flip_bits = REC_W'(1) << pattern_i.pos;
    forced_o = pattern_i.kind == CLASS_FLIP_FORCED || pattern_i.kind == CLASS_FLIP_SET;
    flip_class = pattern_i.kind == CLASS_FLIP || forced_o;
    pc_flip_o = (pattern_i.kind == CLASS_RESUME_PC && !sweep)
        || (flip_class && PC_BITS[pattern_i.pos]);
  end

  // Place the pairs on rising slots, with gaps where the bundle has slots to spare
  slot_t [NUM_PAIRS-1:0] place;

  always_comb begin
    int gap;
    gap = 0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      // A signed count, because builds with no slots to spare compare it with zero
      if (system[7][p] && gap < int'(SPARE_SLOTS)) begin
        gap++;
      end
      place[p] = slot_t'(32'(p) + gap);
    end
  end

  // Build the common group fields from the bundle PC
  grp_t group;
  loop_step_t loop_expect;
  word_t branch_target;

  assign branch_target = base + system[6];

  always_comb begin
    group = spread_group(pattern_i.seed);
    group.bundle_pc = base;
    group.first_slot = '0;
    if (group.last_slot < place[NUM_PAIRS-1]) begin
      group.last_slot = place[NUM_PAIRS-1];
    end
    if (unpaired) begin
      group.last_slot = slot_t'(NUM_SLOTS - 1);
      group.mode = MODE_OFF;
    end
    if (32'(group.last_slot) >= NUM_SLOTS) begin
      group.last_slot = slot_t'(NUM_SLOTS - 1);
    end
    if (loop_flip_o) begin
      group.bundle_end = 1'b1;
    end

    // Require every active pair of a mandatory group, as steering does
    if (SCHEME == SCHEME_DEDICATED) begin
      group.mode = MODE_MANDATORY;
    end
    unique case (group.mode)
      MODE_OFF: group.req_pairs = '0;
      MODE_MANDATORY: group.req_pairs = MAX_PAIRS'(active_i);
      default: group.req_pairs = group.req_pairs & MAX_PAIRS'(active_i);
    endcase

    // Carry the loop counts, and the count-down and next PC of a loop end
    loop_expect = loop_step(group.bundle_pc, loop.count, loop.start, loop.last);
    group.loop.count = loop.count;
    group.loop.counted = loop_expect.counted;
    if (group.bundle_end) begin
      group.next_pc = loop_expect.back ? loop_expect.target
                                       : group.bundle_pc + word_t'(4 * NUM_SLOTS);
    end else begin
      group.next_pc = base + group.next_pc;
    end

    // Move the resume PC flips off a bundle end, where the loop check would see them first
    if (pattern_i.kind == CLASS_RESUME_PC && !sweep) begin
      group.bundle_end = 1'b0;
      {group.bundle_pc, group.first_slot} = {group.bundle_pc, group.first_slot}
          ^ PC_FLIPS'(PC_FLIPS'(1) << pattern_i.pos);
    end
  end

  // A raised first slot leaves the active pairs below it ahead of their group
  always_comb begin
    stray_o = collide && active_i[32'(collide_first)%NUM_PAIRS]
        && active_i[32'(collide_second)%NUM_PAIRS];
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (active_i[p] && place[p] < group.first_slot) begin
        stray_o = 1'b1;
      end
    end
  end

  // Lay out the records. A record belongs to a pair in the paired layout and to a lane in the
  // unpaired one, where every lane of a healthy pair is a main lane on a slot of its own.
  ck_rec_t [NUM_LANES-1:0] owner_rec;
  slot_t   [NUM_LANES-1:0] owner_slot;

  always_comb begin
    for (int o = 0; o < NUM_LANES; o++) begin
      ck_rec_t record;
      word_t own_target;
      logic [3:0] special;
      logic trapping;
      logic [OWNER_W-1:0] own_slot;

      own_slot = (OWNER_W'(o) ^ slot_key) + slot_turn;
      owner_slot[o] = unpaired ? slot_t'({own_slot}) : place[o%NUM_PAIRS];
      record = spread(pattern_i.seed, o);
      record.valid = 1'b1;
      record.op = (record.op == OP_NONE) ? OP_ADD : record.op;
      record.grp = group;
      own_target = record.br_target;
      record.br_target = branch_target;
      record.exc_valid = 1'b0;
      record.ecc_err = 1'b0;
      record.ecc_fatal = 1'b0;

      // Place the operations of the commit class, each at its own effect on the gate
      special = system[9][4*(o%8)+:4];
      if (commit_class && !focus && !special[3]) begin
        record.op = SPECIAL_OPS[special[2:0]];
      end

      // Give one lane alone the CSR write or loop setup, the taken branch and the load
      if (focus) begin
        record.csr_we   = OWNER_W'(o) == focus_owner;
        record.br_taken = OWNER_W'(o) == focus_owner;
        record.ld_en    = OWNER_W'(o) == focus_owner;
        if (OWNER_W'(o) == focus_owner) begin
          record.br_target = base + own_target;
          if (pattern_i.pos[2]) begin
            record.op = OP_LPSETUP;
          end
        end
      end

      // Stop the group at the lane under test, and at random later lanes
      trapping = trap_class && OWNER_W'(o) == trap_owner;
      if (trapping) begin
        unique case (trap_kind)
          3'd1: begin
            record.exc_valid = 1'b1;
            record.exc_cause = EXC_ECALL_M;
          end
          3'd2: begin
            record.exc_valid = 1'b1;
            record.exc_cause = EXC_DEVICE_RETRY;
          end
          3'd3: record.op = OP_MRET;
          3'd4: record.ecc_fatal = 1'b1;
          default: record.exc_valid = 1'b1;
        endcase
      end
      owner_rec[o] = record;
    end

    // Put two lanes on one slot
    if (collide) begin
      owner_slot[collide_second] = owner_slot[collide_first];
    end

    // Raise exceptions in some lanes above the one under test, and give every lane the first
    // one's destinations
    for (int o = 0; o < NUM_LANES; o++) begin
      if (extra_traps && system[10][8+o%8] && owner_slot[o] > owner_slot[trap_owner]) begin
        owner_rec[o].exc_valid = 1'b1;
      end
      if (same_dest) begin
        owner_rec[o].rd  = owner_rec[0].rd;
        owner_rec[o].acc = owner_rec[0].acc;
      end
    end
  end

  // Take the records into the lanes, then set or clear the chosen bit of the pair under test.
  // For a mismatch it is set in the main lane and cleared in the shadow. With the verdict forced
  // clean, every lane first holds one at that bit and the main lane clears it, or every lane
  // holds zero and the main lane sets it, so that each lane's compare at the gate sees both
  // differences. The valid, slot and checked bits move in the pair alone, and a role bit is
  // flipped in one lane instead, because the two roles differ.
  logic flip_set;
  logic [REC_W-1:0] every_set;
  logic [REC_W-1:0] every_clear;

  always_comb begin
    flip_set = pattern_i.kind == CLASS_FLIP_SET;
    every_set = '0;
    every_clear = '0;
    if ((flip_bits & (ROLE_BITS | LANE_BITS)) == '0) begin
      every_set = forced_o ? flip_bits : '0;
      every_clear = flip_set ? flip_bits : '0;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PAIRS; p++) begin
      ck_rec_t main_rec;
      ck_rec_t shadow_rec;
      main_rec = owner_rec[p];
      shadow_rec = owner_rec[unpaired ? p + NUM_PAIRS : p];
      main_rec.slot = active_i[p] ? owner_slot[p] : '0;
      shadow_rec.slot = active_i[p] ? owner_slot[unpaired ? p + NUM_PAIRS : p] : '0;
      main_rec.checked = active_i[p] && !unpaired;
      shadow_rec.checked = active_i[p] && !unpaired;
      main_rec.role = active_i[p] ? ROLE_MAIN : ROLE_IDLE;
      shadow_rec.role = active_i[p] ? (unpaired ? ROLE_MAIN : ROLE_SHADOW) : ROLE_IDLE;
      main_rec = (main_rec | every_set) & ~every_clear;
      shadow_rec = (shadow_rec | every_set) & ~every_clear;
      if (flip_class && pick_o[p]) begin
        if ((ROLE_BITS & flip_bits) != '0) begin
          if (forced_o && !flip_set) begin
            shadow_rec = shadow_rec ^ flip_bits;
          end else begin
            main_rec = main_rec ^ flip_bits;
          end
        end else if (forced_o && !flip_set) begin
          main_rec   = main_rec & ~flip_bits;
          shadow_rec = shadow_rec | flip_bits;
        end else begin
          main_rec   = main_rec | flip_bits;
          shadow_rec = shadow_rec & ~flip_bits;
        end
      end
      test_rec_o[p] = main_rec;
      test_rec_o[p+NUM_PAIRS] = shadow_rec;
    end
  end

  // Change one verdict bit of the pair under test, or the fast verdict
  always_comb begin
    compared_flip_o = '0;
    mismatch_set_o  = '0;
    ck_fail_flip_o  = 1'b0;
    if (pattern_i.kind == CLASS_VERDICT && !loop_flip_o) begin
      unique case (pattern_i.pos)
        POS_W'(0): compared_flip_o = pick_o;
        POS_W'(1): mismatch_set_o = pick_o;
        default:   ck_fail_flip_o = 1'b1;
      endcase
    end
  end

  // Request an interrupt, held back in every second test of the class
  assign irq_valid_o  = pattern_i.kind == CLASS_IRQ;
  assign irq_source_o = irq_id_t'(pattern_i.seed[15:10]);
  assign irq_hold_o   = pattern_i.kind == CLASS_IRQ && pattern_i.pos[0];

  `COR_STATIC_ASSERT(g_lanes_paired, NUM_LANES == 2 * NUM_PAIRS, "self-test: lanes must be paired")
  `COR_STATIC_ASSERT(g_pairs_fit, NUM_PAIRS <= NUM_SLOTS && NUM_PAIRS <= 4,
                     "self-test: every pair needs a slot of its own")
  `COR_STATIC_ASSERT(g_unpaired_fit, SCHEME != SCHEME_PAIRED || NUM_LANES == NUM_SLOTS,
                     "self-test: the unpaired layout needs a slot per lane")

endmodule
