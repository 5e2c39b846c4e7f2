// Coriander-DSP shared types

// A shared package declares constants that no single build uses in full.
/* verilator lint_off UNUSEDPARAM */
package cor_pkg;

  // Widths fixed at the largest legal build
  localparam int unsigned XLEN = 32;
  localparam int unsigned MAX_SLOTS = 8;
  localparam int unsigned MAX_LANES = 8;
  localparam int unsigned MAX_PAIRS = 4;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned LANE_W = 3;
  localparam int unsigned PAIR_W = 2;
  localparam int unsigned REG_W = 6;
  localparam int unsigned NUM_ACCS = 4;
  localparam int unsigned ACC_W = 2;
  localparam int unsigned CSR_W = 12;
  localparam int unsigned CAUSE_W = 5;
  localparam int unsigned NUM_MEM_PORTS = 2;
  localparam int unsigned NUM_IRQS = 64;

  // SECDED codeword widths
  localparam int unsigned CW32_W = 39;
  localparam int unsigned CW64_W = 72;
  localparam int unsigned CHK32_W = 7;
  localparam int unsigned CHK64_W = 8;

  typedef logic [XLEN-1:0] word_t;
  typedef logic [63:0] dword_t;
  typedef logic [CW32_W-1:0] cw32_t;
  typedef logic [CW64_W-1:0] cw64_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [REG_W-1:0] reg_t;
  typedef logic [ACC_W-1:0] acc_t;

  // Address map
  localparam word_t ITCM_BASE = 32'h0000_0000;
  localparam word_t DTCM_BASE = 32'h0010_0000;
  localparam word_t LRW_BASE = 32'h0020_0000;
  localparam int unsigned TCM_APERTURE_BITS = 20;
  localparam int unsigned LRW_APERTURE_BITS = 16;

  typedef enum logic [1:0] {
    REGION_ITCM,
    REGION_DTCM,
    REGION_LRW,
    REGION_DEVICE
  } region_e;

  // Build options
  typedef enum logic {
    SCHEME_PAIRED,
    SCHEME_DEDICATED
  } scheme_e;

  typedef enum logic [1:0] {
    MODE_OFF = 2'd0,
    MODE_OPPORTUNISTIC = 2'd1,
    MODE_MANDATORY = 2'd2
  } mode_e;

  typedef enum logic [1:0] {
    ROLE_IDLE   = 2'd0,
    ROLE_MAIN   = 2'd1,
    ROLE_SHADOW = 2'd2
  } role_e;

  // Major opcodes
  localparam logic [6:0] OPC_LOAD = 7'h03;
  localparam logic [6:0] OPC_CUSTOM0 = 7'h0b;
  localparam logic [6:0] OPC_MISC_MEM = 7'h0f;
  localparam logic [6:0] OPC_OP_IMM = 7'h13;
  localparam logic [6:0] OPC_AUIPC = 7'h17;
  localparam logic [6:0] OPC_STORE = 7'h23;
  localparam logic [6:0] OPC_CUSTOM1 = 7'h2b;
  localparam logic [6:0] OPC_OP = 7'h33;
  localparam logic [6:0] OPC_LUI = 7'h37;
  localparam logic [6:0] OPC_BRANCH = 7'h63;
  localparam logic [6:0] OPC_JALR = 7'h67;
  localparam logic [6:0] OPC_JAL = 7'h6f;
  localparam logic [6:0] OPC_SYSTEM = 7'h73;

  localparam word_t NOP_WORD = 32'h0000_0013;

  // DSP function codes, custom-0
  localparam logic [6:0] F7_SADD = 7'h00;
  localparam logic [6:0] F7_SSUB = 7'h01;
  localparam logic [6:0] F7_SNEG = 7'h02;
  localparam logic [6:0] F7_SABS = 7'h03;
  localparam logic [6:0] F7_SSLL = 7'h04;
  localparam logic [6:0] F7_SSLLI = 7'h05;
  localparam logic [6:0] F7_MIN = 7'h06;
  localparam logic [6:0] F7_MAX = 7'h07;
  localparam logic [6:0] F7_MINU = 7'h08;
  localparam logic [6:0] F7_MAXU = 7'h09;
  localparam logic [6:0] F7_CLIP = 7'h0a;
  localparam logic [6:0] F7_CLS = 7'h0b;
  localparam logic [6:0] F7_MOV = 7'h0c;
  localparam logic [6:0] F7_MULQ15 = 7'h10;
  localparam logic [6:0] F7_MULQ31 = 7'h11;

  // DSP function codes, custom-1
  localparam logic [6:0] F7_MAC = 7'h00;
  localparam logic [6:0] F7_MSU = 7'h01;
  localparam logic [6:0] F7_MACS = 7'h02;
  localparam logic [6:0] F7_MSUS = 7'h03;
  localparam logic [6:0] F7_ACCRD = 7'h08;
  localparam logic [6:0] F7_ACCRDL = 7'h09;
  localparam logic [6:0] F7_ACCRDH = 7'h0a;
  localparam logic [6:0] F7_ACCWR = 7'h0c;
  localparam logic [6:0] F7_ACCCLR = 7'h0d;
  localparam logic [6:0] F7_LPSETUP = 7'h10;

  // Unit class, predecoded in F2 for the bundle rules
  typedef enum logic [2:0] {
    UC_NOP  = 3'd0,
    UC_ALU  = 3'd1,
    UC_MEM  = 3'd2,
    UC_MUL  = 3'd3,
    UC_CTRL = 3'd4,
    UC_SYS  = 3'd5,
    UC_BAD  = 3'd6
  } uclass_e;

  // Functional unit of a decoded operation
  typedef enum logic [2:0] {
    FU_NONE = 3'd0,
    FU_ALU = 3'd1,
    FU_DSP = 3'd2,
    FU_BRANCH = 3'd3,
    FU_MEM = 3'd4,
    FU_MUL = 3'd5,
    FU_DIV = 3'd6,
    FU_SYS = 3'd7
  } fu_e;

  // Operations, one flat list across the units
  typedef enum logic [6:0] {
    OP_NONE,
    // ALU
    OP_ADD,
    OP_SUB,
    OP_SLL,
    OP_SLT,
    OP_SLTU,
    OP_XOR,
    OP_SRL,
    OP_SRA,
    OP_OR,
    OP_AND,
    OP_LUI,
    OP_AUIPC,
    // DSP saturating unit
    OP_SADD,
    OP_SSUB,
    OP_SNEG,
    OP_SABS,
    OP_SSLL,
    OP_MIN,
    OP_MAX,
    OP_MINU,
    OP_MAXU,
    OP_CLIP,
    OP_CLS,
    OP_MOV,
    // Branch unit
    OP_BEQ,
    OP_BNE,
    OP_BLT,
    OP_BGE,
    OP_BLTU,
    OP_BGEU,
    OP_JAL,
    OP_JALR,
    // Memory
    OP_LB,
    OP_LH,
    OP_LW,
    OP_LBU,
    OP_LHU,
    OP_SB,
    OP_SH,
    OP_SW,
    // Multiply-accumulate unit
    OP_MUL,
    OP_MULH,
    OP_MULHSU,
    OP_MULHU,
    OP_MULQ15,
    OP_MULQ31,
    OP_MAC,
    OP_MSU,
    OP_MACS,
    OP_MSUS,
    OP_ACCRD,
    OP_ACCRDL,
    OP_ACCRDH,
    OP_ACCWR,
    OP_ACCCLR,
    // Divider
    OP_DIV,
    OP_DIVU,
    OP_REM,
    OP_REMU,
    // System
    OP_CSRRW,
    OP_CSRRS,
    OP_CSRRC,
    OP_ECALL,
    OP_EBREAK,
    OP_MRET,
    OP_WFI,
    OP_FENCE,
    OP_FENCE_I,
    OP_LPSETUP
  } op_e;

  typedef enum logic [1:0] {
    SIZE_B = 2'd0,
    SIZE_H = 2'd1,
    SIZE_W = 2'd2
  } mem_size_e;

  // Exception causes (mcause, interrupt bit clear)
  typedef enum logic [CAUSE_W-1:0] {
    EXC_INSTR_MISALIGNED = 5'd0,
    EXC_INSTR_ACCESS = 5'd1,
    EXC_ILLEGAL = 5'd2,
    EXC_BREAKPOINT = 5'd3,
    EXC_LOAD_MISALIGNED = 5'd4,
    EXC_LOAD_ACCESS = 5'd5,
    EXC_STORE_MISALIGNED = 5'd6,
    EXC_STORE_ACCESS = 5'd7,
    EXC_ECALL_U = 5'd8,
    EXC_ECALL_M = 5'd11,
    EXC_MACHINE_CHECK = 5'd24,
    // Internal: an uncorrectable DTCM read, which always carries its lane's ECC flag as well.
    // The commit gate withholds its group once and reports a load access fault on the replay.
    EXC_LOAD_UNCORR = 5'd30,
    // Internal: a device load that must wait for the slots before it to commit. It never
    // reaches mcause, because the commit gate resumes at the load's slot instead of trapping.
    EXC_DEVICE_RETRY = 5'd31
  } exc_e;

  // Why the commit gate withheld a group
  typedef enum logic [2:0] {
    WH_NONE = 3'd0,
    WH_MISMATCH = 3'd1,
    WH_ECC = 3'd2,
    WH_CONTROL = 3'd3,
    WH_RESUME_PC = 3'd4
  } withhold_e;

  // Machine CSR addresses
  localparam logic [CSR_W-1:0] CSR_MSTATUS = 12'h300;
  localparam logic [CSR_W-1:0] CSR_MISA = 12'h301;
  localparam logic [CSR_W-1:0] CSR_MIE = 12'h304;
  localparam logic [CSR_W-1:0] CSR_MTVEC = 12'h305;
  localparam logic [CSR_W-1:0] CSR_MSCRATCH = 12'h340;
  localparam logic [CSR_W-1:0] CSR_MEPC = 12'h341;
  localparam logic [CSR_W-1:0] CSR_MCAUSE = 12'h342;
  localparam logic [CSR_W-1:0] CSR_MTVAL = 12'h343;
  localparam logic [CSR_W-1:0] CSR_MIP = 12'h344;
  localparam logic [CSR_W-1:0] CSR_MCYCLE = 12'hb00;
  localparam logic [CSR_W-1:0] CSR_MINSTRET = 12'hb02;
  localparam logic [CSR_W-1:0] CSR_MCYCLEH = 12'hb80;
  localparam logic [CSR_W-1:0] CSR_MINSTRETH = 12'hb82;
  localparam logic [CSR_W-1:0] CSR_MVENDORID = 12'hf11;
  localparam logic [CSR_W-1:0] CSR_MARCHID = 12'hf12;
  localparam logic [CSR_W-1:0] CSR_MIMPID = 12'hf13;
  localparam logic [CSR_W-1:0] CSR_MHARTID = 12'hf14;

  // Operation after decode
  typedef struct packed {
    logic illegal;
    fu_e fu;
    op_e op;
    reg_t rd;
    logic rd_we;
    reg_t rs1;
    logic rs1_re;
    reg_t rs2;
    logic rs2_re;
    acc_t acc;
    logic acc_re;
    logic acc_we;
    logic b_imm;
    word_t imm;
    logic [CSR_W-1:0] csr;
    logic csr_imm;
  } dec_t;

  // Privilege levels
  typedef enum logic {
    PRIV_U = 1'b0,
    PRIV_M = 1'b1
  } priv_e;

  // Hardware-loop state that fetch speculates on and every group carries
  localparam int unsigned NUM_LOOPS = 2;

  // The counts are those before the bundle, and counted marks each loop that the bundle
  // counts down when it falls through
  typedef struct packed {
    logic [NUM_LOOPS-1:0]  counted;
    word_t [NUM_LOOPS-1:0] count;
  } loop_state_t;

  // Group record, one copy per steering side
  typedef struct packed {
    word_t bundle_pc;
    slot_t first_slot;
    slot_t last_slot;
    word_t next_pc;
    mode_e mode;
    logic [MAX_PAIRS-1:0] req_pairs;
    logic split;
    logic second;
    logic bundle_end;
    loop_state_t loop;
  } grp_t;

  // Branch prediction carried from fetch
  typedef struct packed {
    logic  taken;
    word_t target;
  } pred_t;

  // Lane record from D into RR
  typedef struct packed {
    logic  valid;
    role_e role;
    slot_t slot;
    logic  checked;
    grp_t  grp;
    dec_t  dec;
    pred_t pred;
    logic  ifetch_ecc;
    logic  exc_valid;
    exc_e  exc_cause;
    word_t exc_tval;
    logic  serialize;
    logic  rd_last;
    logic  acc_last;
  } lane_rec_t;

  // Branch parts computed in RR from the lane record
  // The next PC that fetch predicted, a direct branch's target and whether each of the two
  // possible outcomes agrees with the prediction, so that EX1 only picks one of them.
  typedef struct packed {
    word_t predicted;
    word_t target;
    logic target_misaligned;
    logic target_agrees;
    logic fall_agrees;
  } br_pre_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic br_pre_t branch_pre(lane_rec_t rec);
    br_pre_t pre;
    word_t slot_pc;
    slot_pc = rec.grp.bundle_pc + {{(XLEN - SLOT_W - 2) {1'b0}}, rec.slot, 2'b00};
    pre.predicted = rec.pred.taken ? rec.pred.target : rec.grp.next_pc;
    pre.target = slot_pc + rec.dec.imm;
    pre.target_misaligned = pre.target[1:0] != 2'b00;
    pre.target_agrees = pre.target == pre.predicted;
    pre.fall_agrees = rec.grp.next_pc == pre.predicted;
    return pre;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Result of a lane as the checker sees it in CK
  typedef struct packed {
    logic valid;
    role_e role;
    slot_t slot;
    logic checked;
    grp_t grp;
    op_e op;
    word_t result;
    reg_t rd;
    logic rd_we;
    dword_t acc_result;
    acc_t acc;
    logic acc_we;
    logic ld_en;
    logic st_en;
    word_t mem_addr;
    mem_size_e mem_size;
    word_t st_data;
    logic [3:0] st_strb;
    logic br_taken;
    word_t br_target;
    logic csr_we;
    logic [CSR_W-1:0] csr;
    word_t csr_wdata;
    logic exc_valid;
    exc_e exc_cause;
    word_t exc_tval;
    logic ecc_err;
    logic ecc_fatal;
  } ck_rec_t;

  // Fields the checker compares, one mask bit each
  typedef enum logic [3:0] {
    FLD_VALID = 4'd0,
    FLD_SLOT = 4'd1,
    FLD_GROUP = 4'd2,
    FLD_RESULT = 4'd3,
    FLD_DEST = 4'd4,
    FLD_ACC = 4'd5,
    FLD_MEM_EN = 4'd6,
    FLD_MEM_ADDR = 4'd7,
    FLD_ST_DATA = 4'd8,
    FLD_BRANCH = 4'd9,
    FLD_CSR = 4'd10,
    FLD_EXC = 4'd11
  } field_e;

  localparam int unsigned NUM_FIELDS = 12;
  typedef logic [NUM_FIELDS-1:0] field_mask_t;

  // Lane record in WB, results SECDED encoded in CK
  typedef struct packed {
    logic valid;
    role_e role;
    slot_t slot;
    logic checked;
    grp_t grp;
    op_e op;
    cw32_t result_cw;
    reg_t rd;
    logic rd_we;
    cw64_t acc_cw;
    acc_t acc;
    logic acc_we;
    logic ld_en;
    logic st_en;
    word_t mem_addr;
    mem_size_e mem_size;
    logic br_taken;
    word_t br_target;
    logic csr_we;
    logic [CSR_W-1:0] csr;
    word_t csr_wdata;
    logic exc_valid;
    exc_e exc_cause;
    word_t exc_tval;
    logic ecc_err;
    logic ecc_fatal;
  } wb_rec_t;

  // Result view used by the bypass network, one per lane and stage
  typedef struct packed {
    logic  valid;
    role_e role;
    slot_t slot;
    logic  checked;
    reg_t  rd;
    logic  rd_we;
    logic  ready;
    word_t data;
  } fwd_t;

  typedef struct packed {
    logic   valid;
    role_e  role;
    slot_t  slot;
    logic   checked;
    acc_t   acc;
    logic   acc_we;
    dword_t data;
  } acc_fwd_t;

  // Bypass writers that a lane of one side may take a result from
  function automatic logic bypass_side(logic shadow_side, role_e role, logic checked);
    return shadow_side ? (role == ROLE_SHADOW || (role == ROLE_MAIN && !checked))
                       : role == ROLE_MAIN;
  endfunction

  // Match the marked writer of a register or an accumulator
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic bypass_gpr_writer(fwd_t view, logic last, reg_t rs, logic shadow_side);
    return view.valid && view.rd_we && last && view.rd == rs && rs != '0
           && bypass_side(shadow_side, view.role, view.checked);
  endfunction

  function automatic logic bypass_acc_writer(acc_fwd_t view, logic last, acc_t acc,
                                             logic shadow_side);
    return view.valid && view.acc_we && last && view.acc == acc
           && bypass_side(shadow_side, view.role, view.checked);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Source registers of a lane's group in D, for the RR bypass selects
  typedef struct packed {
    reg_t rs1;
    reg_t rs2;
    acc_t acc;
  } src_regs_t;

  // Memory request from a main lane in EX1
  typedef struct packed {
    logic valid;
    logic load;
    logic store;
    mem_size_e size;
    logic sign_ext;
    word_t addr;
    word_t st_data;
    slot_t slot;
  } mem_req_t;

  // Load data returned in EX2 to both lanes of a pair
  typedef struct packed {
    logic  valid;
    cw32_t bank_cw;
    word_t word;
    logic  fwd_err;
    logic  exc_valid;
    exc_e  exc_cause;
  } mem_rsp_t;

  // Register-file write port
  // armed is the enable without the group's commit decision. Every armed port of a committing
  // group is enabled, so the files pick rows and data from armed and take only the write strobe
  // from en.
  typedef struct packed {
    logic  en;
    logic  armed;
    reg_t  addr;
    cw32_t data;
  } gpr_wr_t;

  typedef struct packed {
    logic  en;
    logic  armed;
    acc_t  addr;
    cw64_t data;
  } acc_wr_t;

  // Commit record, one per slot, as the testbench traces it
  typedef struct packed {
    logic valid;
    reg_t rd;
    logic rd_we;
    word_t rd_data;
    acc_t acc;
    logic acc_we;
    dword_t acc_data;
    logic ld_en;
    logic st_en;
    word_t mem_addr;
    word_t st_data;
    logic [3:0] st_strb;
  } commit_slot_t;

  typedef struct packed {
    logic valid;
    word_t bundle_pc;
    commit_slot_t [MAX_SLOTS-1:0] slot;
    logic trap;
    logic [XLEN-1:0] cause;
    word_t epc;
    word_t tval;
    word_t next_pc;
  } commit_t;

  // Events the testbench observes beside the commit record
  typedef struct packed {
    commit_t commit;
    logic mismatch;
    logic withhold;
    withhold_e withhold_cause;
    logic [MAX_PAIRS-1:0] mismatch_pairs;
    logic split_issue;
    logic irq_taken;
    logic [5:0] irq_source;
    logic halted;
    priv_e priv;
    logic [MAX_PAIRS-1:0] faulty_pairs;
    logic fatal;
  } trace_t;

  // Configuration register access, one request per register target. Read data and the
  // error are answered combinationally from the address in the setup phase. A write is held in
  // a register from its setup phase or from the window queue, and its address, data and strobes
  // come from that register. Commit marks the cycle in which it takes effect.
  localparam int unsigned NUM_REG_TARGETS = 4;
  localparam int unsigned REG_ADDR_W = 12;

  typedef enum logic [1:0] {
    RT_PHASE = 2'd0,
    RT_IRQ = 2'd1,
    RT_SAFETY = 2'd2,
    RT_SELFTEST = 2'd3
  } reg_target_e;

  typedef struct packed {
    logic sel;
    logic write;
    logic commit;
    logic [REG_ADDR_W-1:0] addr;
    logic [REG_ADDR_W-1:0] waddr;
    word_t wdata;
    logic [3:0] strb;
  } reg_req_t;

  typedef struct packed {
    word_t rdata;
    logic  err;
  } reg_rsp_t;

  // Causes of a safety syndrome, as the safety manager records them
  typedef enum logic [3:0] {
    SYN_NONE = 4'd0,
    SYN_MISMATCH = 4'd1,
    SYN_ECC_CORR = 4'd2,
    SYN_CONTROL = 4'd3,
    SYN_RESUME_PC = 4'd4,
    SYN_ECC_UNCORR = 4'd5,
    SYN_BUS_WRITE = 4'd6,
    SYN_SELFTEST = 4'd7,
    SYN_PHASE_PARITY = 4'd8,
    SYN_FETCH_FLAG = 4'd9
  } syn_cause_e;

  typedef struct packed {
    logic valid;
    syn_cause_e cause;
    logic [PAIR_W-1:0] pair;
    field_mask_t mask;
    word_t pc;
  } syndrome_t;

  // Events from the core to the safety manager, one cycle each
  typedef struct packed {
    syndrome_t syndrome;
    logic [MAX_PAIRS-1:0] mismatch;
    logic replay;
    logic gpr_corr;
    logic gpr_uncorr;
    logic acc_corr;
    logic acc_uncorr;
    logic itcm_corr;
    logic itcm_uncorr;
    logic dtcm_corr;
    logic dtcm_uncorr;
    logic icache_parity;
    logic pair_faulty;
    logic selftest_fail;
    logic bus_write_err;
    word_t bus_write_addr;
    logic phase_parity;
  } safety_ev_t;

  // Helpers
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic region_e addr_region(word_t addr);
    if (addr[XLEN-1:TCM_APERTURE_BITS] == ITCM_BASE[XLEN-1:TCM_APERTURE_BITS]) begin
      return REGION_ITCM;
    end
    if (addr[XLEN-1:TCM_APERTURE_BITS] == DTCM_BASE[XLEN-1:TCM_APERTURE_BITS]) begin
      return REGION_DTCM;
    end
    if (addr[XLEN-1:LRW_APERTURE_BITS] == LRW_BASE[XLEN-1:LRW_APERTURE_BITS]) begin
      return REGION_LRW;
    end
    return REGION_DEVICE;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [3:0] size_strb(mem_size_e size, logic [1:0] offset);
    unique case (size)
      SIZE_B:  return 4'b0001 << offset;
      SIZE_H:  return 4'b0011 << {offset[1], 1'b0};
      default: return 4'b1111;
    endcase
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
