// Build configuration, large build

package cor_cfg_pkg;

  localparam int unsigned NUM_SLOTS = 8;
  localparam cor_pkg::scheme_e SCHEME = cor_pkg::SCHEME_PAIRED;
  localparam int unsigned NUM_REGS = 64;
  localparam int unsigned ITCM_BYTES = 128 * 1024;
  localparam int unsigned DTCM_BYTES = 256 * 1024;
  localparam int unsigned PHASE_ENTRIES = 64;

endpackage
