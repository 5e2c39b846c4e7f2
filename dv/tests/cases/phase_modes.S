/* Every change of checking mode at a region boundary, falling through */

#include "bundle.h"

  /* Four bundles with a busy upper slot, NOP shadows and a busy last slot */
  .macro region_work acc, step
  bundle
  addi \acc, \acc, \step
  slot HALF_SLOT
  xori t0, s9, \step
  endb
  op1 add t1, t0, \acc
  bundle
  xor t2, t1, s9
  last
  add t3, \acc, t0
  endb
  bundle
  add s10, s10, t2
  last
  add s11, s11, t3
  endb
  .endm

  .text
  .globl test_main
test_main:
  bundle
  addi s0, x0, 0
  addi s9, x0, 0x5a
  endb
  bundle
  addi s10, x0, 0
  addi s11, x0, 0
  endb
  opl j region_off_a

  /*
   * The regions sit at fixed addresses for the configuration file: off at
   * 0x2000, opportunistic at 0x2200, mandatory at 0x2400, off at 0x2600,
   * mandatory at 0x2800, opportunistic at 0x2a00, off at 0x2c00, and the
   * default mode from 0x2e00. Each region runs into the next through its
   * NOP padding.
   */
  .balignl 0x1000, NOP_WORD
region_off_a:
  region_work s0, 1
  .balignl 0x200, NOP_WORD
region_opp_a:
  region_work s0, 2
  .balignl 0x200, NOP_WORD
region_mand_a:
  region_work s0, 3
  .balignl 0x200, NOP_WORD
region_off_b:
  region_work s0, 4
  .balignl 0x200, NOP_WORD
region_mand_b:
  region_work s0, 5
  .balignl 0x200, NOP_WORD
region_opp_b:
  region_work s0, 6
  .balignl 0x200, NOP_WORD
region_off_c:
  region_work s0, 7
  .balignl 0x200, NOP_WORD
region_default:
  region_work s0, 8

  chk s0, 36
  test_pass
