/* Interrupts into a loop of one divide bundle */

#include "irq.inc"

#define PULSES 12
#define PASSES 16
#define ENTRIES (PULSES + PASSES)
#define LEVEL_SOURCE 5
#define PULSE_SOURCE 6
#define HANDLER_SUM 1106014

/* s0 after PASSES passes of the level loop */
#define LEVEL_END (0x80000000 >> PASSES)

  /*
   * Register use: s0 halves once per pass, and the handler logs it at every entry. A pulse
   * entry also sets it back to 2^31, so a logged 2^(31-n) means n passes since the previous
   * return. The level loop ends only after PASSES passes, so a loop that makes no progress
   * runs into the cycle limit. s4 ends a loop, s1 points at the pass log, a3 and t2 count the
   * entries of each source, and t0, t1 and s7 belong to the handler's own divide.
   */

  .text
  .globl test_main
test_main:
  priv_install
  irq_install
  la32 s1, pass_log
  li32 s3, 2
  li32 t0, 500000
  li32 t1, 13
  op1 lui s0, 0x80000

  /* Run the pulse loop with the level source below the interrupt level */
  op1 addi a5, x0, 1
  opl csrw CSR_MINTLEVEL, a5
  opl csrsi mstatus, 8
  bundle
pulse_loop:
  divu s0, s0, s3
  last
  beq s4, x0, pulse_loop
  endb
  chk a3, PULSES
  chk t2, 0

  /* Wait for the level source, then run the loop with it requested at every return */
  op1 addi s4, x0, 0
  op1 lui s0, 0x80000
  opl csrw CSR_MINTLEVEL, x0
.Lwait_level:
  opl csrr a5, mip
  op1 slli a5, a5, 20
  opl bge a5, x0, .Lwait_level
  opl csrsi mstatus, 8
  bundle
level_loop:
  divu s0, s0, s3
  last
  beq s4, x0, level_loop
  endb

  /* Check the counts, the pass after the last return and the handler's quotients */
  chk t2, PASSES
  chk s5, ENTRIES
  chk s0, LEVEL_END >> 1
  chk s7, HANDLER_SUM
  chk_log_aligned

  /* Check that every pulse entry comes after 1 to 31 passes, in place of the loop bundle */
  la32 a1, pass_log
  la32 a2, irq_log
  li32 a4, PULSES
  op1 lui a6, 0x40000
.Lpulse_entries:
  op1 lw a5, 0(a1)
  op1 addi a5, a5, -1
  opl bgeu a5, a6, .Lpass_fail
  op1 lw a5, 0(a2)
  chk a5, IRQ_CAUSE(PULSE_SOURCE)
  op1 lw a5, 8(a2)
  chka a5, pulse_loop
  bundle
  addi a1, a1, 4
  addi a2, a2, 4 * LOG_WORDS
  endb
  op1 addi a4, a4, -1
  opl bne a4, x0, .Lpulse_entries

  /* Check that every level entry comes after exactly one more pass */
  li32 a4, PASSES
.Llevel_entries:
  op1 lw a5, 0(a1)
  opl bne a5, a6, .Lpass_fail
  op1 srli a6, a6, 1
  op1 lw a5, 0(a2)
  chk a5, IRQ_CAUSE(LEVEL_SOURCE)
  op1 lw a5, 8(a2)
  chka a5, level_loop
  bundle
  addi a1, a1, 4
  addi a2, a2, 4 * LOG_WORDS
  endb
  op1 addi a4, a4, -1
  opl bne a4, x0, .Llevel_entries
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
  op1 addi s1, s1, 4
  op1 addi s6, x0, 16 + PULSE_SOURCE
  opl beq t3, s6, .Lpulse_entry

  /* End the level loop once s0 has halved PASSES times */
  op1 addi t2, t2, 1
  op1 lui s6, LEVEL_END >> 12
  opl bltu s6, s0, .Lbody_return
  op1 addi s4, x0, 1
  irq_mask_on_return
  opl j .Lbody_return

  /* End the pulse loop after the last pulse */
.Lpulse_entry:
  op1 lui s0, 0x80000
  op1 addi a3, a3, 1
  op1 addi s6, x0, PULSES
  opl bne a3, s6, .Lbody_return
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
