/* MPU faults in a memory slot with work in the other slots of the bundle */

#include "mpu.inc"

  .text
  .globl test_main
test_main:
  priv_install
  la32 s3, open_data
  la32 s7, closed_data

  /* Region 0 read-only for user mode, 6 and 7 for the rest of user mode */
  mpu_range 0, closed_data, closed_data + 255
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
  enter_user


  /* Slot 0 stores, slot 1 faults, and no later slot commits */
  li32 s4, 0x600d
  op1 addi s9, x0, 0
  bundle
  sw s4, 0(s3)
  slot 1
#if NUM_SLOTS > 2
.Lstore_1:
  sw s4, 0(s7)
  addi s9, x0, 5
#else
.Lstore_1:
  sw s4, 0(s7)
#endif
#if NUM_SLOTS >= 8
  slot HALF_SLOT
  addi s9, x0, 6
  addi a3, x0, 7
#endif
  endb
  .set .Ltraps, .Ltraps + 1
  chk s11, .Ltraps
  chk t3, CAUSE_STORE_ACCESS
  chka t4, .Lstore_1
  chka gp, closed_data
  chk s10, 0
#if NUM_SLOTS >= 8
  chk s9, 6
  chk a3, 7
#elif NUM_SLOTS > 2
  chk s9, 5
#endif
  op1 lw a2, 0(s3)
  chk a2, 0x600d

  /* Slot 0 faults before the load in slot 1, which runs after the return */
  op1 addi s9, x0, 0
  bundle
.Lstore_0:
  sw s4, 4(s7)
  lw s9, 0(s3)
#if NUM_SLOTS >= 8
  slot HALF_SLOT
  addi a2, x0, 9
#endif
  endb
  .set .Ltraps, .Ltraps + 1
  chk s11, .Ltraps
  chk t3, CAUSE_STORE_ACCESS
  chka t4, .Lstore_0
  chka gp, closed_data + 4
  chk s10, 0
  chk s9, 0x600d
#if NUM_SLOTS >= 8
  chk a2, 9
#endif

  /* A read-only region lets the same bundle load in both slots */
  bundle
  lw a3, 0(s7)
  lw a2, 4(s7)
  endb
  chk a3, 0x0c0c0001
  chk a2, 0x0c0c0002
  chk s11, .Ltraps

  /* Entry in the middle of a bundle that may not run faults at that slot */
  leave_user
  .set .Ltraps, .Ltraps + 1
  li32 a1, MPU_U | MPU_R | ((MPU_U | MPU_R) << 8)
  opl csrw CSR_MPUCFG0, a1
  mpu_range 1, slot_stub, slot_stub + BUNDLE_BYTES - 1
  enter_user
  la32 a1, slot_stub + 4
  opl jalr ra, 0(a1)
  expect_access 0, CAUSE_INSTR_ACCESS, slot_stub + 4, slot_stub + 4
  leave_user
  .set .Ltraps, .Ltraps + 1
  chk s11, .Ltraps
  test_pass

  .balign BUNDLE_BYTES
slot_stub:
  addi x0, x0, 0
  opl jalr x0, 0(ra)
  priv_handler

  .data
  .balign 256
open_data:
  .word 0
  .space 252
closed_data:
  .word 0x0c0c0001
  .word 0x0c0c0002
  .space 248
