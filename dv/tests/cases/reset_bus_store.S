/* Device stores that a bus reset cuts end in the bus-error interrupt */

#include "irq.inc"

#define DEV_WRITE 0x80009800
#define ROUNDS 40

  /* Offset from the window base plus 0x800 */
#define IRQ_PENDING1 0x00c

  .text
  .globl test_main
test_main:
  priv_install
  irq_install
  li32 s1, DEV_WRITE
  la32 s4, LRW_BASE + 0x800
  li32 a0, ROUNDS
  opl csrsi mstatus, 8

  /* Word and halfword device stores, never read back */
  .globl reset_site
reset_site:
  op1 sw a0, 0(s1)
  op1 sh a0, 6(s1)
  bundle
  addi s1, s1, 8
  addi a0, a0, -1
  endb
  opl bne a0, x0, reset_site

  /* Give the last stores time to return */
  spin 200
  opl csrci mstatus, 8
  test_pass

  /* Clear the flag, and order the clear before MRET */
  .balign BUNDLE_BYTES
irq_body:
  li32 s6, 0x80000000
  op1 sw s6, IRQ_PENDING1(s4)
  op1 lw s6, IRQ_PENDING1(s4)
  opl fence
  opl jr t4

  irq_handler
  irq_log_space 16
