/* Divides on every divider engine, with even quotients and remainders */

#include "bundle.h"

/*
 * Every result here is even, so a result bit 0 stuck at 1 in any engine makes its pair
 * disagree. In the paired builds slots 0 and 1 run on the first engines, and in mandatory mode
 * the second group's slots HALF_SLOT and HALF_SLOT + 1 run on the second engines.
 */
#define ROUNDS 6

  .text
  .globl test_main
test_main:
  li32 a1, 1000
  li32 a2, 7
  li32 a3, -4008
  li32 a4, 12
  li32 a5, 0x40000000
  li32 a6, 8
  op1 addi s1, x0, ROUNDS
  op1 addi s2, x0, 0

.Lround:
  /* Quotients 142 and 0x08000000, remainders 6 and 0, in both groups */
  bundle
  div t0, a1, a2
  divu t1, a5, a6
#if NUM_SLOTS == 8
  slot HALF_SLOT
  rem t2, a1, a2
  rem t3, a3, a4
#endif
  endb
  bundle
  add s2, s2, t0
  srli t4, t1, 20
  endb

  /* Quotients -334 and -572, remainders 0 and 4, of the other operands */
  bundle
  div s6, a3, a4
  remu s7, a5, a6
#if NUM_SLOTS == 8
  slot HALF_SLOT
  rem s3, a1, a4
  div s4, a3, a2
#endif
  endb
  op1 add s2, s2, s6
  op1 addi s1, s1, -1
  opl bne s1, x0, .Lround

  /* Check the last round and the running sum of 142 - 334 a round */
  chk t0, 142
  chk s6, -334
  chk s2, -1152
  chk t4, 128
  chk s7, 0
#if NUM_SLOTS == 8
  chk t2, 6
  chk t3, 0
  chk s3, 4
  chk s4, -572
#endif
  test_pass
