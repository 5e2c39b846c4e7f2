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
  } csr_state_t;

  // Interrupt controller registers, held triplicated
  typedef struct packed {
    logic [NUM_IRQS-1:0]  enable;
    logic [NUM_IRQS-1:0]  trigger_edge;
    logic [NUM_IRQS-1:0]  edge_pending;
    prio_t [NUM_IRQS-1:0] prio;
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

endpackage
/* verilator lint_on UNUSEDPARAM */
