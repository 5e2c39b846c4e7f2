/* Back-to-back self-tests with a period of 0 beside a short loop */

#include "safety.inc"

#define ITERATIONS 50

  .text
  .globl test_main
test_main:
  safety_base
  li32 a4, ITERATIONS
  bundle
.Lloop:
  addi s0, s0, 1
#if NUM_SLOTS >= 4
  xori s1, s1, 0x2d
#endif
  endb
  op1 addi a4, a4, -1
  opl bne a4, x0, .Lloop
  chk s0, ITERATIONS

  /* Every test passed, and the program still made progress between them */
  op1 lw a1, ST_STATUS(s9)
  op1 andi a2, a1, 1
  chk a2, 1
  op1 srli a2, a1, 16
  op1 sltiu a2, a2, ITERATIONS
  chk a2, 0
  op1 sw x0, ST_CTRL(s9)
  safety_chk CNT_SELFTEST_FAIL, 0
  test_pass
