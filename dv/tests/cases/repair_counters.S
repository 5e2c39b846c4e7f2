/* minstret and minstreth read after a lane fault has re-paired the core */

#include "bundle.h"

  /* A bundle of live operations on every slot, reading a counter in the last slot */
  .macro read_after_full dest, counter
  bundle
  .rept NUM_SLOTS - 1
  addi t1, t0, 2
  .endr
  last
  csrr \dest, \counter
  endb
  .endm

  .text
  .globl test_main
test_main:
  bundle
  addi t0, x0, 0
  addi s1, x0, 24
  endb
  opl csrr s2, minstret

  /* Even results on every lane, so a result bit stuck at 1 mismatches on every pass */
1:
  bundle
  .rept NUM_SLOTS - 1
  addi t1, t0, 2
  .endr
  last
  addi s1, s1, -1
  endb
  opl bne s1, x0, 1b

  /* Counters read by bundles that split into several groups once a pair is faulty */
  read_after_full s3, minstret
  read_after_full s4, minstreth
  read_after_full s5, minstret
  op1 sub s6, s5, s3
  chk s6, 2 * NUM_SLOTS

  /* minstreth sees the carry out of the earlier slots of its own bundle */
  li32 t2, -(NUM_SLOTS - 1)
  opl csrw minstreth, x0
  opl csrw minstret, t2
  read_after_full s7, minstreth
  chk s7, 1
  read_after_full s8, minstret
  chk s8, NUM_SLOTS + 3

  test_pass
