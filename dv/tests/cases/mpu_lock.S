/* Locked MPU regions bind machine mode and keep their settings */

#include "mpu.inc"

  .text
  .globl test_main
test_main:
  priv_install
  la32 s3, lock_data

  /* Region 0 empty, 1 locked data, 2 locked stub without execute, 6 and 7 for user mode */
  li32 a1, 1
  opl csrw CSR_MPUBASE(0), a1
  opl csrw CSR_MPULIMIT(0), x0
  mpu_range 1, lock_data, lock_data + 255
  mpu_range 2, lock_stub, lock_stub + BUNDLE_BYTES - 1
  opl csrw CSR_MPUBASE(6), x0
  li32 a1, 0x000fffff
  opl csrw CSR_MPULIMIT(6), a1
  li32 a1, DTCM_BASE
  opl csrw CSR_MPUBASE(7), a1
  li32 a1, 0x001fffff
  opl csrw CSR_MPULIMIT(7), a1
  li32 a1, 0x0b0d0000
  opl csrw CSR_MPUCFG1, a1
  li32 a1, 0x00818903
  opl csrw CSR_MPUCFG0, a1
  chk s11, 0

  /* Machine mode may read the locked region but not write it */
  op1 lw a3, 0(s3)
  chk a3, 0x5a5a0001
  op1 addi s4, x0, 0x44
  bundle
.Lstore_m:
  sw s4, 4(s3)
  endb
  expect_access 0, CAUSE_STORE_ACCESS, .Lstore_m, lock_data + 4

  /* A locked region ignores writes to its range and fields, lock bit included */
  opl csrw CSR_MPUBASE(1), x0
  opl csrw CSR_MPULIMIT(1), x0
  opl csrw CSR_MPUCFG0, x0
  li32 a1, 0x00008000
  opl csrc CSR_MPUCFG0, a1
  opl csrr a2, CSR_MPUBASE(1)
  chka a2, lock_data
  opl csrr a2, CSR_MPULIMIT(1)
  chka a2, lock_data + 256 - BUNDLE_BYTES
  opl csrr a2, CSR_MPUCFG0
  chk a2, 0x00818900
  chk s11, .Ltraps

  /* Machine mode may not run code from a locked region without execute */
  opl jal ra, lock_stub
  expect_access 0, CAUSE_INSTR_ACCESS, lock_stub, lock_stub

  /* A lower-numbered unlocked region decides before the locked one */
  mpu_range 0, lock_data, lock_data + 255
  li32 a1, 0x03
  opl csrs CSR_MPUCFG0, a1
  bundle
.Lstore_open:
  sw s4, 8(s3)
  endb
  expect_access 1, 0, 0, 0
  opl jal ra, lock_stub
  expect_access 0, CAUSE_INSTR_ACCESS, lock_stub, lock_stub
  li32 a1, 1
  opl csrw CSR_MPUBASE(0), a1
  opl csrw CSR_MPULIMIT(0), x0
  bundle
.Lstore_closed:
  sw s4, 12(s3)
  endb
  expect_access 0, CAUSE_STORE_ACCESS, .Lstore_closed, lock_data + 12

  /* User mode gets what the locked region grants to it */
  enter_user
  op1 lw a3, 8(s3)
  chk a3, 0x44
  bundle
.Lstore_u:
  sw s4, 4(s3)
  endb
  expect_access 0, CAUSE_STORE_ACCESS, .Lstore_u, lock_data + 4
  opl jal ra, lock_stub
  expect_access 0, CAUSE_INSTR_ACCESS, lock_stub, lock_stub
  leave_user
  .set .Ltraps, .Ltraps + 1
  chk s11, .Ltraps
  chk t3, CAUSE_ECALL_U
  test_pass

  stub lock_stub
  priv_handler

  .data
  .balign 256
lock_data:
  .word 0x5a5a0001
  .space 252
