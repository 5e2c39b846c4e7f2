/* Loads that wait for an older sub-word store to drain */

#include "bundle.h"

  .data
  .balign 16
words:
  .word 0x11223344
  .word 0x55667788
  .word 0
  .word 0

  .text
  .globl test_main
test_main:
  la32 s0, words
  li32 a2, 0xee

  /*
   * The byte store is still in the store buffer when the next bundle's
   * slot-0 load reads the whole word, and that bundle splits in mandatory
   * mode because its upper half is busy.
   */
  op1 sb a2, 1(s0)
  bundle
  lw a3, 0(s0)
  slot HALF_SLOT
  addi a4, x0, 1
  endb
  chk a3, 0x1122ee44
  chk a4, 1

  /* Halfword store, then a split bundle with a load one bundle later */
  op1 sh a2, 6(s0)
  op1 addi a5, x0, 2
  bundle
  lw a3, 4(s0)
  slot HALF_SLOT
  addi a4, a4, 1
  endb
  chk a3, 0x00ee7788
  chk a4, 2

  /* Several byte stores to one word, then a split bundle load */
  op1 sb a2, 8(s0)
  op1 sb a2, 9(s0)
  op1 sb a2, 11(s0)
  bundle
  lw a3, 8(s0)
  slot HALF_SLOT
  addi a4, a4, 1
  endb
  chk a3, 0xee00eeee
  chk a4, 3

  /* The same load in a loop, so each pass waits again */
  op1 addi s1, x0, 6
  op1 addi s2, x0, 0
1:
  op1 sb s1, 12(s0)
  bundle
  lw a3, 12(s0)
  slot HALF_SLOT
  addi s1, s1, -1
  endb
  op1 add s2, s2, a3
  opl bne s1, x0, 1b
  chk s2, 21

  test_pass
