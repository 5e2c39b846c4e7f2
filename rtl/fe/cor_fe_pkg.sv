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
