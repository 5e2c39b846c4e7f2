/* Interrupts that arrive while split bundles run, taken only at bundle boundaries */

#include "irq.inc"

#define ITERATIONS 2000

  .text
  .globl test_main
test_main:
  priv_install
  irq_install
  li32 a4, ITERATIONS
  opl csrsi mstatus, 8

  /* Every slot busy, so mandatory mode splits each bundle */
  bundle
.Lloop:
  addi s0, s0, 1
#if NUM_SLOTS >= 4
  addi s1, s1, 2
  addi a1, a1, 3
#endif
#if NUM_SLOTS >= 8
  addi a2, a2, 4
  addi a3, a3, 5
  addi s4, s4, 6
  addi s7, s7, 7
#endif
  last
  addi a4, a4, -1
  endb
  opl bne a4, x0, .Lloop

  /* Let the last pulses in, then check the sums and every entry point */
  wait_cycle 5800
  opl csrci mstatus, 8
  chk s5, 15
  chk s0, ITERATIONS
#if NUM_SLOTS >= 4
  chk a1, 3 * ITERATIONS
#endif
#if NUM_SLOTS >= 8
  chk s7, 7 * ITERATIONS
#endif
  chk_log_aligned
  test_pass

  .balign BUNDLE_BYTES
irq_body:
  opl jalr x0, 0(t4)

  irq_handler
  irq_log_space 32
