/* Interrupts taken inside a hardware-loop body */

#include "irq.inc"

#define ITERATIONS 1500

  .text
  .globl test_main
test_main:
  priv_install
  irq_install
  li32 a1, ITERATIONS
  opl csrsi mstatus, 8
  opl lpsetup 0, a1, 2
  op1 addi s0, s0, 1
  op1 addi s1, s1, 1

  /* Every slot of the last bundle busy, so mandatory mode splits it */
  bundle
  addi s4, s4, 1
#if NUM_SLOTS >= 4
  addi a2, a2, 2
  addi a3, a3, 3
#endif
  last
  addi s7, s7, 4
  endb

  /* Let the last pulses in, then check the passes and every entry point */
  wait_cycle 7000
  opl csrci mstatus, 8
  chk s5, 15
  chk s0, ITERATIONS
  chk s1, ITERATIONS
  chk s4, ITERATIONS
  chk s7, 4 * ITERATIONS
  chk_log_aligned
  test_pass

  .balign BUNDLE_BYTES
irq_body:
  opl jalr x0, 0(t4)

  irq_handler
  irq_log_space 32
