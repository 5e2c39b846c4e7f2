/* Writes of minstret and minstreth in bundles that also hold other operations */

#include "bundle.h"

  /* A bundle of three operations, the last two in the upper half, and a count write */
  .macro count_write csr, reg
  bundle
  addi t0, t0, 1
#if NUM_SLOTS > 2
  addi t1, t1, 1
  slot HALF_SLOT
  addi t2, t2, 1
#endif
  last
  csrw \csr, \reg
  endb
  .endm

  .text
  .globl test_main
test_main:
  li32 s1, 0x5
  li32 s2, -2
  li32 s3, 0x1234

  /* A minstreth write keeps the low word that the write of minstret left */
  opl csrw minstret, x0
  count_write minstreth, s1
  opl csrr a3, minstret
  opl csrr a4, minstreth
  chk a3, 0
  chk a4, 0x5

  /* A minstret write carries nothing of its own bundle into the high word */
  opl csrw minstreth, x0
  opl csrw minstret, s2
  count_write minstret, s3
  opl csrr a4, minstreth
  opl csrr a3, minstret
  chk a4, 0
  chk a3, 0x1235

  test_pass
