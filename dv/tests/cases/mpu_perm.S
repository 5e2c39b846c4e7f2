/* Loads, stores and fetches against every MPU permission in both modes */

#include "mpu.inc"

  /* Load, store and call against regions 0 (data) and 1 (code) in the current mode */
  .macro mpu_case user, cfg
  .set .Lread, 1; .set .Lwrite, 1; .set .Lexec, 1
  .if \user
  .set .Lread, 0; .set .Lwrite, 0; .set .Lexec, 0
  .if (\cfg) & MPU_U
  .if (\cfg) & MPU_R; .set .Lread, 1; .endif
  .if (\cfg) & MPU_W; .set .Lwrite, 1; .endif
  .if (\cfg) & MPU_X; .set .Lexec, 1; .endif
  .endif
  .endif
  op1 addi a3, x0, 0x55
  bundle
.Lload\@:
  lw a3, 0(s3)
  endb
  expect_access .Lread, CAUSE_LOAD_ACCESS, .Lload\@, mpu_data
  .if .Lread
  chk a3, 0x11223344
  .else
  chk a3, 0x55
  .endif
  op1 addi s4, s4, 1
  bundle
.Lstore\@:
  sw s4, 4(s3)
  endb
  expect_access .Lwrite, CAUSE_STORE_ACCESS, .Lstore\@, mpu_data + 4
  opl jal ra, mpu_stub
  expect_access .Lexec, CAUSE_INSTR_ACCESS, mpu_stub, mpu_stub
  .endm

  .text
  .globl test_main
test_main:
  priv_install
  la32 s3, mpu_data

  /* Region 0 data, 1 the stub, 2 all code and 3 all data, for user mode */
  mpu_range 0, mpu_data, mpu_data + 255
  mpu_range 1, mpu_stub, mpu_stub + BUNDLE_BYTES - 1
  li32 a1, 0
  opl csrw CSR_MPUBASE(2), a1
  li32 a1, 0x000fffff
  opl csrw CSR_MPULIMIT(2), a1
  li32 a1, DTCM_BASE
  opl csrw CSR_MPUBASE(3), a1
  li32 a1, 0x001fffff
  opl csrw CSR_MPULIMIT(3), a1

  /* Read back a range and the fields */
  opl csrr a2, CSR_MPUBASE(0)
  chka a2, mpu_data
  opl csrr a2, CSR_MPULIMIT(1)
  chka a2, mpu_stub
  li32 a1, 0x0b0d0f0f
  opl csrw CSR_MPUCFG0, a1
  opl csrr a2, CSR_MPUCFG0
  chk a2, 0x0b0d0f0f
  chk s11, 0

  /* Every field combination, from machine and then from user mode */
  .irp cfg, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
  li32 a1, 0x0b0d0000 | (\cfg << 8) | \cfg
  opl csrw CSR_MPUCFG0, a1
  mpu_case 0, \cfg
  enter_user
  mpu_case 1, \cfg
  leave_user
  .set .Ltraps, .Ltraps + 1
  chk t3, CAUSE_ECALL_U
  .endr

  /* With no region holding an address, user mode is denied and machine mode is not */
  li32 a1, 1
  opl csrw CSR_MPUBASE(0), a1
  opl csrw CSR_MPULIMIT(0), x0
  la32 a1, mpu_data - 1
  opl csrw CSR_MPULIMIT(3), a1
  mpu_case 0, 0
  enter_user
  op1 addi a3, x0, 0x55
  bundle
.Lload_none:
  lw a3, 0(s3)
  endb
  expect_access 0, CAUSE_LOAD_ACCESS, .Lload_none, mpu_data
  chk a3, 0x55
  leave_user
  .set .Ltraps, .Ltraps + 1
  chk s11, .Ltraps
  test_pass

  stub mpu_stub
  priv_handler

  .data
  .balign 256
mpu_data:
  .word 0x11223344
  .space 252
