// Build configuration, paired 8-slot corner

package cor_cfg_pkg;

  localparam int unsigned NUM_SLOTS = 8;
  localparam cor_pkg::scheme_e SCHEME = cor_pkg::SCHEME_PAIRED;
  localparam int unsigned NUM_REGS = 64;
  localparam int unsigned ITCM_BYTES = 512 * 1024;
  localparam int unsigned DTCM_BYTES = 512 * 1024;
  localparam int unsigned PHASE_ENTRIES = 64;

endpackage
