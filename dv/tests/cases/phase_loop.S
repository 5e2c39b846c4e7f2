/* Loops whose bodies cross a region boundary */

#include "bundle.h"


  .text
  .globl test_main
test_main:
  bundle
  addi s0, x0, 12
  addi s1, x0, 0
  endb
  bundle
  addi s2, x0, 0
  addi s9, x0, 0x33
  endb
  opl j loop_mand_off

  /*
   * Mandatory from 0x2000, off from 0x2200, opportunistic from 0x2400 and
   * mandatory from 0x2600. Each loop starts two bundles before a boundary
   * and closes one bundle after it.
   */
  .balignl 0x1000, NOP_WORD
  .rept 0x200 / BUNDLE_BYTES - 2
  op1 addi x0, x0, 0
  .endr
loop_mand_off:
  bundle
  addi s1, s1, 3
  slot HALF_SLOT
  xori t0, s9, 1
  endb
  op1 add s2, s2, t0
  /* 0x2200, off */
  bundle
  addi s0, s0, -1
  last
  add t1, s1, s2
  endb
  opl bne s0, x0, loop_mand_off
  chk s1, 36

  bundle
  addi s0, x0, 9
  addi s3, x0, 0
  endb
  opl j loop_opp_mand
  .balignl 0x200, NOP_WORD
  .rept 0x200 / BUNDLE_BYTES - 2
  op1 addi x0, x0, 0
  .endr
loop_opp_mand:
  op1 addi s3, s3, 5
  bundle
  xori t2, s9, 2
  slot HALF_SLOT
  addi s4, s3, 0
  endb
  /* 0x2600, mandatory */
  bundle
  addi s0, s0, -1
  slot HALF_SLOT
  add s5, s4, t2
  endb
  opl bne s0, x0, loop_opp_mand
  chk s3, 45
  chk s4, 45

  test_pass
