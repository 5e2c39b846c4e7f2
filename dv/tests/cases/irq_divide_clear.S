/* The divide let-through ends at a boundary commit without a request */

#include "irq.inc"

#define LEVEL_SOURCE 5
#define LEVEL_PRIORITY 1
#define ENTRIES 4

  /*
   * Register use: a1 to a3 are divide operands, a4 holds the source's priority, s9 the
   * mie.MEIE bit. The handler returns with mstatus.MIE clear, so each case sets it again.
   */

  .text
  .globl test_main
test_main:
  priv_install
  irq_install
  li32 a1, 1000003
  li32 a2, 7
  li32 a3, 3
  op1 addi a4, x0, LEVEL_PRIORITY
  li32 s9, MIE_MEIE

  /*
   * Let a divide go ahead while the source is requested. The entry then takes the place of
   * the next bundle, although that bundle divides as well.
   */
  opl csrsi mstatus, 8
  op1 divu s0, a1, a2
  bundle
held_back:
  divu s1, a1, a3
  endb
  chk s5, 1

  /* Clear mstatus.MIE in the bundle that goes ahead, so the next boundary commit clears the flag */
  opl csrsi mstatus, 8
  bundle
  divu s0, a1, a2
  last
  csrci mstatus, 8
  endb
  opl csrsi mstatus, 8
  op1 divu s1, a1, a3
  bundle
after_mie:
  addi s7, s7, 1
  endb
  chk s5, 2

  /* The same with mie.MEIE */
  opl csrsi mstatus, 8
  bundle
  divu s0, a1, a2
  last
  csrc mie, s9
  endb
  opl csrs mie, s9
  op1 divu s1, a1, a3
  bundle
after_meie:
  addi s7, s7, 1
  endb
  chk s5, 3

  /* The same with the level raised to the source's priority, so no request is made */
  opl csrsi mstatus, 8
  bundle
  divu s0, a1, a2
  last
  csrw CSR_MINTLEVEL, a4
  endb
  opl csrw CSR_MINTLEVEL, x0
  op1 divu s1, a1, a3
  bundle
after_level:
  addi s7, s7, 1
  endb
  chk s5, ENTRIES

  /* Check the divides and where each entry went in */
  chk s0, 1000003 / 7
  chk s1, 1000003 / 3
  chk s7, ENTRIES - 1
  la32 a1, irq_log
  op1 lw a5, 8(a1)
  chka a5, held_back
  op1 lw a5, 8 + 4 * LOG_WORDS(a1)
  chka a5, after_mie
  op1 lw a5, 8 + 8 * LOG_WORDS(a1)
  chka a5, after_meie
  op1 lw a5, 8 + 12 * LOG_WORDS(a1)
  chka a5, after_level
  la32 a1, irq_log
  li32 a6, ENTRIES
.Lcauses:
  op1 lw a5, 0(a1)
  chk a5, IRQ_CAUSE(LEVEL_SOURCE)
  op1 addi a1, a1, 4 * LOG_WORDS
  op1 addi a6, a6, -1
  opl bne a6, x0, .Lcauses
  test_pass

  .balign BUNDLE_BYTES
irq_body:
  irq_mask_on_return
  opl jalr x0, 0(t4)

  irq_handler
  irq_log_space ENTRIES
