/*
 * A group whose bundle PC the testbench moves to the next bundle in both steering copies
 * (steering force 4). The gate withholds it for its resume PC, the replay commits it, and the
 * syndrome records cause 4 with no pair.
 */

#include "safety.inc"

  .text
  .globl test_main
test_main:
  safety_base
  op1 addi s0, x0, 0

  bundle
  addi x0, x0, 0x7e4
  addi s0, s0, 5
  endb
  op1 addi s0, s0, 1
  chk s0, 6

  safety_settle
  safety_chk SAFE_LAST, SYNDROME_VALID | 4
  safety_nonzero CNT_REPLAY

  test_pass
