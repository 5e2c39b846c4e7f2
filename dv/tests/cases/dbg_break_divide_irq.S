/* Breakpoint and steps on a divide loop with an interrupt requested */

#include "irq.inc"

#define ENTRIES 10
#define LEVEL_SOURCE 5

/*
 * Passes before the first entry at most. A halt takes the boundary at which an entry was due,
 * and the debug sidecar resumes or steps six times before the first entry can come.
 */
#define FIRST_PASSES 6

  /*
   * Register use: s0 halves once per pass and the handler logs it at every entry. s4 ends
   * the loop, s1 points at the pass log, t2 counts the entries, and t0, t1 and s7 belong to
   * the handler's own divide.
   */

  .text
  .globl test_main
  .globl break_loop
test_main:
  priv_install
  irq_install
  la32 s1, pass_log
  li32 s3, 2
  li32 t0, 500000
  li32 t1, 13
  op1 lui s0, 0x80000

  /* Wait for the level source, so that it is requested when the loop starts */
.Lwait_level:
  opl csrr a5, mip
  op1 slli a5, a5, 20
  opl bge a5, x0, .Lwait_level
  opl csrsi mstatus, 8
  bundle
break_loop:
  divu s0, s0, s3
  last
  beq s4, x0, break_loop
  endb

  chk t2, ENTRIES
  chk s5, ENTRIES
  chk_log_aligned

  /* Check that the first entry comes after 1 to FIRST_PASSES passes and each later one after one more */
  la32 a1, pass_log
  la32 a2, irq_log
  op1 lw a5, 0(a1)
  op1 addi a5, a5, -1
  li32 a6, 0x40000000
  opl bgeu a5, a6, .Lpass_fail
  li32 a6, (0x80000000 >> FIRST_PASSES) - 1
  opl bltu a5, a6, .Lpass_fail
  li32 a4, ENTRIES
.Lentries:
  op1 lw a6, 0(a1)
  op1 lw a5, 0(a2)
  chk a5, IRQ_CAUSE(LEVEL_SOURCE)
  op1 lw a5, 8(a2)
  chka a5, break_loop
  bundle
  addi a1, a1, 4
  addi a2, a2, 4 * LOG_WORDS
  endb
  op1 srli a6, a6, 1
  op1 addi a4, a4, -1
  opl beq a4, x0, .Lentries_done
  op1 lw a5, 0(a1)
  opl bne a5, a6, .Lpass_fail
  opl j .Lentries
.Lentries_done:
  chkr s0, a6
  test_pass

  /* Fail with the entry's pass log word left in a5 */
.Lpass_fail:
  op1 addi t5, x0, 100
  opl j test_fail

  .balign BUNDLE_BYTES
irq_body:
  bundle
  divu s6, t0, t1
  endb
  bundle
  add s7, s7, s6
  addi t0, t0, 1001
  endb
  op1 sw s0, 0(s1)
  bundle
  addi s1, s1, 4
  addi t2, t2, 1
  endb
  op1 addi s6, x0, ENTRIES
  opl bne t2, s6, .Lbody_return
  op1 addi s4, x0, 1
  irq_mask_on_return
.Lbody_return:
  opl jalr x0, 0(t4)

  irq_handler
  irq_log_space ENTRIES

  .data
  .balign 4
pass_log:
  .space 4 * ENTRIES
