/* Interrupts into a loop of one divide bundle in user mode */

#include "irq.inc"

#define PASSES 12
#define LEVEL_SOURCE 5
#define MSTATUS_MPIE 0x80
#define HANDLER_SUM 466614

/* s0 after PASSES passes */
#define LOOP_END (0x80000000 >> PASSES)

  /*
   * Register use: s0 halves once per pass and the handler logs it at every entry. The loop
   * ends only after PASSES passes, so a loop that makes no progress runs into the cycle limit.
   * s4 ends the loop, s1 points at the pass log, t2 counts the entries, s9 sums the saved
   * mstatus.MPP, and t0, t1 and s7 belong to the handler's own divide.
   */

  .text
  .globl test_main
test_main:
  priv_install
  mpu_open_user
  irq_install
  la32 s1, pass_log
  li32 s3, 2
  li32 t0, 500000
  li32 t1, 13
  op1 lui s0, 0x80000
  op1 addi a7, x0, 0

  /* Enter user mode with mstatus.MIE set by the return, the source already requested */
  li32 t5, MSTATUS_MPIE
  opl csrs mstatus, t5
  enter_user
  bundle
user_loop:
  divu s0, s0, s3
  last
  beq s4, x0, user_loop
  endb
  leave_user

  /* Check the counts, the pass after the last return and the handler's quotients */
  chk t2, PASSES
  chk s5, PASSES
  chk s0, LOOP_END >> 1
  chk s7, HANDLER_SUM
  chk s9, 0
  chk s11, 1
  chk t3, CAUSE_ECALL_U
  chk_log_aligned

  /* Check that every entry comes from user mode after exactly one more pass */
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
  chka a5, user_loop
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

  /* Sum the privilege that each entry came from */
  op1 lw s6, 12(sp)
  op1 srli s6, s6, 11
  op1 andi s6, s6, 3
  op1 add s9, s9, s6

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
