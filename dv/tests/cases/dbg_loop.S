/* Breakpoints and single steps inside a hardware loop */

#include "bundle.h"

  .text
  .globl test_main
test_main:
  trap_record_install
  li32 a1, 4

  /* The debug sidecar names loop_body and loop_end */
  opl lpsetup 0, a1, 1
  bundle
loop_body:
  addi s0, s0, 1
  endb
  bundle
loop_end:
  addi s1, s1, 2
  endb
  chk s0, 4
  chk s1, 8
  chk s11, 0
  test_pass

  trap_record_handler
