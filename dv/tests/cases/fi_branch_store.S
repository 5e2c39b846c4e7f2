/* Bundles holding both a store and a taken branch, a target for directed upsets */

#include "bundle.h"

  .data
  .balign 16
words:
  .word 0, 0, 0, 0, 0, 0, 0, 0

  .text
  .globl test_main
test_main:
  la32 s0, words
  op1 addi s1, x0, 6

  /*
   * Each pass stores the count and takes the branch in the same bundle, and
   * the last pass falls through.
   */
1:
  op1 addi s1, s1, -1
  bundle
  sw s1, 0(s0)
  addi s2, s2, 3
  slot HALF_SLOT
  addi s3, s3, 1
  last
  bne s1, x0, 2f
  endb
  op1 addi s4, s4, 1
  opl jal x0, 3f
2:
  op1 addi s0, s0, 4
  opl jal x0, 1b
3:
  chk s2, 18
  chk s3, 6
  chk s4, 1

  /* Read the stored counts back */
  la32 t0, words
  op1 lw a0, 0(t0)
  chk a0, 5
  op1 lw a0, 8(t0)
  chk a0, 3
  op1 lw a0, 20(t0)
  chk a0, 0

  test_pass
