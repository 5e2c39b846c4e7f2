/* Program work across debug resets */

#include "bundle.h"

#define ROUNDS 160

  .data
  .balign 16
table:
  .space 256

  .text
  .globl test_main
test_main:
  la32 s0, table
  li32 s1, ROUNDS
  li32 s2, 0x9e3779b9
  op1 addi s3, x0, 0

  /* Mix a running value through a small table of words */
.Lround:
  bundle
  add s3, s3, s2
  andi t0, s1, 63
  endb
  op1 slli t0, t0, 2
  op1 add t1, s0, t0
  op1 lw t2, 0(t1)
  bundle
  xor t2, t2, s3
  srli t3, s3, 7
  endb
  bundle
  add t2, t2, t3
  addi s1, s1, -1
  endb
  op1 sw t2, 0(t1)
  opl bne s1, x0, .Lround

  test_pass
