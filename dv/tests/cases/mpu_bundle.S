/* MPU bounds written inside a bundle hold the whole bundle, for fetches and for data */

#include "mpu.inc"

  .text
  .globl test_main
test_main:
  priv_install
  la32 s3, bundle_data
  la32 s5, bundle_data + 2 * BUNDLE_BYTES

  /*
   * Region 0 holds two bundles of data, written with a base one word into the first and a
   * limit at the start of the second. Region 1 holds the code up to the edge bundle, written
   * as its slot 0 word, and region 4 the edge2 bundle, written as its last slot's word.
   */
  mpu_range 0, bundle_data + 4, bundle_data + BUNDLE_BYTES
  opl csrw CSR_MPUBASE(1), x0
  la32 a1, edge
  opl csrw CSR_MPULIMIT(1), a1
  mpu_range 4, edge2 + 4 * LAST_SLOT, edge2 + 4 * LAST_SLOT
  li32 a1, ((MPU_U | MPU_X) << 8) | MPU_U | MPU_R | MPU_W
  opl csrw CSR_MPUCFG0, a1
  li32 a1, MPU_U | MPU_X
  opl csrw CSR_MPUCFG1, a1

  /* The bounds read back as bundle addresses */
  opl csrr a2, CSR_MPUBASE(0)
  chka a2, bundle_data
  opl csrr a2, CSR_MPULIMIT(0)
  chka a2, bundle_data + BUNDLE_BYTES
  opl csrr a2, CSR_MPULIMIT(1)
  chka a2, edge
  opl csrr a2, CSR_MPUBASE(4)
  chka a2, edge2
  opl csrr a2, CSR_MPULIMIT(4)
  chka a2, edge2
  chk s11, 0
  enter_user

  /* Below the written base and up to the last byte of the limit bundle, loads and stores pass */
  op1 addi a3, x0, 0x55
  op1 lw a3, 0(s3)
  expect_access 1, 0, 0, 0
  chk a3, 0x01020304
  op1 lw a3, -4(s5)
  expect_access 1, 0, 0, 0
  chk a3, 0x0d0e0f10
  op1 lbu a3, -1(s5)
  expect_access 1, 0, 0, 0
  chk a3, 0x0d
  li32 a4, 0x600d
  op1 sw a4, BUNDLE_BYTES + 4(s3)
  expect_access 1, 0, 0, 0
  op1 lw a3, BUNDLE_BYTES + 4(s3)
  chk a3, 0x600d

  /* One byte beyond either end is denied */
  op1 addi a3, x0, 0x55
  bundle
.Lload_above:
  lw a3, 0(s5)
  endb
  expect_access 0, CAUSE_LOAD_ACCESS, .Lload_above, bundle_data + 2 * BUNDLE_BYTES
  chk a3, 0x55
  bundle
.Lload_below:
  lb a3, -1(s3)
  endb
  expect_access 0, CAUSE_LOAD_ACCESS, .Lload_below, bundle_data - 1
  chk a3, 0x55

  /* Every slot of the edge bundles runs, and the bundle after the limit is denied */
  opl jal ra, edge
  expect_access 1, 0, 0, 0
  chk s6, 1
  opl jal ra, edge_beyond
  expect_access 0, CAUSE_INSTR_ACCESS, edge_beyond, edge_beyond
  opl jal ra, edge2
  expect_access 1, 0, 0, 0
  chk s7, 1
  leave_user
  .set .Ltraps, .Ltraps + 1
  chk t3, CAUSE_ECALL_U
  test_pass

  priv_handler

  /* Code past the handler, so that only these bundles sit at the region ends */
  bundle
edge:
  addi s6, s6, 1
  last
  jalr x0, 0(ra)
  endb
  stub edge_beyond
  bundle
edge2:
  addi s7, s7, 1
  last
  jalr x0, 0(ra)
  endb

  .data
  .balign 256
  .space 256
bundle_data:
  .word 0x01020304
  .space 2 * BUNDLE_BYTES - 8
  .word 0x0d0e0f10
  .space 256
