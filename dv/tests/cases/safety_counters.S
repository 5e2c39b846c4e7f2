/* Safety counters at saturation, clears, syndromes and limits */

#include "safety.inc"

#define PRESET -2
#define SATURATED -1

  .data
  .balign 16
cells:
  .word 0x11111111
  .word 0x22222222
  .word 0x33333333
  .word 0x44444444
  .word 0x55555555
  .word 0x66666666

  .text
  .globl test_main
test_main:
  trap_record_install
  la32 s0, cells
  safety_base

  /* Give the testbench time to preset every counter to 0xFFFF_FFFE */
  li32 a4, 60
  bundle
.Lsettle:
  addi a4, a4, -1
  endb
  opl bne a4, x0, .Lsettle

  /* Two correctable and two uncorrectable DTCM words */
  bundle
.Lload0:
  lw a1, 0(s0)
  endb
  chk a1, 0x11111111
  op1 lw a1, 4(s0)
  chk a1, 0x22222222
  op1 lw a2, 8(s0)
  op1 lw a2, 12(s0)
  chk s11, 2
  opl j .Lcode0

  /* Two correctable and two uncorrectable ITCM bundles, 2 KiB apart */
  .balignl 2048, NOP_WORD
.Lcode0:
  op1 addi s3, s3, 1
  opl j .Lcode1
  .balignl 2048, NOP_WORD
.Lcode1:
  op1 addi s3, s3, 2
  opl j .Lcode2
  .balignl 2048, NOP_WORD
.Lcode2:
  op1 addi s4, x0, 7
  opl j .Lcode3
  .balignl 2048, NOP_WORD
.Lcode3:
  op1 addi s4, x0, 9
  chk s3, 3
  chk s4, 0
  chk s11, 4

  /* The counters with two events or more saturate, and the others keep the preset */
  safety_chk CNT_REPLAY, SATURATED
  safety_chk CNT_ITCM_CORR, SATURATED
  safety_chk CNT_ITCM_UNCORR, SATURATED
  safety_chk CNT_DTCM_CORR, SATURATED
  safety_chk CNT_DTCM_UNCORR, SATURATED
  safety_chk CNT_MISMATCH, PRESET
  safety_chk CNT_MISMATCH + 4, PRESET
  safety_chk CNT_MISMATCH + 8, PRESET
  safety_chk CNT_MISMATCH + 12, PRESET
  safety_chk CNT_GPR_CORR, PRESET
  safety_chk CNT_GPR_UNCORR, PRESET
  safety_chk CNT_ACC_CORR, PRESET
  safety_chk CNT_ACC_UNCORR, PRESET
  safety_chk CNT_ICACHE_PARITY, PRESET
  safety_chk CNT_FAULTY_PAIRS, PRESET
  safety_chk CNT_SELFTEST_FAIL, PRESET
  safety_chk CNT_COPY_FIX, PRESET

  /* The first syndrome is the withhold of the first correctable load */
  safety_chk SAFE_FIRST, SYNDROME_VALID | CAUSE_ECC
  op1 lw a1, SAFE_FIRST_PC(s9)
  chka a1, .Lload0
  op1 lw a1, SAFE_LAST(s9)
  op1 andi a1, a1, 0xf
  chk a1, CAUSE_ECC

  /* A counter clear zeroes every counter and leaves the syndromes */
  li32 a2, 2
  op1 sw a2, SAFE_CLEAR(s9)
  safety_settle
  li32 s1, CNT_MISMATCH
  li32 s2, CNT_COPY_FIX + 4
  bundle
.Lzero:
  add a3, s9, s1
  endb
  op1 lw a1, 0(a3)
  chk a1, 0
  op1 addi s1, s1, 4
  opl bne s1, s2, .Lzero
  safety_chk SAFE_FIRST, SYNDROME_VALID | CAUSE_ECC

  /* A syndrome clear empties both syndromes */
  li32 a2, 1
  op1 sw a2, SAFE_CLEAR(s9)
  safety_settle
  safety_chk SAFE_FIRST, 0
  safety_chk SAFE_LAST, 0

  /* After the clears one correctable load counts and becomes both syndromes */
  bundle
.Lload4:
  lw a1, 16(s0)
  endb
  chk a1, 0x55555555
  safety_nonzero CNT_DTCM_CORR
  safety_nonzero CNT_REPLAY
  safety_chk CNT_DTCM_UNCORR, 0
  safety_chk SAFE_FIRST, SYNDROME_VALID | CAUSE_ECC
  op1 lw a1, SAFE_FIRST_PC(s9)
  chka a1, .Lload4
  safety_chk SAFE_LAST, SYNDROME_VALID | CAUSE_ECC
  op1 lw a1, SAFE_LAST_PC(s9)
  chka a1, .Lload4

  /* An uncorrectable load is withheld once, which leaves a syndrome, then traps and counts */
  bundle
.Lload5:
  lw a2, 20(s0)
  endb
  chk s11, 5
  safety_chk CNT_DTCM_UNCORR, 1
  safety_chk SAFE_LAST, SYNDROME_VALID | CAUSE_ECC
  op1 lw a1, SAFE_LAST_PC(s9)
  chka a1, .Lload5

  /* The limits read back what was written, and a store to SAFE_FAULTY faults with no effect */
  safety_chk SAFE_LIMITS, 0x803
  li32 a2, 0x502
  op1 sw a2, SAFE_LIMITS(s9)
  safety_chk SAFE_LIMITS, 0x502
  li32 a2, 0x803
  op1 sw a2, SAFE_LIMITS(s9)
  safety_chk SAFE_LIMITS, 0x803
  li32 a2, 0xf
  op1 sw a2, SAFE_FAULTY(s9)
  chk s11, 6
  chk t3, CAUSE_STORE_ACCESS
  op1 addi a3, s9, SAFE_FAULTY
  chkr gp, a3
  safety_chk SAFE_FAULTY, 0
  test_pass

  trap_record_handler
