/* EBREAK entry: halts before the EBREAK, resumes past it, and traps again once it is off */

#include "bundle.h"

  .text
  .globl test_main
  .globl ebreak_alone
  .globl ebreak_alone_next
  .globl ebreak_after
  .globl ebreak_after_next
  .globl ebreak_step
  .globl ebreak_step_next
  .globl ebreak_trap
test_main:
  trap_record_install

  /* Give the debug driver time to set EBREAK entry */
  li32 a4, 40
  bundle
.Lwait:
  addi a4, a4, -1
  endb
  opl bne a4, x0, .Lwait

  /* An EBREAK alone in its bundle halts with nothing committed */
  bundle
ebreak_alone:
  last
  ebreak
  endb
  bundle
ebreak_alone_next:
  addi x0, x0, 0
  endb

  /*
   * The slots ahead of the EBREAK commit. On the paired builds in mandatory mode the bundle
   * splits, and the EBREAK halts in its second group.
   */
  bundle
ebreak_after:
  addi s0, s0, 1
#if NUM_SLOTS >= 4
  slot HALF_SLOT
  addi s1, s1, 2
#endif
  last
  ebreak
  endb
  bundle
ebreak_after_next:
  addi x0, x0, 0
  endb

  /* A step from a breakpoint onto an EBREAK halts with the EBREAK's cause */
  bundle
ebreak_step:
  addi s2, s2, 1
  last
  ebreak
  endb
  bundle
ebreak_step_next:
  addi x0, x0, 0
  endb

  /* With EBREAK entry off again, the EBREAK raises its breakpoint exception */
  bundle
ebreak_trap:
  addi s3, s3, 1
  last
  ebreak
  endb

  chk s0, 1
#if NUM_SLOTS >= 4
  chk s1, 2
#endif
  chk s2, 1
  chk s3, 1
  chk s11, 1
  chk t3, CAUSE_BREAKPOINT
  chka t4, ebreak_trap + 4 * LAST_SLOT
  test_pass

  trap_record_handler
