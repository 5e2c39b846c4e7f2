/* A flipped WB result reaches the register file corrected and costs its bypass consumer a replay */

#include "safety.inc"

  .text
  .globl test_main
test_main:
  safety_base
  op1 addi a2, x0, 0
  op1 addi a3, x0, 0

  /*
   * The testbench flips data bit 5 of lane 0's WB result while the producer of a2, two bundles
   * after wb_flip_mark, is in WB.
   * The reader four bundles later takes a2 in RR from the WB bypass, so its main lane sees the
   * flipped word and its shadow lane the clean copy.
   */
  bundle
  .globl wb_flip_mark
wb_flip_mark:
  addi a1, x0, 1
  endb
  op1 addi a6, x0, 2
  op1 addi a2, x0, 0x123
  op1 addi t0, x0, 1
  op1 addi t1, x0, 2
  op1 addi t2, x0, 3
  op1 add a3, a2, x0
  op1 add a4, a2, x0
  chk a3, 0x123
  chk a4, 0x123

  /* The reader replayed once, and the file holds the clean word */
  safety_chk CNT_REPLAY, 1
  op1 add a5, a2, x0
  chk a5, 0x123
  test_pass
