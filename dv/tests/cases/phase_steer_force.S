/*
 * Marked bundles for the testbench's steering-copy forces: the shadow
 * copy's mode and required pairs in an off region, and pair 0 dropped from
 * both copies in a mandatory region. Each forced group is withheld and
 * replayed, so the results are those of a fault-free run.
 */

#include "bundle.h"

  .text
  .globl test_main
test_main:
  bundle
  addi s0, x0, 0
  addi s1, x0, 0
  endb
  opl j region_off

  /* Off from 0x2000, mandatory from 0x2200 */
  .balignl 0x1000, NOP_WORD
region_off:
  bundle
  addi x0, x0, 0x7e1
  addi s0, s0, 1
  endb
  op1 addi s1, s1, 2
  bundle
  addi x0, x0, 0x7e2
  addi s0, s0, 4
  endb
  op1 addi s1, s1, 8
  opl j region_mand

  .balignl 0x200, NOP_WORD
region_mand:
  bundle
  addi x0, x0, 0x7e3
  addi s0, s0, 16
  endb
  op1 addi s1, s1, 32
  chk s0, 21
  chk s1, 42
  test_pass
