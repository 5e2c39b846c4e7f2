// Checker self-test types

package cor_selftest_pkg;
  import cor_pkg::*;

  localparam int unsigned REC_W = $bits(ck_rec_t);
  localparam int unsigned POS_W = $clog2(REC_W);
  localparam int unsigned PC_FLIPS = XLEN + SLOT_W;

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

  // Lane of the k-th accumulator write port
  function automatic int unsigned mac_lane(int unsigned k, int unsigned num_pairs);
    return (k < 2) ? k : num_pairs + k - 2;
  endfunction

endpackage
