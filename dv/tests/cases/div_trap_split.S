/* A faulting load in the first half of a bundle with a divide in the second half */

#include "bundle.h"

  .text
  .globl test_main
test_main:
  trap_record_install
  li32 a1, 1000003
  op1 addi a2, x0, 7
  op1 addi s1, x0, 5

  /* The handler returns past the load, so the divide runs on the way back */
.Lloop:
  bundle
  slot 1
.Lsite:
  lbu a3, 256(x0)
  slot 2
  addi s2, s2, 1
  slot HALF_SLOT + 1
  divu a4, a1, a2
  endb
  op1 addi s1, s1, -1
  opl bne s1, x0, .Lloop
  chk_trap 5, CAUSE_LOAD_ACCESS, .Lsite, 256
  chk s2, 5
  chk a4, 142857
  test_pass

  trap_record_handler
