/* Debug register commands on CSRs while the core is halted in user mode */

#include "priv.inc"

#define ITERATIONS 3000

  .text
  .globl test_main
test_main:
  priv_install
  mpu_open_user
  li32 a1, 0x5a5a
  opl csrw mscratch, a1
  li32 a4, ITERATIONS

  /* Run the loop in user mode, where the debugger halts it */
  enter_user
  bundle
.Lloop:
  addi s0, s0, 1
#if NUM_SLOTS >= 4
  addi s1, s1, 2
#endif
  last
  addi a4, a4, -1
  endb
  opl bne a4, x0, .Lloop
  leave_user

  /* The debugger wrote mscratch and mpubase7 while the core was halted in user mode */
  chk s0, ITERATIONS
  opl csrr a2, mscratch
  chk a2, 0x2468
  opl csrr a2, 0x7d7
  chk a2, 0x00100100
  chk s11, 1
  chk t3, CAUSE_ECALL_U
  test_pass

  priv_handler
