/* Correctable GPR and accumulator upsets, replayed, scrubbed and counted */

#include "safety.inc"

#define GPR_MARK 0x5afe0001
#define ACC_MARK 0x5afe0002

  .text
  .globl test_main
test_main:
  safety_base

  /* Writing the mark to x7 arms the testbench, which flips one stored bit */
  li32 t2, GPR_MARK
  safety_settle
  op1 addi a1, t2, 0
  chk a1, GPR_MARK
  op1 addi a1, t2, 1
  chk a1, GPR_MARK + 1

  /* The same for acc1, read back in both halves */
  li32 a2, ACC_MARK
  op1 accwr acc1, a2, a2
  safety_settle
  op1 accrdl a3, acc1
  chk a3, ACC_MARK
  op1 accrdh a3, acc1
  chk a3, ACC_MARK

  /* Each file wrote a corrected word back, and nothing was uncorrectable */
  safety_settle
  safety_nonzero CNT_GPR_CORR
  safety_nonzero CNT_ACC_CORR
  safety_nonzero CNT_REPLAY
  safety_chk CNT_GPR_UNCORR, 0
  safety_chk CNT_ACC_UNCORR, 0
  op1 lw a1, SAFE_LAST(s9)
  op1 andi a1, a1, 0xf
  chk a1, CAUSE_ECC
  test_pass
