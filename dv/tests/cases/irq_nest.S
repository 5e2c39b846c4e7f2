/* Interrupts nested three deep, each level restored by MRET */

#include "irq.inc"

  .text
  .globl test_main
test_main:
  priv_install
  irq_install
  la32 s3, nest_seen
  opl csrsi mstatus, 8
  wait_count 3, 6000
  chk_log 0, 4, 0x02
  chk_log 1, 10, 0x25
  chk_log 2, 40, 0x59
  opl csrr a2, CSR_MINTLEVEL
  chk a2, 0

  /* Each outer handler saw the level that MRET of the inner one restored */
  op1 lw a2, 0(s3)
  chk a2, 0x22
  op1 lw a2, 4(s3)
  chk a2, 0x55
  opl csrci mstatus, 8
  test_pass

  /*
   * Sources 4 and 10 open MIE and wait for the next deeper entry to come and
   * go, then record the level.
   */
  .balign BUNDLE_BYTES
irq_body:
  op1 addi s6, x0, 16 + 4
  opl beq t3, s6, 1f
  op1 addi s6, x0, 16 + 10
  opl beq t3, s6, 2f
  opl jalr x0, 0(t4)
1:
  op1 addi s6, x0, 3
  opl csrsi mstatus, 8
3:
  opl blt s5, s6, 3b
  opl csrci mstatus, 8
  opl csrr s6, CSR_MINTLEVEL
  op1 sw s6, 0(s3)
  opl jalr x0, 0(t4)
2:
  op1 addi s6, x0, 3
  opl csrsi mstatus, 8
4:
  opl blt s5, s6, 4b
  opl csrci mstatus, 8
  opl csrr s6, CSR_MINTLEVEL
  op1 sw s6, 4(s3)
  opl jalr x0, 0(t4)

  irq_handler
  irq_log_space 8

  .data
  .balign 4
nest_seen:
  .word 0, 0
