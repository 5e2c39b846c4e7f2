/* Level and edge sources, priorities, equal priorities, the level and the enables */

#include "irq.inc"

  .text
  .globl test_main
test_main:
  priv_install
  irq_install

  /* A level source is taken, and its handler returns with MIE clear */
  opl csrsi mstatus, 8
  wait_count 1, 4000
  chk_log 0, 5, 0x03
  opl csrr a2, CSR_MINTLEVEL
  chk a2, 0
  opl csrr a2, mstatus
  op1 andi a2, a2, 8
  chk a2, 0
  wait_cycle 1500
  opl csrsi mstatus, 8
  spin 100
  chk s5, 1

  /* An edge held while MIE is clear; disabled and priority-0 sources never enter */
  opl csrci mstatus, 8
  wait_cycle 2400
  opl csrsi mstatus, 8
  wait_count 2, 2000
  spin 100
  chk s5, 2
  chk_log 1, 9, 0x03

  /* Highest priority first, and the lower number of two equal priorities */
  opl csrci mstatus, 8
  wait_cycle 3400
  opl csrsi mstatus, 8
  wait_count 6, 2000
  chk_log 2, 31, 0x07
  chk_log 3, 12, 0x04
  chk_log 4, 20, 0x04
  chk_log 5, 30, 0x02

  /* A priority equal to the level waits until the level drops below it */
  li32 a1, 6
  opl csrw CSR_MINTLEVEL, a1
  wait_cycle 4700
  chk s5, 6
  li32 a1, 5
  opl csrw CSR_MINTLEVEL, a1
  wait_count 7, 2000
  chk_log 6, 3, 0x56
  opl csrr a2, CSR_MINTLEVEL
  chk a2, 0x55
  wait_cycle 5300
  opl csrw CSR_MINTLEVEL, x0
  opl csrsi mstatus, 8

  /* Nothing enters while mie.MEIE is clear */
  li32 a1, MIE_MEIE
  opl csrc mie, a1
  wait_cycle 5800
  chk s5, 7
  opl csrs mie, a1
  wait_count 8, 2000
  chk_log 7, 9, 0x03

  opl csrci mstatus, 8
  chk_log_aligned
  test_pass

  /* Level sources 3 and 5 return with MIE clear, so they do not enter again */
  .balign BUNDLE_BYTES
irq_body:
  op1 addi s6, x0, 16 + 5
  opl beq t3, s6, 1f
  op1 addi s6, x0, 16 + 3
  opl bne t3, s6, 2f
1:
  irq_mask_on_return
2:
  opl jalr x0, 0(t4)

  irq_handler
  irq_log_space 16
