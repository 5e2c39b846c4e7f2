/* A stuck lane marked faulty, re-paired and counted */

#include "safety.inc"

#define FAULTY_PAIR_BIT 0x4
#define ROUNDS 8

  .text
  .globl test_main
test_main:
  safety_base
  op1 addi s1, x0, ROUNDS

  /* Even results in every slot, so the stuck bit 0 of lane 6 mismatches pair 2 */
.Lround:
  bundle
  addi a0, x0, 2
  addi a1, x0, 4
  addi a2, x0, 6
  addi a3, x0, 8
  addi a4, x0, 10
  addi a5, x0, 12
  addi a6, x0, 14
  addi t0, x0, 16
  endb
  bundle
  add s2, a0, a1
  add s3, a2, a3
  add s4, a4, a5
  add s5, a6, t0
  endb
  op1 addi s1, s1, -1
  opl bne s1, x0, .Lround
  bundle
  add s6, s2, s3
  add s7, s4, s5
  endb
  op1 add s6, s6, s7
  chk s6, 72

  /* One pair is marked, counted once, and seen in the mismatch count */
  safety_settle
  safety_chk SAFE_FAULTY, FAULTY_PAIR_BIT
  safety_chk CNT_FAULTY_PAIRS, 1
  safety_nonzero CNT_MISMATCH + 8
  safety_nonzero CNT_REPLAY
  test_pass
