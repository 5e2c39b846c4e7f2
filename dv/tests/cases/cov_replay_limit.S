/* A replay that reaches the replay limit of one, with the pair limit turned off */

#include "bundle.h"

  .text
  .globl test_main
test_main:
  /* The marked group, whose shadow result the testbench flips on its first pass */
  op1 lui a0, 0x7ec01
  op1 addi a1, a0, 1
  chk a0, 0x7ec01000
  chk a1, 0x7ec01001

  test_pass
