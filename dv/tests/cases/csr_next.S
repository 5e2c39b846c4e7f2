/* CSR writes followed at once by a read, a trap, an MPU-checked access and a fetch */

#include "mpu.inc"

#define CSR_LPSTART0 0x7c4
#define CSR_LPEND0 0x7c6
#define CSR_LPCOUNT0 0x7c8
#define LOCK_ONLY 0x80
#define LOCK_READ 0x81

  /* Write CSR with the value in a1, from the last slot of a bundle whose other slots set s4 */
  .macro csrw_busy csr
  bundle
  .rept NUM_SLOTS - 1
  addi s4, x0, 1
  .endr
  csrw \csr, a1
  endb
  .endm

  .text
  .globl test_main
test_main:
  priv_install
  op1 addi s4, x0, 0

  /* Read right behind the write, also behind a bundle that splits */
  li32 a1, 0x5a5a1234
  opl csrw mscratch, a1
  opl csrr a2, mscratch
  chk a2, 0x5a5a1234
  li32 a1, 0x0f0f00ff
  csrw_busy mscratch
  opl csrr a2, mscratch
  chk a2, 0x0f0f00ff
  li32 a1, 0x00001237
  csrw_busy mepc
  opl csrr a2, mepc
  chk a2, 0x00001234
  li32 a1, 0x8000000b
  csrw_busy mcause
  opl csrr a2, mcause
  chk a2, 0x8000000b

  /* minstret: the writing bundle adds nothing, the reader's own earlier slots count */
  li32 a1, 1000
  csrw_busy minstret
  opl csrr a2, minstret
  bundle
  .rept NUM_SLOTS - 1
  addi s5, x0, 1
  .endr
  csrr a3, minstret
  endb
  chk a2, 1000
  chk a3, 1000 + NUM_SLOTS

  /* A trap right behind a write of mtvec goes to the new vector */
  op1 addi s11, x0, 0
  la32 a1, second_trap
  opl csrw mtvec, a1
  bundle
  last
.Lbreak:
  ebreak
  endb
  chk s10, 0x2b
  chka t4, .Lbreak
  la32 a1, priv_trap
  opl csrw mtvec, a1
  .set .Ltraps, 0

  /* Stores right behind the MPU writes that lock, open and close their word */
  la32 s3, mpu_word
  opl csrw CSR_MPUBASE(6), s3
  opl csrw CSR_MPULIMIT(6), s3
  li32 a1, LOCK_READ << 16
  opl csrw CSR_MPUCFG1, a1
  bundle
.Lstore_locked:
  sw s4, 0(s3)
  endb
  expect_access 0, CAUSE_STORE_ACCESS, .Lstore_locked, mpu_word
  op1 lw a2, 0(s3)
  chk a2, 0x600d600d
  opl csrw CSR_MPUBASE(1), s3
  opl csrw CSR_MPULIMIT(1), s3
  li32 a1, 0x0300
  opl csrw CSR_MPUCFG0, a1
  bundle
.Lstore_open:
  sw s4, 0(s3)
  endb
  expect_access 1, 0, 0, 0
  op1 addi a1, s3, -4
  opl csrw CSR_MPULIMIT(1), a1
  op1 addi a2, s4, 1
  bundle
.Lstore_closed:
  sw a2, 0(s3)
  endb
  expect_access 0, CAUSE_STORE_ACCESS, .Lstore_closed, mpu_word
  op1 lw a3, 0(s3)
  chkr a3, s4

  /*
   * Fetch right behind the writes. Region 4 locks the code from fetch_open to fetch_closed
   * against execution, region 2 lets fetch_open run, and region 3, which fetch_open widens
   * and fetch_shrink narrows again, decides for the bundles between them.
   */
  mpu_range 2, fetch_open, fetch_open + BUNDLE_BYTES - 1
  la32 a1, fetch_allowed
  opl csrw CSR_MPUBASE(3), a1
  la32 a1, fetch_allowed - 4
  opl csrw CSR_MPULIMIT(3), a1
  mpu_range 4, fetch_open, fetch_closed + BUNDLE_BYTES - 1
  li32 a1, LOCK_ONLY | (0x0c << 8) | (LOCK_READ << 16)
  opl csrw CSR_MPUCFG1, a1
  li32 a1, 0x04040300
  opl csrw CSR_MPUCFG0, a1
  la32 a1, fetch_closed + BUNDLE_BYTES - 1
  la32 a2, fetch_closed - 1
  la32 ra, .Lfetch_done
  op1 addi s5, x0, 0
  opl j fetch_open
.Lfetch_done:
  chk s5, 2
  .set .Ltraps, .Ltraps + 1
  chk s11, .Ltraps
  chk t3, CAUSE_INSTR_ACCESS
  chka t4, fetch_closed
  chka gp, fetch_closed

  /* MRET into user code that a user region holds, and into code that none holds */
  mpu_range 5, user_code, user_call + BUNDLE_BYTES - 1
  la32 s9, .Luser_back
  li32 t5, MSTATUS_MPP
  opl csrc mstatus, t5
  la32 t5, user_code
  opl csrw mepc, t5
  opl mret
.Luser_back:
  .set .Ltraps, .Ltraps + 1
  chk s11, .Ltraps
  chk t3, CAUSE_ECALL_U
  chk s7, 1
  la32 s9, .Luser_denied_back
  la32 ra, user_call
  li32 t5, MSTATUS_MPP
  opl csrc mstatus, t5
  la32 t5, user_denied
  opl csrw mepc, t5
  opl mret
.Luser_denied_back:
  .set .Ltraps, .Ltraps + 2
  chk s11, .Ltraps
  chk s7, 1
  chk t3, CAUSE_ECALL_U

  /* A hardware loop whose registers are written right in front of its body */
  op1 addi s6, x0, 0
  la32 a1, .Lloop_body
  opl csrw CSR_LPSTART0, a1
  opl csrw CSR_LPEND0, a1
  li32 a1, 3
  opl csrw CSR_LPCOUNT0, a1
.Lloop_body:
  op1 addi s6, s6, 1
  chk s6, 3
  test_pass

  /* Code that the MPU regions of the fetch checks hold */
  .balign BUNDLE_BYTES
fetch_open:
  opl csrw CSR_MPULIMIT(3), a1
fetch_allowed:
  op1 addi s5, s5, 1
  op1 addi s5, s5, 1
fetch_shrink:
  opl csrw CSR_MPULIMIT(3), a2
fetch_closed:
  op1 addi s5, s5, 1
  opl j fail_here
fail_here:
  op1 addi t5, x0, 0x7f
  opl j test_fail

  /* User code, and code that no user region holds */
user_code:
  op1 addi s7, s7, 1
user_call:
  opl ecall
  opl jalr x0, 0(s9)
user_denied:
  op1 addi s7, s7, 1
  opl ecall
  opl jalr x0, 0(s9)

  /* Second trap vector: mark the trap and return past the slot */
  bundle
second_trap:
  addi s10, x0, 0x2b
  last
  csrr t4, mepc
  endb
  op1 addi t6, t4, 4
  opl csrw mepc, t6
  opl mret

  priv_handler

  .data
  .balign 16
mpu_word:
  .word 0x600d600d
