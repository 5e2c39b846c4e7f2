/* Split divide bundles for replay from the second group */

#include "bundle.h"

/* Second multiply slot, which starts the second group of a split bundle in paired builds */
#if NUM_SLOTS == 4
#define DIV_SLOT 1
#else
#define DIV_SLOT HALF_SLOT
#endif

  .text
  .globl test_main
test_main:
  li32 a1, 1000003
  li32 a2, 97
  li32 a3, -5000
  li32 a4, 7

  /* Quotient and remainder of the same operands, one in each group */
  bundle
  div s0, a1, a2
  slot DIV_SLOT
  rem s1, a1, a2
  endb
  bundle
  divu s2, a3, a4
  slot DIV_SLOT
  remu s3, a3, a4
  endb
  bundle
  div s4, a3, a4
  slot DIV_SLOT
  rem s5, a3, a4
  endb
  chk s0, 10309
  chk s1, 30
  chk s2, 613566042
  chk s3, 2
  chk s4, -714
  chk s5, -2

  test_pass
