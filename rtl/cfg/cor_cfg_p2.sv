// Build configuration, paired 2-slot corner

package cor_cfg_pkg;

  localparam int unsigned NUM_SLOTS = 2;
  localparam cor_pkg::scheme_e SCHEME = cor_pkg::SCHEME_PAIRED;
  localparam int unsigned NUM_REGS = 32;
  localparam int unsigned ITCM_BYTES = 16 * 1024;
  localparam int unsigned DTCM_BYTES = 16 * 1024;
  localparam int unsigned PHASE_ENTRIES = 8;

endpackage
