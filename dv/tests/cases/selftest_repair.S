/* The checker self-test of a re-paired core runs the healthy pairs and skips the faulty one */

#include "safety.inc"

#define FAULTY_PAIR_BIT 0x4
#define HEALTHY_PAIRS 0xb
#define MARK_ROUNDS 64

/* Three whole sequences of 2,019 tests, and the bound on the polling loop */
#define TESTS 6200
#define POLLS 40000

  .text
  .globl test_main
test_main:
  safety_base
  op1 addi s1, x0, MARK_ROUNDS

  /* Even results in every slot until pair 2 is marked, because bit 0 of lane 6 is stuck at 1 */
.Lmark:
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
  op1 lw a1, SAFE_FAULTY(s9)
  opl bne a1, x0, .Lmarked
  op1 addi s1, s1, -1
  opl bne s1, x0, .Lmark
.Lmarked:
  chk a1, FAULTY_PAIR_BIT
  bundle
  add s6, s2, s3
  add s7, s4, s5
  endb
  op1 add s6, s6, s7
  chk s6, 72

  /* Start the self-test on the re-paired core, one test every 2 cycles */
  li32 a1, 2
  op1 sw a1, ST_PERIOD(s9)
  li32 a1, 1
  op1 sw a1, ST_CTRL(s9)

  /* Collect the pair under test in s2 until three sequences have run */
  op1 addi s2, x0, 0
  op1 addi s4, x0, 1
  li32 s3, TESTS
  li32 s1, POLLS
  bundle
.Lpoll:
  addi s5, s5, 7
  xori s6, s6, 0x55
  last
  addi s1, s1, -1
  endb
  op1 lw a1, ST_STATUS(s9)
  op1 srli a2, a1, 4
  op1 andi a2, a2, 3
  op1 sll a2, s4, a2
  op1 or s2, s2, a2
  op1 srli a3, a1, 16
  opl bgeu a3, s3, .Lran
  opl bne s1, x0, .Lpoll
.Lran:
  op1 sltu a2, a3, s3
  chk a2, 0

  /* Stop the tests, then check that only the healthy pairs were tested and every check passed */
  op1 sw x0, ST_CTRL(s9)
  chk s2, HEALTHY_PAIRS
  op1 lw a1, ST_STATUS(s9)
  op1 andi a2, a1, 1
  chk a2, 1
  op1 srli a2, a1, 8
  op1 andi a2, a2, 0xff
  chk a2, 0
  safety_chk CNT_SELFTEST_FAIL, 0
  safety_chk SAFE_FAULTY, FAULTY_PAIR_BIT
  safety_chk CNT_FAULTY_PAIRS, 1
  test_pass
