/* Coriander-DSP test start-up */

#include "bundle.h"

  .section .text.start, "ax"
  .globl _start
  .globl test_fail
  .globl test_trap_default
  .globl test_trap_end

_start:
  /* Clear x1 to x31, NUM_SLOTS registers a bundle */
  .set .Lreg, 0
  .irp reg, x1, x2, x3, x4, x5, x6, x7, x8, x9, x10, x11, x12, x13, x14, x15, x16, x17, x18, x19, x20, x21, x22, x23, x24, x25, x26, x27, x28, x29, x30, x31
  .if (.Lreg % NUM_SLOTS) == 0
  bundle
  .endif
  addi \reg, x0, 0
  .set .Lreg, .Lreg + 1
  .endr
  endb

  la32 sp, __stack_top

  /* Clear the bss */
  la32 t0, __bss_start
  la32 t1, __bss_end
  opl bgeu t0, t1, 2f
1:
  op1 sw x0, 0(t0)
  op1 addi t0, t0, 4
  opl bltu t0, t1, 1b
2:
  /* Install the failing trap handler */
  la32 t0, test_trap_default
#ifdef ISS_USER
  /* The user-mode simulator has no machine CSRs */
  opl addi x0, x0, 0
#else
  opl csrw mtvec, t0
#endif
  op1 addi t0, x0, 0
  opl j test_main

  /*
   * Mismatch exit, t5 holds the check number. The exit code is twice the
   * check number plus one, so its low byte is never zero and a simulator
   * that passes only the low byte on still fails.
   */
test_fail:
  bundle
  addi a7, x0, EXIT_SYSCALL
  slli a0, t5, 1
  endb
  op1 ori a0, a0, 1
  opl ecall
  opl j test_fail

  /* Any trap other than the test end fails with 0x100 plus the cause */
  bundle
test_trap_default:
  last
  csrr t6, mcause
  endb
  op1 addi t5, x0, CAUSE_ECALL_M
  opl bne t6, t5, 1f
  op1 addi t5, x0, EXIT_SYSCALL
  opl beq a7, t5, test_trap_end
1:
  op1 addi t5, t6, 0x100
  opl j test_fail

  /* Repeat the end call in case the testbench runs on */
test_trap_end:
  bundle
  addi a7, x0, EXIT_SYSCALL
  endb
  opl ecall
  opl j test_trap_end
