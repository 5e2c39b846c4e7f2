// Build configuration, small build

package cor_cfg_pkg;

  localparam int unsigned NUM_SLOTS = 4;
  localparam cor_pkg::scheme_e SCHEME = cor_pkg::SCHEME_DEDICATED;
  localparam int unsigned NUM_REGS = 32;
  localparam int unsigned ITCM_BYTES = 32 * 1024;
  localparam int unsigned DTCM_BYTES = 64 * 1024;
  localparam int unsigned PHASE_ENTRIES = 8;

endpackage
