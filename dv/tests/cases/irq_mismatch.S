/* Interrupts that meet withheld groups, every third pass of a loop upset in its checked pair */

#include "irq.inc"
#include "mismatch.inc"

#define ITERATIONS 1200
#define PULSES 30

  .text
  .globl test_main
test_main:
  priv_install
  irq_install
  opl csrsi mstatus, 8
  mismatch_loop ITERATIONS, irq_mark

  /* Let the last pulses in, then check the count and every entry point */
  wait_cycle 7000
  opl csrci mstatus, 8
  chk s5, PULSES
#if NUM_SLOTS >= 4
  chk s0, ITERATIONS
#endif
  chk_log_aligned
  test_pass

  .balign BUNDLE_BYTES
irq_body:
  opl jalr x0, 0(t4)

  irq_handler
  irq_log_space PULSES
