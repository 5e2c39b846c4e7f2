/* Interrupts into a loop of divides in either group of split bundles */

#include "irq.inc"

#define PASSES 70
#define PULSES 30
#define PULSE_SOURCE 6

/* Sums over the passes and over the entries */
#define QUOTIENT7_SUM 10033465
#define REMAINDER7_SUM 210
#define QUOTIENT3_SUM 23411465
#define REMAINDER3_SUM 70
#define HANDLER_QUOTIENTS 1648875
#define HANDLER_REMAINDERS 90

/*
 * Upper divide slot. It starts the second group of a split bundle on the paired builds, and
 * on the small build, whose slot HALF_SLOT has no divider, it is slot 1.
 */
#if NUM_SLOTS == 4
#define DIV_HIGH 1
#else
#define DIV_HIGH HALF_SLOT
#endif

  .text
  .globl test_main
test_main:
  priv_install
  irq_install
  li32 a1, 1000003
  li32 a2, 7
  li32 a3, 3
  li32 a4, PASSES
  li32 t0, 700001
  li32 t1, 13
  opl csrsi mstatus, 8

  /* Divide in both groups, then in the second group alone and in the first alone */
  bundle
both_groups:
  divu s0, a1, a2
  slot DIV_HIGH
  remu s1, a1, a2
  endb
  bundle
  add s7, s7, s0
  slot DIV_HIGH
  divu s9, a1, a3
  endb
  bundle
  remu tp, a1, a3
  slot DIV_HIGH
  add s3, s3, s1
  endb
  bundle
  add s4, s4, s9
  slot DIV_HIGH
  add a6, a6, tp
  endb
  bundle
  addi a1, a1, 97
  slot DIV_HIGH
  addi a4, a4, -1
  endb
  opl bne a4, x0, both_groups

  chk s7, QUOTIENT7_SUM
  chk s3, REMAINDER7_SUM
  chk s4, QUOTIENT3_SUM
  chk a6, REMAINDER3_SUM

  /* Let the last pulses in, then check the handler's own divides */
  wait_count PULSES, 20000
  opl csrci mstatus, 8
  chk t2, HANDLER_QUOTIENTS
  chk a0, HANDLER_REMAINDERS
  chk_log_aligned

  /* Check that no entry replaced the loop's first bundle, which follows a bundle without a divide */
  la32 a1, irq_log
  li32 a4, PULSES
.Lentries:
  op1 lw a5, 0(a1)
  chk a5, IRQ_CAUSE(PULSE_SOURCE)
  op1 lw a5, 8(a1)
  la32 a2, both_groups
  opl beq a5, a2, .Lentry_fail
  op1 addi a1, a1, 4 * LOG_WORDS
  op1 addi a4, a4, -1
  opl bne a4, x0, .Lentries
  test_pass

.Lentry_fail:
  op1 addi t5, x0, 100
  opl j test_fail

  /* Divide in both groups of lane 0, on operands of the handler's own */
  .balign BUNDLE_BYTES
irq_body:
  bundle
  divu s6, t0, t1
  slot DIV_HIGH
  remu t3, t0, t1
  endb
  bundle
  add t2, t2, s6
  addi t0, t0, 1001
  endb
  op1 add a0, a0, t3
  opl jalr x0, 0(t4)

  irq_handler
  irq_log_space PULSES
