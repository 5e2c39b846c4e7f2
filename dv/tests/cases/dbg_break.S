/* Breakpoints, resume from a breakpoint and a single step through a trap */

#include "bundle.h"

  .text
  .globl test_main
test_main:
  trap_record_install
  li32 a4, 5

  /* The debug sidecar names break_loop and break_trap */
  bundle
break_loop:
  addi s0, s0, 1
  endb
  op1 addi a4, a4, -1
  opl bne a4, x0, break_loop
  op1 addi a7, x0, 0
  bundle
break_trap:
  last
  ecall
  endb
  chk s0, 5
  chk s11, 1
  chk t3, CAUSE_ECALL_M
  chka t4, break_trap + 4 * LAST_SLOT
  test_pass

  trap_record_handler
