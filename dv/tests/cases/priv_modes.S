/* ECALL from both modes, MRET into user mode and back, MPP handling */

#include "priv.inc"

  .text
  .globl test_main
test_main:
  priv_install
  mpu_open_user
  li32 s3, 0x1888

  /* MPP holds 0 and 3 as written */
  li32 a1, MSTATUS_MPP
  opl csrc mstatus, a1
  opl csrr a3, mstatus
  op1 and a3, a3, a1
  chk a3, 0
  opl csrs mstatus, a1
  opl csrr a3, mstatus
  op1 and a3, a3, a1
  chk a3, MSTATUS_MPP

  /* ECALL from machine mode, with work in an earlier slot */
  op1 addi a7, x0, 0
  bundle
  addi s6, x0, 1
  last
.Lecall_m:
  ecall
  endb
  chk s11, 1
  chk t3, CAUSE_ECALL_M
  chka t4, .Lecall_m
  chk gp, 0
  chk s6, 1
  chk_mpp 3

  /* MRET with MPP 3 stays in machine mode, and MPP then reads 0 */
  li32 a1, MSTATUS_MPP
  opl csrs mstatus, a1
  la32 a2, .Lstay_m
  opl csrw mepc, a2
  opl mret
.Lstay_m:
  opl csrr a3, mscratch
  chk s11, 1
  opl csrr a3, mstatus
  op1 and a3, a3, a1
  chk a3, 0

  /* MRET with MPP 0 enters user mode, where a CSR read traps */
  enter_user
  bundle
  addi s6, x0, 2
  last
.Lcsr_u:
  csrr a3, mscratch
  endb
  chk s11, 2
  chk t3, CAUSE_ILLEGAL
  chka t4, .Lcsr_u
  chk s6, 2
  chk_mpp 0

  /* ECALL from user mode, back in machine mode after it */
  bundle
  addi s6, x0, 3
  last
.Lecall_u:
  ecall
  endb
  chk s11, 3
  chk t3, CAUSE_ECALL_U
  chka t4, .Lecall_u
  chk gp, 0
  chk s6, 3
  chk_mpp 0
  opl csrr a3, mscratch
  chk s11, 3

  /* EBREAK and MRET from user mode */
  enter_user
  bundle
  addi s6, x0, 4
  last
.Lebreak_u:
  ebreak
  endb
  chk s11, 4
  chk t3, CAUSE_BREAKPOINT
  chka t4, .Lebreak_u
  chk_mpp 0
  bundle
  addi s6, x0, 5
  last
.Lmret_u:
  mret
  endb
  chk s11, 5
  chk t3, CAUSE_ILLEGAL
  chka t4, .Lmret_u
  chk gp, W_MRET
  chk s6, 5
  leave_user
  chk s11, 6
  chk t3, CAUSE_ECALL_U

  /* MIE goes to MPIE on a user-mode trap and comes back with MRET */
  opl csrsi mstatus, 8
  enter_user
  leave_user
  chk s11, 7
  op1 and a3, s8, s3
  chk a3, 0x0080
  opl csrr a4, mstatus
  op1 and a3, a4, s3
  chk a3, 0x0088
  opl csrci mstatus, 8

  /* MRET into user mode inside a bundle runs the rest of that bundle only */
  li32 t5, MSTATUS_MPP
  opl csrc mstatus, t5
  la32 t5, .Lmid_u
  opl csrw mepc, t5
  opl mret
  bundle
  addi s6, x0, 0x66
  last
.Lmid_u:
  addi s7, x0, 0x77
  endb
  chk s6, 5
  chk s7, 0x77
  opl csrr a3, mie
  chk t3, CAUSE_ILLEGAL
  chk s11, 8
  leave_user
  chk s11, 9

  /* A user-mode fault on a load returns to user mode */
  enter_user
  op1 lw a3, 0(x0)
  opl csrr a3, mtval
  leave_user
  chk s11, 12

  test_pass

  priv_handler
