/* Interrupts into a loop whose divide shares its group with a device load */

#include "irq.inc"

#define DEV_FIFO 0x80010000
#define PASSES 60
#define PULSES 14
#define PULSE_SOURCE 6

/* FIFO words and quotients over the passes, and the handler's quotients */
#define FIFO_SUM 0x2fd3dd3a
#define QUOTIENT_SUM 8580784
#define HANDLER_SUM 760851

  .text
  .globl test_main
test_main:
  priv_install
  irq_install
  li32 s3, DEV_FIFO
  li32 a1, 1000003
  li32 a2, 7
  li32 a4, PASSES
  li32 t0, 700001
  li32 t1, 13
  opl csrsi mstatus, 8

  /* Divide in slot 0 and pop the FIFO in slot 1 of the same group */
  bundle
divide_load:
  divu s0, a1, a2
  lw a5, 0(s3)
  endb
  bundle
  add s7, s7, a5
  add s4, s4, s0
  endb
  bundle
  addi a1, a1, 37
  addi a4, a4, -1
  endb
  opl bne a4, x0, divide_load

  li32 a3, FIFO_SUM
  chkr s7, a3
  chk s4, QUOTIENT_SUM

  /* Let the last pulses in, then check the handler's divides and the entries */
  wait_count PULSES, 20000
  opl csrci mstatus, 8
  chk t2, HANDLER_SUM
  chk_log_aligned

  /* Check that no entry replaced the divide bundle, which follows a bundle without a divide */
  la32 a1, irq_log
  la32 a2, divide_load
  li32 a4, PULSES
.Lentries:
  op1 lw a5, 0(a1)
  chk a5, IRQ_CAUSE(PULSE_SOURCE)
  op1 lw a5, 8(a1)
  opl beq a5, a2, .Lentry_fail
  op1 addi a1, a1, 4 * LOG_WORDS
  op1 addi a4, a4, -1
  opl bne a4, x0, .Lentries
  test_pass

.Lentry_fail:
  op1 addi t5, x0, 100
  opl j test_fail

  .balign BUNDLE_BYTES
irq_body:
  bundle
  divu s6, t0, t1
  endb
  bundle
  add t2, t2, s6
  addi t0, t0, 1001
  endb
  opl jalr x0, 0(t4)

  irq_handler
  irq_log_space PULSES
