// Execution lane types

package cor_ex_pkg;

  import cor_pkg::*;

  // Divider engines per multiply lane
  localparam int unsigned DIV_ENGINES = 2;
  localparam int unsigned DIV_ENGINE_W = $clog2(DIV_ENGINES);

  // Cycles from the start of a divide to its result, the start cycle included
  localparam int unsigned DIV_CYCLES = XLEN + 1;

  typedef logic [DIV_ENGINE_W-1:0] div_engine_t;

  // Add two words and a carry with a Kogge-Stone carry network, carry out on top
  // Synthesis builds a plain add as a ripple chain wherever its own layout estimate shows time,
  // which the EX1 adders behind the operand bypass do not have.
  function automatic logic [XLEN:0] prefix_add(word_t x, word_t y, logic carry_in);
    logic [XLEN:0] generate_bits;
    logic [XLEN:0] propagate_bits;
    generate_bits  = {x & y, carry_in};
    propagate_bits = {x ^ y, 1'b0};
    for (int span = 1; span <= XLEN; span = 2 * span) begin
      for (int position = XLEN; position >= span; position--) begin
        generate_bits[position] = generate_bits[position]
            | (propagate_bits[position] & generate_bits[position-span]);
        propagate_bits[position] = propagate_bits[position] & propagate_bits[position-span];
      end
    end
    return {generate_bits[XLEN], (x ^ y) ^ generate_bits[XLEN-1:0]};
  endfunction

  typedef enum logic [1:0] {
    DIV_IDLE = 2'd0,
    DIV_BUSY = 2'd1,
    DIV_DONE = 2'd2
  } div_state_e;

  // Kept divide, every word in SECDED form. The first word holds the slot address with the
  // operation in its two low bits, which are zero in a word-aligned address.
  typedef struct packed {
    cw32_t where_cw;
    cw32_t a_cw;
    cw32_t b_cw;
  } div_tag_t;

  typedef struct packed {
    div_tag_t tag;
    cw32_t    result_cw;
  } div_keep_t;

  // Divider state that a lane shows the partner lane of its pair
  typedef struct packed {
    logic [DIV_ENGINES-1:0]            owned;
    logic [DIV_ENGINES-1:0]            done;
    logic [DIV_ENGINES-1:0][XLEN-1:0]  result;
    div_tag_t [DIV_ENGINES-1:0]        tag;
    div_keep_t [DIV_ENGINES-1:0]       keep;
    logic [DIV_ENGINES-1:0]            keep_usable;
  } div_peer_t;

  // Lane record in EX2
  typedef struct packed {
    role_e            role;
    slot_t            slot;
    logic             checked;
    grp_t             grp;
    op_e              op;
    word_t            result;
    logic             ready;
    reg_t             rd;
    logic             rd_we;
    acc_t             acc;
    logic             acc_re;
    logic             acc_we;
    logic             ld_en;
    logic             st_en;
    logic             sign_ext;
    word_t            mem_addr;
    mem_size_e        mem_size;
    word_t            st_data;
    logic [3:0]       st_strb;
    logic             br_taken;
    word_t            br_target;
    logic             csr_we;
    logic [CSR_W-1:0] csr;
    word_t            csr_wdata;
    logic             exc_valid;
    exc_e             exc_cause;
    word_t            exc_tval;
    logic             ecc_err;
    logic             ecc_fatal;
  } lane_ex2_t;

  // Results an EX2 group takes in its first cycle, kept while it waits
  typedef struct packed {
    word_t  result;
    dword_t acc_result;
    logic   ecc_err;
    logic   exc_valid;
    exc_e   exc_cause;
    word_t  exc_tval;
  } ex2_capture_t;

  // Operation code of a divide in the tag
  function automatic logic [1:0] div_kind(op_e op);
    unique case (op)
      OP_DIV:  return 2'd0;
      OP_DIVU: return 2'd1;
      OP_REM:  return 2'd2;
      default: return 2'd3;
    endcase
  endfunction

  function automatic op_e div_op(logic [1:0] kind);
    unique case (kind)
      2'd0:    return OP_DIV;
      2'd1:    return OP_DIVU;
      2'd2:    return OP_REM;
      default: return OP_REMU;
    endcase
  endfunction

endpackage
