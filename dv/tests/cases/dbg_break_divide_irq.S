/* Breakpoint and steps on a divide loop with an interrupt requested */

#include "irq.inc"

#define PASSES 10
#define LEVEL_SOURCE 5

/* s0 after PASSES passes */
#define LOOP_END (0x80000000 >> PASSES)

  /*
   * Register use: s0 halves once per pass and the handler logs it at every entry. The loop
   * ends only after PASSES passes, so a loop that makes no progress runs into the cycle limit.
   * s4 ends the loop, s1 points at the pass log, t2 counts the entries, and t0, t1 and s7
   * belong to the handler's own divide.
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

  chk t2, PASSES
  chk s5, PASSES
  chk s0, LOOP_END >> 1
  chk_log_aligned

  /* Check that every entry comes after exactly one more pass, halts and steps included */
  la32 a1, pass_log
  la32 a2, irq_log
  li32 a4, PASSES
  op1 lui a6, 0x40000
.Lentries:
  op1 lw a5, 0(a1)
  opl bne a5, a6, .Lpass_fail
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
  opl bne a4, x0, .Lentries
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

  /* End the loop once s0 has halved PASSES times */
  op1 lui s6, LOOP_END >> 12
  opl bltu s6, s0, .Lbody_return
  op1 addi s4, x0, 1
  irq_mask_on_return
.Lbody_return:
  opl jalr x0, 0(t4)

  irq_handler
  irq_log_space PASSES

  .data
  .balign 4
pass_log:
  .space 4 * PASSES
