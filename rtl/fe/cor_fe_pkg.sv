// Fetch bundle type and predecode

package cor_fe_pkg;

  import cor_pkg::*;

  // Bundle offered by fetch to decode
  typedef struct packed {
    word_t                   pc;
    cw32_t [MAX_SLOTS-1:0]   cw;
    logic [MAX_SLOTS-1:0]    is_nop;
    uclass_e [MAX_SLOTS-1:0] uclass;
    pred_t                   pred;
    mode_e                   mode;
    logic                    mode_parity;
    logic                    fetch_fault;
    logic                    flag_parity;
    loop_state_t             loop;
    logic                    loop_back;
    word_t                   loop_target;
  } fe_bundle_t;

  // I-cache geometry: 16 KiB, two ways, 64-byte lines held as two 32-byte entries
  localparam int unsigned IC_WAYS = 2;
  localparam int unsigned IC_SETS = 128;
  localparam int unsigned IC_LINE_SHIFT = 6;
  localparam int unsigned IC_ENTRY_SHIFT = 5;
  localparam int unsigned IC_ENTRY_WORDS = 8;
  localparam int unsigned IC_SET_W = $clog2(IC_SETS);
  localparam int unsigned IC_TAG_LSB = IC_LINE_SHIFT + IC_SET_W;
  localparam int unsigned IC_TAG_W = XLEN - IC_TAG_LSB;

  typedef logic [XLEN-1:IC_LINE_SHIFT] ic_line_t;
  typedef logic [IC_SET_W-1:0] ic_set_t;

  // One entry of a way: eight words and their even parity bits
  typedef struct packed {
    logic [IC_ENTRY_WORDS-1:0]  parity;
    word_t [IC_ENTRY_WORDS-1:0] words;
  } ic_entry_t;

  // Tag of one way with its even parity bit
  typedef struct packed {
    logic parity;
    logic [IC_TAG_W-1:0] tag;
  } ic_tag_t;

  // Compare the whole codeword so that no single flip makes a NOP
  function automatic logic predecode_nop(cw32_t cw);
    return cw == cor_secded_pkg::NOP_CW;
  endfunction

  // Classify a raw word by major opcode and function code
  function automatic uclass_e predecode_class(cw32_t cw);
    logic [6:0] opcode;
    logic [6:0] funct7;

    opcode = cw[6:0];
    funct7 = cw[31:25];
    if (predecode_nop(cw)) begin
      return UC_NOP;
    end

    unique case (opcode)
      OPC_LOAD, OPC_STORE: return UC_MEM;
      OPC_BRANCH, OPC_JAL, OPC_JALR: return UC_CTRL;
      OPC_SYSTEM, OPC_MISC_MEM: return UC_SYS;
      OPC_OP_IMM, OPC_AUIPC, OPC_LUI: return UC_ALU;
      OPC_OP: return (funct7 == 7'b000_0001) ? UC_MUL : UC_ALU;
      OPC_CUSTOM0: return (funct7 == F7_MULQ15 || funct7 == F7_MULQ31) ? UC_MUL : UC_ALU;
      OPC_CUSTOM1: return (funct7 == F7_LPSETUP) ? UC_SYS : UC_MUL;
      default: return UC_BAD;
    endcase
  endfunction

endpackage
