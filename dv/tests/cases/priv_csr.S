/* Every CSR access from user mode traps, and machine mode reads each one */

#include "priv.inc"

  .set .Ltraps, 0

  /* One access from user mode, which must trap and leave a3 alone */
  .macro user_access csr, funct3, source, word
  .set .Ltraps, .Ltraps + 1
  op1 addi a3, x0, 0x55
  bundle
  last
.Lsite\@:
  .word \word
  endb
  chk s11, .Ltraps
  chk t3, CAUSE_ILLEGAL
  chka t4, .Lsite\@
  chk gp, \word
  chk a3, 0x55
  .endm

  /* A read into a3 and a write from a1 of one CSR */
  .macro user_csr csr
  user_access \csr, 2, 0, ((\csr) << 20) | (2 << 12) | (13 << 7) | 0x73
  user_access \csr, 1, 11, ((\csr) << 20) | (11 << 15) | (1 << 12) | 0x73
  .endm

  /* The other four forms, which write when their source is not zero */
  .macro user_forms csr
  user_access \csr, 3, 11, ((\csr) << 20) | (11 << 15) | (3 << 12) | (13 << 7) | 0x73
  user_access \csr, 5, 7, ((\csr) << 20) | (7 << 15) | (5 << 12) | (13 << 7) | 0x73
  user_access \csr, 6, 0, ((\csr) << 20) | (6 << 12) | (13 << 7) | 0x73
  user_access \csr, 7, 1, ((\csr) << 20) | (1 << 15) | (7 << 12) | (13 << 7) | 0x73
  .endm

  /* A read in machine mode, which must not trap */
  .macro machine_read csr
  opl csrrs a3, \csr, x0
  chk s11, .Ltraps
  .endm

  .text
  .globl test_main
test_main:
  priv_install
  mpu_open_user
  li32 a1, 0x1234
  opl csrw mscratch, a1

  /* Machine mode reads every built CSR */
  .irp csr, 0x300, 0x301, 0x304, 0x305, 0x340, 0x341, 0x342, 0x343, 0x344, 0xb00, 0xb02, 0xb80, 0xb82, 0xf11, 0xf12, 0xf13, 0xf14
  machine_read \csr
  .endr

  /* User mode reaches none of them, nor the unit and user-counter addresses */
  enter_user
  li32 a1, -1
  .irp csr, 0x300, 0x301, 0x304, 0x305, 0x340, 0x341, 0x342, 0x343, 0x344, 0xb00, 0xb02, 0xb80, 0xb82, 0xf11, 0xf12, 0xf13, 0xf14
  user_csr \csr
  .endr
  .irp csr, 0x7c0, 0x7c4, 0x7c5, 0x7c6, 0x7c7, 0x7c8, 0x7c9, 0x7d0, 0x7d7, 0x7d8, 0x7df, 0x7e0, 0x7e1, 0xc00, 0xc01, 0xc02, 0xc80, 0xc82
  user_csr \csr
  .endr
  user_forms 0x340
  user_forms 0x300
  user_forms 0xf14

  /* Back in machine mode nothing has changed */
  leave_user
  .set .Ltraps, .Ltraps + 1
  chk s11, .Ltraps
  chk t3, CAUSE_ECALL_U
  opl csrr a3, mscratch
  chk a3, 0x1234

  test_pass

  priv_handler
