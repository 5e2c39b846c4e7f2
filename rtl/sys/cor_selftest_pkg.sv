// Checker self-test types

package cor_selftest_pkg;
  import cor_pkg::*;

  localparam int unsigned REC_W = $bits(ck_rec_t);
  localparam int unsigned POS_W = $clog2(REC_W);
  localparam int unsigned PC_FLIPS = XLEN + SLOT_W;
  localparam int unsigned REC_WORDS = (REC_W + XLEN - 1) / XLEN;
  localparam int unsigned GRP_W = $bits(grp_t);

  // Tests per class in one sequence
  localparam int unsigned NUM_SWEEP = 32;
  localparam int unsigned NUM_VERDICT = 3;
  localparam int unsigned LOOP_W = 3 * NUM_LOOPS * XLEN;
  localparam int unsigned NUM_TRAP = 128;
  localparam int unsigned NUM_IRQ = 8;
  localparam int unsigned NUM_COMMIT = 256;

  // Sequence seeds, and the generator and signature polynomials
  localparam word_t SEED_BASE = 32'h5eed_c0de;
  localparam word_t LFSR_TAPS = 32'h8020_0003;
  localparam int unsigned SIG_W = 32;
  localparam logic [SIG_W-1:0] MISR_POLY = 32'h0040_0007;

  // Keys that set the pattern words apart
  localparam word_t GROUP_KEY = 32'h3c3c_a5a5;
  localparam word_t SYSTEM_KEY = 32'h9e37_79b9;
  localparam int unsigned GROUP_LANE = 5;
  localparam int unsigned SYSTEM_LANE = 6;
  localparam int unsigned SYSTEM_WORDS = 12;
  localparam word_t WORD_KEYS[8] = '{
      32'h0000_0000,
      32'hf0f0_0ff0,
      32'h3355_ccaa,
      32'h0f1e_2d3c,
      32'h5a5a_a5a5,
      32'hc3c3_3c3c,
      32'h6969_9696,
      32'h1248_8421
  };

  // Pattern classes, run in this order
  typedef enum logic [2:0] {
    CLASS_FLIP = 3'd0,
    CLASS_FLIP_FORCED = 3'd1,
    CLASS_RESUME_PC = 3'd2,
    CLASS_VERDICT = 3'd3,
    CLASS_TRAP = 3'd4,
    CLASS_IRQ = 3'd5,
    CLASS_COMMIT = 3'd6,
    CLASS_FLIP_SET = 3'd7
  } class_e;

  // Operations that the commit class places, each with its own effect at the gate
  localparam op_e SPECIAL_OPS[8] = '{
      OP_CSRRW, OP_CSRRS, OP_CSRRC, OP_MRET, OP_WFI, OP_FENCE, OP_FENCE_I, OP_LPSETUP
  };

  // What the self-test compares directly, laid out as ST_CAPTURE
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

  // Outputs that go into the signature, one word each. The PC words are taken relative to the
  // test group's bundle PC.
  typedef struct packed {
    logic [3:0] zero;
    logic [3:0] acc_armed;
    logic [7:0] gpr_armed;
    logic [7:0] slot_load;
    logic [7:0] slot_valid;
    word_t commit_pc;
    logic [47:0] mask;
    logic [15:0] flags;
    logic [CSR_W-1:0] csr_waddr;
    logic [CSR_W-1:0] loop_field;
    logic [3:0] instret;
    logic [3:0] loop_flags;
    word_t loop_count;
    word_t next_pc;
    word_t btb_target;
    word_t btb_pc;
    word_t csr_wdata;
    word_t trap_tval;
    word_t trap_epc;
    word_t trap_cause;
  } observe_t;

  localparam int unsigned OBS_WORDS = $bits(observe_t) / XLEN;

  typedef struct packed {
    class_e           kind;
    logic [POS_W-1:0] pos;
    word_t            seed;
  } pattern_t;

  // Lane of the k-th accumulator write port
  function automatic int unsigned mac_lane(int unsigned k, int unsigned num_pairs);
    return (k < 2) ? k : num_pairs + k - 2;
  endfunction

  function automatic word_t rotate_left(word_t value, int unsigned amount);
    return (amount % XLEN == 0) ? value : ((value << (amount % XLEN)) | (value >> (XLEN - amount % XLEN)));
  endfunction

  // Word of a pattern record, from the seed
  function automatic word_t pattern_word(word_t seed, int unsigned word, int unsigned lane);
    return rotate_left(seed, 3 * word + 11 * lane) ^ WORD_KEYS[(word+lane)%8];
  endfunction

  // First seed of the sequence of a pair
  function automatic word_t sequence_seed(logic [1:0] pair);
    return SEED_BASE ^ {6'd0, pair, 24'd0};
  endfunction

  function automatic word_t lfsr_step(word_t seed);
    return {seed[XLEN-2:0], ^(seed & LFSR_TAPS)};
  endfunction

  function automatic int unsigned class_length(class_e kind);
    unique case (kind)
      CLASS_FLIP, CLASS_FLIP_FORCED, CLASS_FLIP_SET: return REC_W;
      CLASS_RESUME_PC: return PC_FLIPS + NUM_SWEEP;
      CLASS_VERDICT: return NUM_VERDICT + LOOP_W;
      CLASS_TRAP: return NUM_TRAP;
      CLASS_IRQ: return NUM_IRQ;
      default: return NUM_COMMIT;
    endcase
  endfunction

  // Fold the observed words into one, each turned by its own amount so that one fault that
  // reaches the same bit of two words does not cancel
  function automatic logic [SIG_W-1:0] fold(observe_t observed);
    logic [OBS_WORDS-1:0][XLEN-1:0] words;
    logic [SIG_W-1:0] folded;
    words  = observed;
    folded = '0;
    for (int unsigned w = 0; w < OBS_WORDS; w++) begin
      folded = folded ^ rotate_left(words[w], 5 * w);
    end
    return folded;
  endfunction

  function automatic logic [SIG_W-1:0] misr_step(logic [SIG_W-1:0] state, logic [SIG_W-1:0] data);
    return {state[SIG_W-2:0], 1'b0} ^ (state[SIG_W-1] ? MISR_POLY : '0) ^ data;
  endfunction

  // Row of the signature table for a build
  function automatic int unsigned build_row(int unsigned num_slots, scheme_e scheme);
    if (scheme == SCHEME_DEDICATED) begin
      return (num_slots == 2) ? 3 : 4;
    end
    return (num_slots == 2) ? 0 : (num_slots == 4) ? 1 : 2;
  endfunction

endpackage
