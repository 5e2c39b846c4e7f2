/* Reads of an upset register right behind a serializing bundle */

#include "bundle.h"

#define GPR_MARK 0x5afe0001

  /* Write the mark that arms the upset, and wait until it has been planted */
  .macro arm_gpr
  op1 addi x7, x0, 1
  li32 x7, GPR_MARK
  .rept 12
  op1 addi s9, s9, 1
  .endr
  .endm

  .text
  .globl test_main
test_main:
  /* Behind a CSR read */
  arm_gpr
  opl csrr tp, mscratch
  bundle
  slot HALF_SLOT
  addi t3, x7, 1
  endb
  chk t3, GPR_MARK + 1

  /* Behind a FENCE */
  arm_gpr
  opl fence
  bundle
  slot HALF_SLOT
  addi t3, x7, 2
  endb
  chk t3, GPR_MARK + 2

  /* Two bundles behind a CSR read */
  arm_gpr
  opl csrr tp, mscratch
  op1 addi s9, s9, 1
  op1 addi s9, s9, 1
  bundle
  slot HALF_SLOT
  addi t3, x7, 3
  endb
  chk t3, GPR_MARK + 3
  test_pass
