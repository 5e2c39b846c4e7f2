/* A fetch fault on a bundle inside a hardware-loop body */

#include "mpu.inc"

#define CSR_LPSTART0 0x7c4
#define CSR_LPEND0 0x7c6
#define CSR_LPCOUNT0 0x7c8

  .text
  .globl test_main
test_main:
  priv_install

  /* Region 0 holds the middle bundle without execute, 6 and 7 open the rest to user mode */
  mpu_range 0, .Lmiddle, .Lmiddle + BUNDLE_BYTES - 1
  opl csrw CSR_MPUBASE(6), x0
  li32 a1, 0x000fffff
  opl csrw CSR_MPULIMIT(6), a1
  li32 a1, DTCM_BASE
  opl csrw CSR_MPUBASE(7), a1
  li32 a1, 0x001fffff
  opl csrw CSR_MPULIMIT(7), a1
  li32 a1, 0x0b0d0000
  opl csrw CSR_MPUCFG1, a1
  li32 a1, MPU_U | MPU_R
  opl csrw CSR_MPUCFG0, a1
  chk s11, 0

  /* A loop of four passes set up through its CSRs, entered in user mode */
  la32 a1, .Lfirst
  opl csrw CSR_LPSTART0, a1
  la32 a1, .Lend
  opl csrw CSR_LPEND0, a1
  li32 a1, 4
  opl csrw CSR_LPCOUNT0, a1
  la32 ra, .Lend
  li32 t5, MSTATUS_MPP
  opl csrc mstatus, t5
  la32 t5, .Lfirst
  opl csrw mepc, t5
  opl mret

  /* The fault handler returns to ra, the last bundle of the body */
  bundle
.Lfirst:
  addi s1, s1, 1
  endb
  bundle
.Lmiddle:
  addi s7, s7, 1
  endb
  bundle
.Lend:
  addi s0, s0, 1
  endb
  chk s11, 4
  chk t3, CAUSE_INSTR_ACCESS
  chka t4, .Lmiddle
  chka gp, .Lmiddle
  leave_user
  chk s11, 5
  chk s1, 4
  chk s7, 0
  chk s0, 4
  test_pass

  priv_handler
