// System unit types

// A shared package declares constants that no single build uses in full.
/* verilator lint_off UNUSEDPARAM */
package cor_sys_pkg;
  import cor_pkg::*;

  // Interrupt sources and priorities
  localparam int unsigned PRIO_W = 4;
  localparam int unsigned IRQ_ID_W = $clog2(NUM_IRQS);

  typedef logic [PRIO_W-1:0] prio_t;
  typedef logic [IRQ_ID_W-1:0] irq_id_t;

  // CSRs of the system units
  localparam logic [CSR_W-1:0] CSR_MINTLEVEL = 12'h7c0;
  localparam logic [CSR_W-1:0] CSR_MPUBASE0 = 12'h7d0;
  localparam logic [CSR_W-1:0] CSR_MPULIMIT0 = 12'h7d8;
  localparam logic [CSR_W-1:0] CSR_MPUCFG0 = 12'h7e0;
  localparam logic [CSR_W-1:0] CSR_MPUCFG1 = 12'h7e1;

  // Hardware-loop CSRs, one address per loop
  localparam logic [CSR_W-1:0] CSR_LPSTART0 = 12'h7c4;
  localparam logic [CSR_W-1:0] CSR_LPEND0 = 12'h7c6;
  localparam logic [CSR_W-1:0] CSR_LPCOUNT0 = 12'h7c8;

  // LPSETUP passes the loop and the body length to WB in the CSR field
  localparam int unsigned LOOP_IMM_W = 6;
  localparam int unsigned LOOP_SEL_BIT = LOOP_IMM_W;

  // Committed hardware-loop registers, held triplicated
  typedef struct packed {
    word_t [NUM_LOOPS-1:0] start;
    word_t [NUM_LOOPS-1:0] last;
    word_t [NUM_LOOPS-1:0] count;
  } loop_regs_t;

  // Outcome of a bundle at the end of a loop body
  typedef struct packed {
    logic [NUM_LOOPS-1:0] counted;
    logic back;
    word_t target;
  } loop_step_t;

  // Count down the loops that end on this bundle. Loop 0 is checked first, so it is the inner
  // loop where both end on one bundle, and a count of 0 or 1 runs the body once.
  function automatic loop_step_t loop_step(word_t bundle_pc, word_t [NUM_LOOPS-1:0] count,
                                           word_t [NUM_LOOPS-1:0] start,
                                           word_t [NUM_LOOPS-1:0] last);
    loop_step_t step;
    step = '0;
    for (int unsigned i = 0; i < NUM_LOOPS; i++) begin
      if (!step.back && bundle_pc == last[i] && count[i] != '0) begin
        step.counted[i] = 1'b1;
        if (count[i] != word_t'(1)) begin
          step.back   = 1'b1;
          step.target = start[i];
        end
      end
    end
    return step;
  endfunction

  // Debug register offsets
  localparam int unsigned NUM_BPS = 4;
  localparam logic [11:0] DBG_CTRL = 12'h000;
  localparam logic [11:0] DBG_STATUS = 12'h004;
  localparam logic [11:0] DBG_PC = 12'h008;
  localparam logic [11:0] DBG_BP0 = 12'h010;
  localparam logic [11:0] DBG_CMD = 12'h020;
  localparam logic [11:0] DBG_DATA0 = 12'h024;
  localparam logic [11:0] DBG_DATA1 = 12'h028;

  // Halt causes as DBG_STATUS reports them
  typedef enum logic [3:0] {
    HALT_NONE    = 4'd0,
    HALT_REQUEST = 4'd1,
    HALT_STEP    = 4'd2,
    HALT_BREAK   = 4'd3,
    HALT_EBREAK  = 4'd4,
    HALT_RESET   = 4'd5
  } halt_cause_e;

  // Register command spaces
  typedef enum logic [1:0] {
    SPACE_GPR  = 2'd0,
    SPACE_ACC  = 2'd1,
    SPACE_CSR  = 2'd2,
    SPACE_NONE = 2'd3
  } dbg_space_e;

  // Register command to the core
  typedef struct packed {
    dbg_space_e       space;
    logic [CSR_W-1:0] index;
    logic             write;
    dword_t           data;
  } dbg_cmd_t;

  // Debug state, held triplicated
  typedef struct packed {
    logic                         halted;
    halt_cause_e                  cause;
    logic                         halt_on_reset;
    logic                         ebreak_en;
    logic                         halt_pending;
    logic                         reset_pending;
    logic                         step_pending;
    logic                         stepped;
    logic                         skip_break;
    logic [NUM_BPS-1:0]           bp_en;
    logic [NUM_BPS-1:0][XLEN-3:0] bp_addr;
    logic                         busy;
    logic                         error;
    dbg_cmd_t                     cmd;
  } dbg_state_t;

  // Retired operations of one commit
  localparam int unsigned INSTRET_W = $clog2(MAX_SLOTS + 1);

  // Machine CSR state, held triplicated
  typedef struct packed {
    priv_e  priv;
    priv_e  mpp;
    logic   mie;
    logic   meie;
    prio_t  level;
    prio_t  level_saved;
    logic   mpie;
    word_t  mtvec;
    word_t  mscratch;
    word_t  mepc;
    word_t  mcause;
    word_t  mtval;
    dword_t mcycle;
    dword_t minstret;
    logic [INSTRET_W-1:0] bundle_ops;
  } csr_state_t;

  // Interrupt controller registers, held triplicated
  typedef struct packed {
    logic [NUM_IRQS-1:0]  enable;
    logic [NUM_IRQS-1:0]  trigger_edge;
    logic [NUM_IRQS-1:0]  edge_pending;
    prio_t [NUM_IRQS-1:0] prio;
    logic                 bus_err;
  } irq_cfg_t;

  // Candidate of the priority select
  typedef struct packed {
    logic    valid;
    prio_t   prio;
    irq_id_t source;
  } irq_cand_t;

  // Memory protection regions
  localparam int unsigned NUM_REGIONS = 8;
  localparam int unsigned WADDR_W = XLEN - 2;

  typedef struct packed {
    logic lock;
    logic user;
    logic execute;
    logic write;
    logic read;
  } mpu_perm_t;

  typedef struct packed {
    logic [WADDR_W-1:0] base;
    logic [WADDR_W-1:0] limit;
    mpu_perm_t          perm;
  } mpu_region_t;

  typedef enum logic [1:0] {
    ACCESS_FETCH = 2'd0,
    ACCESS_LOAD  = 2'd1,
    ACCESS_STORE = 2'd2
  } access_e;

  // Commit events of the CSR state, registered at WB and applied in the next cycle. The writes
  // whose effect fetch must see in that next cycle also carry their target one-hot.
  localparam int unsigned NUM_MPU_CFG = 2;

  // A trap cause is an exception code or 16 plus an interrupt source, so it needs seven code
  // bits beside the interrupt bit
  localparam int unsigned TRAP_CODE_W = 7;

  typedef struct packed {
    logic                   we;
    logic [CSR_W-1:0]       addr;
    word_t                  data;
    logic [NUM_LOOPS-1:0]   start_we;
    logic [NUM_LOOPS-1:0]   last_we;
    logic [NUM_LOOPS-1:0]   count_we;
    logic [NUM_REGIONS-1:0] base_we;
    logic [NUM_REGIONS-1:0] limit_we;
    logic [NUM_MPU_CFG-1:0] perm_we;
    logic                   trap;
    logic                   cause_irq;
    logic [TRAP_CODE_W-1:0] cause_code;
    word_t                  epc;
    word_t                  tval;
    logic                   irq_take;
    prio_t                  irq_prio;
    logic                   mret;
    logic [INSTRET_W-1:0]   instret;
    logic                   bundle_done;
  } csr_event_t;

endpackage
/* verilator lint_on UNUSEDPARAM */
