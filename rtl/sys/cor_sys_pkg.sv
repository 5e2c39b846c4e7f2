// System unit types

package cor_sys_pkg;
  import cor_pkg::*;

  // Machine CSR state, held triplicated
  typedef struct packed {
    priv_e  priv;
    priv_e  mpp;
    logic   mie;
    logic   mpie;
    word_t  mtvec;
    word_t  mscratch;
    word_t  mepc;
    word_t  mcause;
    word_t  mtval;
    dword_t mcycle;
    dword_t minstret;
  } csr_state_t;

endpackage
