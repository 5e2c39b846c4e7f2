/* Mispredicted branches behind a waiting divide */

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
  li32 a1, 1000
  li32 a2, 7
  li32 s2, 0

  /* A divide, then a bundle whose last-slot branch is taken but not predicted */
  op1 div s0, a1, a2
  bundle
  addi s1, x0, 5
#if NUM_SLOTS > 2
  slot DIV_SLOT
  addi s3, x0, 6
#endif
  last
  beq x0, x0, .Ltarget1
  endb
  op1 addi s2, s2, 1
  op1 addi s2, s2, 2
.Ltarget1:
  chk s2, 0
  chk s0, 142
  chk s1, 5

  /* A split divide bundle whose own last slot branches */
  bundle
  div s0, a1, a1
#if NUM_SLOTS > 2
  slot DIV_SLOT
  rem s3, a1, a2
#endif
  last
  beq x0, x0, .Ltarget2
  endb
  op1 addi s2, s2, 4
  op1 div s2, a1, a2
.Ltarget2:
  chk s2, 0
  chk s0, 1

  /* A loop that exits through a branch predicted taken */
  li32 s4, 3
  li32 s5, 0
  li32 s6, 0
.Lloop:
  bundle
  div s0, a1, s4
  slot DIV_SLOT
  addi s5, s5, 1
  endb
  op1 addi s4, s4, -1
  bundle
  add s6, s6, s0
  last
  bne s4, x0, .Lloop
  endb
  op1 addi s2, s2, 8
  chk s2, 8
  chk s5, 3
  chk s6, 1833

  test_pass
