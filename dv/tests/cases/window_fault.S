/* Window accesses that the configuration port refuses */

#include "safety.inc"

#define CFG_ID 0x004
#define CFG_UNMAPPED 0x0c4
#define PH_HOLE 0x40c
#define IRQ_UNMAPPED 0x818

  /* Expect one more trap with this cause and the address in a3 */
  .macro fault_chk count, cause
  chk s11, \count
  chk t3, \cause
  chkr gp, a3
  .endm

  .text
  .globl test_main
test_main:
  trap_record_install
  la32 s0, LRW_BASE
  safety_base

  /* Store to a read-only register */
  op1 lw a4, CFG_ID(s0)
  li32 a2, 0xffffffff
  op1 sw a2, CFG_ID(s0)
  op1 addi a3, s0, CFG_ID
  fault_chk 1, CAUSE_STORE_ACCESS
  op1 lw a5, CFG_ID(s0)
  chkr a5, a4

  /* Store to and load of an offset that no register decodes */
  op1 sw a2, CFG_UNMAPPED(s0)
  op1 addi a3, s0, CFG_UNMAPPED
  fault_chk 2, CAUSE_STORE_ACCESS
  li32 a1, 0x5a5a5a5a
  op1 lw a1, CFG_UNMAPPED(s0)
  fault_chk 3, CAUSE_LOAD_ACCESS
  chk a1, 0x5a5a5a5a

  /* The hole after each phase-table entry, and an unbuilt interrupt register */
  li32 a3, LRW_BASE + PH_HOLE
  op1 sw a2, 0(a3)
  fault_chk 4, CAUSE_STORE_ACCESS
  li32 a3, LRW_BASE + IRQ_UNMAPPED
  op1 lw a1, 0(a3)
  fault_chk 5, CAUSE_LOAD_ACCESS

  /* Store to a counter, which keeps its count */
  safety_chk CNT_REPLAY, 0
  op1 sw a2, CNT_REPLAY(s9)
  op1 addi a3, s9, CNT_REPLAY
  fault_chk 6, CAUSE_STORE_ACCESS
  safety_chk CNT_REPLAY, 0

  /* SAFE_CLEAR reads zero, and SAFE_LIMITS takes a store */
  safety_chk SAFE_CLEAR, 0
  li32 a2, 0x502
  op1 sw a2, SAFE_LIMITS(s9)
  safety_chk SAFE_LIMITS, 0x502
  chk s11, 6

#if NUM_SLOTS >= 4
  /* A fault in slot 1 lets slot 0's store commit */
  li32 a2, 0x704
  bundle
.Lslot1_fault:
  sw a2, SAFE_LIMITS(s9)
  sw a2, SAFE_FAULTY(s9)
  endb
  op1 addi a3, s9, SAFE_FAULTY
  fault_chk 7, CAUSE_STORE_ACCESS
  la32 a3, .Lslot1_fault + 4
  chkr t4, a3
  safety_chk SAFE_LIMITS, 0x704
#endif

  li32 a2, 0x803
  op1 sw a2, SAFE_LIMITS(s9)
  safety_chk SAFE_LIMITS, 0x803
  test_pass

  trap_record_handler
