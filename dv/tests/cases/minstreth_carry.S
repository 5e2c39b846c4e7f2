/* A read of minstreth that sees the carry out of earlier slots of its own bundle */

#include "bundle.h"

  .text
  .globl test_main
test_main:
  li32 t0, -(NUM_SLOTS - 1)
  opl csrw minstreth, x0
  opl csrw minstret, t0

  /* The earlier slots, operations with no effect, carry minstret across the word boundary */
  bundle
  .rept NUM_SLOTS - 1
  addi x0, x0, 1
  .endr
  last
  csrr a0, minstreth
  endb
  chk a0, 1

  test_pass
