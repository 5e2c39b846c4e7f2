/* Checker self-test beside a running program */

#include "safety.inc"

#define ITERATIONS 200
#define FAST_ITERATIONS 60
#define MIN_TESTS 100

  .data
  .balign 16
buffer:
  .word 0x13579bdf, 0x2468ace0, 0x0f1e2d3c, 0x4b5a6978
  .word 0, 0, 0, 0

  .text
  .globl test_main
test_main:
  la32 s0, buffer
  safety_base
  li32 s4, 1
  li32 a4, ITERATIONS
  op1 accclr acc0

  /* Run loads, MACs, divides, stores and branches while the tests come every 40 cycles */
  bundle
.Lloop:
  lw a1, 0(s0)
#if NUM_SLOTS >= 4
  lw a2, 4(s0)
#endif
  last
  addi s4, s4, 3
  endb
  bundle
  mac acc0, a1, s4
#if NUM_SLOTS >= 4
  xor s6, s6, a2
#endif
  last
  add s7, s7, a1
  endb
  bundle
  divu a3, s7, s4
  last
  sub s8, s8, a1
  endb
  bundle
  sw a3, 16(s0)
#if NUM_SLOTS >= 4
  sb s4, 17(s0)
#endif
  last
  addi a4, a4, -1
  endb
  op1 andi t0, s7, 8
  opl beq t0, x0, .Lskip
  op1 addi s10, s10, 1
.Lskip:
  opl csrrw s11, mscratch, s7
  bundle
  lw a5, 16(s0)
  last
  bne a4, x0, .Lloop
  endb
  op1 accrdl s3, acc0
  op1 add s10, s10, a5

  /* Check that the tests ran and passed */
  op1 lw a1, ST_STATUS(s9)
  op1 andi a2, a1, 1
  chk a2, 1
  op1 srli s1, a1, 16
  op1 sltiu a2, s1, MIN_TESTS
  chk a2, 0

  /* Shorten the period to 2 cycles over a short loop */
  li32 a1, 2
  op1 sw a1, ST_PERIOD(s9)
  li32 a4, FAST_ITERATIONS
  bundle
.Lfast:
  addi s5, s5, 7
#if NUM_SLOTS >= 4
  xori s2, s2, 0x55
#endif
  last
  addi a4, a4, -1
  endb
  opl bne a4, x0, .Lfast
  op1 lw a1, ST_STATUS(s9)
  op1 andi a2, a1, 1
  chk a2, 1
  op1 srli a3, a1, 16
  opl bgeu s1, a3, .Lcheck_fail

  /* Stop the tests, after which the count holds */
  op1 sw x0, ST_CTRL(s9)
  op1 lw a1, ST_STATUS(s9)
  li32 a4, 100
  bundle
.Lidle:
  addi a4, a4, -1
  endb
  opl bne a4, x0, .Lidle
  op1 lw a2, ST_STATUS(s9)
  chkr a2, a1

  /* No failure, syndrome or replay was recorded */
  op1 lw a1, CNT_SELFTEST_FAIL(s9)
  chk a1, 0
  op1 lw a1, SAFE_FIRST(s9)
  chk a1, 0
  op1 lw a1, CNT_REPLAY(s9)
  chk a1, 0
  test_pass
