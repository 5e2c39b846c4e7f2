/* Divides in both halves of a split bundle whose groups read an upset register */

#include "bundle.h"

/* Multiply slot in the second group of a split bundle, or the other multiply slot */
#if NUM_SLOTS == 4
#define MUL_HIGH 1
#else
#define MUL_HIGH HALF_SLOT
#endif

#define GPR_MARK 0x5afe0001
#define ACC_MARK 0x5afe0002

  /* Write the mark that arms the register-file upset, and wait until it has been planted */
  .macro arm_gpr
  li32 x7, GPR_MARK
  .rept 8
  op1 addi s9, s9, 1
  .endr
  .endm

  .text
  .globl test_main
test_main:
  li32 a1, 1000
  li32 a2, 7

  /* The second group's divide reads the upset register, the first group's does not */
  arm_gpr
  bundle
  div t0, a1, a2
  slot MUL_HIGH
  divu t1, x7, a2
  endb
  chk t0, 142
  chk t1, 218085083

  /* Both groups read it */
  op1 addi x7, x0, 1
  arm_gpr
  bundle
  remu t0, x7, a2
  slot MUL_HIGH
  divu t1, x7, a2
  endb
  chk t0, 4
  chk t1, 218085083

  /* A rem whose partner div of the same operands sits in the other group */
  op1 addi x7, x0, 1
  arm_gpr
  bundle
  div t0, x7, a2
  slot MUL_HIGH
  rem t1, x7, a2
  endb
  chk t0, 218085083
  chk t1, 4

  /* An upset accumulator read by the second group, with divides in both groups */
  li32 a4, ACC_MARK
  op1 accwr acc1, a4, a4
  .rept 8
  op1 addi s9, s9, 1
  .endr
  op1 addi a5, x0, 3
  bundle
  div t0, a1, a2
  slot MUL_HIGH
  mac acc1, a5, a5
  endb
  bundle
  accrdl a6, acc1
  slot MUL_HIGH
  divu t2, a1, a5
  endb
  chk t0, 142
  chk a6, ACC_MARK + 9
  chk t2, 333

  test_pass
