/* Misaligned branch targets and fetches outside the ITCM */

#include "bundle.h"

#define W_BEQ_X0_X0_6 0x00000363
#define W_BNE_X0_X0_6 0x00001363
#define W_JAL_RA_6 0x006000ef

  .text
  .globl test_main
test_main:
  trap_record_install

  /* JALR to a target with bit 1 set, the link register stays */
  la32 t0, .Ljalr_base
  op1 addi ra, x0, 0x55
  bundle
  last
.Ljalr_site:
  jalr ra, 2(t0)
  endb
.Ljalr_base:
  chk s11, 1
  chk t3, CAUSE_INSTR_MISALIGNED
  chka t4, .Ljalr_site
  chka gp, .Ljalr_base + 2
  chk ra, 0x55

  /* Taken branch and JAL with an offset of 6 */
  bundle
  last
.Lbeq_site:
  .word W_BEQ_X0_X0_6
  endb
  chk s11, 2
  chk t3, CAUSE_INSTR_MISALIGNED
  chka t4, .Lbeq_site
  chka gp, .Lbeq_site + 6
  bundle
  last
.Ljal_site:
  .word W_JAL_RA_6
  endb
  chk s11, 3
  chk t3, CAUSE_INSTR_MISALIGNED
  chka gp, .Ljal_site + 6
  chk ra, 0x55

  /* A branch that is not taken raises nothing */
  bundle
  last
  .word W_BNE_X0_X0_6
  endb
  chk s11, 3

  /* Fetch from the DTCM, a device, and the ITCM aperture beyond every ITCM */
  .irp target, 0x00100000, 0x40000000, 0x000ffff0
  la32 t0, \target
  opl jalr ra, 0(t0)
  .endr
  chk s11, 6
  chk t3, CAUSE_INSTR_ACCESS
  chk t4, 0x000ffff0
  chk gp, 0x000ffff0

  test_pass

  /*
   * Fetch faults cannot return past the faulting slot, so this handler
   * records the trap and returns to the link address of the jump instead.
   */
  bundle
trap_record:
  last
  csrr t3, mcause
  endb
  opl csrr t4, mepc
  opl csrr gp, mtval
  op1 addi s11, s11, 1
  op1 addi t5, x0, CAUSE_INSTR_ACCESS
  opl beq t3, t5, .Lfetch_fault
  op1 addi t5, x0, CAUSE_ECALL_M
  opl bne t3, t5, .Lstep_over
  opl j test_trap_end
.Lstep_over:
  op1 addi t6, t4, 4
  opl csrw mepc, t6
  opl mret
.Lfetch_fault:
  opl csrw mepc, ra
  opl mret
