/* An interrupt that waits when a device load would issue ahead of a divide in its group */

#include "irq.inc"

#define DEV_FIFO 0x80010000
#define PASSES 4
#define LEVEL_SOURCE 5

/* FIFO words and quotients over the passes */
#define FIFO_SUM 0xfe1e3436
#define QUOTIENT_SUM 571460

  /*
   * Register use: s3 points at the FIFO, a1 and a2 are the divide operands and a4 counts the
   * passes. The handler returns with mstatus.MIE clear, so each pass sets it again and the
   * request is waiting when the pass's load would issue.
   */

  .text
  .globl test_main
test_main:
  priv_install
  irq_install
  li32 s3, DEV_FIFO
  li32 a1, 1000003
  li32 a2, 7
  li32 a4, PASSES

  /* The load stays off the bus, so its divide does not commit and the entry replaces the group */
.Lpass:
  opl csrsi mstatus, 8
  bundle
load_first:
  lw a5, 0(s3)
  divu s0, a1, a2
  endb
  bundle
  add s7, s7, a5
  add s4, s4, s0
  endb
  bundle
  addi a1, a1, 37
  addi a4, a4, -1
  endb
  opl bne a4, x0, .Lpass

  li32 a3, FIFO_SUM
  chkr s7, a3
  li32 a3, QUOTIENT_SUM
  chkr s4, a3
  chk s5, PASSES
  chk_log_aligned

  /* Check that every entry took the place of the load's bundle */
  la32 a1, irq_log
  li32 a4, PASSES
.Lentries:
  op1 lw a5, 0(a1)
  chk a5, IRQ_CAUSE(LEVEL_SOURCE)
  op1 lw a5, 8(a1)
  chka a5, load_first
  op1 addi a1, a1, 4 * LOG_WORDS
  op1 addi a4, a4, -1
  opl bne a4, x0, .Lentries
  test_pass

  .balign BUNDLE_BYTES
irq_body:
  irq_mask_on_return
  opl jalr x0, 0(t4)

  irq_handler
  irq_log_space PASSES
