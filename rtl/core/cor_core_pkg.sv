// Core block buses

package cor_core_pkg;
  import cor_pkg::*;

  // CSR read of the EX1 group
  typedef struct packed {
    logic             rd;
    logic [CSR_W-1:0] addr;
    logic             will_write;
    logic             debug;
  } csr_rd_t;

  // CSR write at commit
  typedef struct packed {
    logic             we;
    logic [CSR_W-1:0] addr;
    word_t            data;
  } csr_wr_t;

  // Trap taken at commit
  typedef struct packed {
    logic            valid;
    logic [XLEN-1:0] cause;
    word_t           epc;
    word_t           tval;
  } trap_t;

  // Committed LPSETUP
  typedef struct packed {
    logic             valid;
    logic [CSR_W-1:0] field;
    word_t            count;
  } loop_setup_t;

  // Branch predictor update at commit
  typedef struct packed {
    logic  valid;
    word_t pc;
    logic  taken;
    word_t target;
  } btb_upd_t;

endpackage
