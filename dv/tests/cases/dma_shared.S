/* Loads of words that DMA rewrites while the program runs */

#include "bundle.h"

#define SHARED_DATA 0x00102400
#define SHARED_WORDS 64
#define PASSES 40

  .text
  .globl test_main
test_main:
  li32 s1, PASSES
  op1 addi s2, x0, 0

  /* Fold every shared word into a running value, pass after pass */
.Lpass:
  li32 s0, SHARED_DATA
  op1 addi s3, x0, SHARED_WORDS
.Lword:
  bundle
  lw a0, 0(s0)
  lw a1, 4(s0)
  endb
  bundle
  xor s2, s2, a0
  add s4, a0, a1
  endb
  bundle
  add s2, s2, s4
  addi s0, s0, 8
  addi s3, s3, -2
  endb
  opl bne s3, x0, .Lword
  op1 addi s1, s1, -1
  opl bne s1, x0, .Lpass

  test_pass
