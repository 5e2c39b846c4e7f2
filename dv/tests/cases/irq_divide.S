/* Interrupts that arrive while divides run, in both groups of a split bundle */

#include "irq.inc"

#define ITERATIONS 120

  .text
  .globl test_main
test_main:
  priv_install
  irq_install
  li32 a4, ITERATIONS
  li32 a1, 100000
  li32 a2, 7
  li32 s3, 3
  opl csrsi mstatus, 8

  bundle
.Lloop:
  div s0, a1, a2
  rem s1, a1, a2
#if NUM_SLOTS >= 8
  slot HALF_SLOT
  divu s4, a1, s3
#endif
  endb
  op1 add s7, s7, s0
  op1 add a3, a3, s1
  op1 add tp, tp, s4
  op1 addi a1, a1, 13
  op1 addi a4, a4, -1
  opl bne a4, x0, .Lloop

  /* Let the last pulses in, then check the sums and every entry point */
  wait_cycle 7000
  opl csrci mstatus, 8
  chk s5, 15
  chk s7, 1727494
  chk a3, 362
#if NUM_SLOTS >= 8
  chk tp, 4030900
#endif
  chk_log_aligned
  test_pass

  .balign BUNDLE_BYTES
irq_body:
  opl jalr x0, 0(t4)

  irq_handler
  irq_log_space 32
