/* Branches, jumps and targets inside a bundle */

#include "bundle.h"

  .text
  .globl test_main
test_main:
  li32 a1, -1
  li32 a2, 1
  li32 a3, 1

  /* Taken cases count into s1, which must stay zero */
  .macro taken insn:vararg
  opl \insn, 1f
  op1 addi s1, s1, 1
1:
  .endm

  /* Not-taken cases count into s2 */
  .macro not_taken insn:vararg
  opl \insn, 1f
  op1 addi s2, s2, 1
1:
  .endm

  taken beq a2, a3
  not_taken beq a1, a2
  taken bne a1, a2
  not_taken bne a2, a3
  taken blt a1, a2
  not_taken blt a2, a1
  not_taken blt a2, a3
  taken bge a2, a1
  taken bge a2, a3
  not_taken bge a1, a2
  taken bltu a2, a1
  not_taken bltu a1, a2
  not_taken bltu a2, a3
  taken bgeu a1, a2
  taken bgeu a2, a3
  not_taken bgeu a2, a1
  taken beq x0, x0
  not_taken bne x0, x0
  chk s1, 0
  chk s2, 9

  /* Signed and unsigned extremes */
  li32 a4, 0x80000000
  li32 a5, 0x7fffffff
  taken blt a4, a5
  taken bltu a5, a4
  not_taken bge a4, a5
  not_taken bgeu a5, a4
  chk s1, 0
  chk s2, 11

  /* Link values of jal and jalr */
  bundle
  last
jal_site:
  jal ra, jal_target
  endb
  op1 addi s1, s1, 1
jal_target:
  chka ra, jal_site + 4
  chk s1, 0

  la32 t0, jalr_target
  bundle
  last
jalr_site:
  jalr ra, 0(t0)
  endb
  op1 addi s1, s1, 1
jalr_target:
  chka ra, jalr_site + 4
  chk s1, 0

  /* Offset, bit 0 cleared, and the base as destination */
  la32 t0, jalr_offset_target - 8
  opl jalr x0, 8(t0)
  op1 addi s1, s1, 1
jalr_offset_target:
  la32 t0, jalr_odd_target + 1
  opl jalr x0, 0(t0)
  op1 addi s1, s1, 1
jalr_odd_target:
  la32 t0, jalr_self_target
  bundle
  last
jalr_self_site:
  jalr t0, 0(t0)
  endb
  op1 addi s1, s1, 1
jalr_self_target:
  chka t0, jalr_self_site + 4
  chk s1, 0

  /* Slots before a taken branch commit, the bundle after it does not */
  bundle
  addi s3, x0, 11
  last
  beq x0, x0, after_taken
  endb
  op1 addi s1, s1, 1
after_taken:
  chk s3, 11
  chk s1, 0
  bundle
  addi s3, x0, 12
  last
  bne x0, x0, after_not_taken
  endb
  op1 addi s3, s3, 1
after_not_taken:
  chk s3, 13

  /* Jump to slot 1, slot 0 is not issued */
  opl j into_slot1
  bundle
  addi s4, x0, 1
into_slot1:
  addi s5, x0, 2
  endb
  chk s4, 0
  chk s5, 2

  /* Branch to the last slot, which holds a jump */
  opl bne a1, a2, into_last
  bundle
  addi s4, x0, 3
  last
into_last:
  jal ra, past_last
  endb
  op1 addi s1, s1, 1
past_last:
  chk s4, 0
  chka ra, into_last + 4
  chk s1, 0

#if NUM_SLOTS >= 4
  /* Jump to slot 2 */
  opl jal x0, into_slot2
  bundle
  addi s4, x0, 4
  addi s6, x0, 5
into_slot2:
  addi s7, x0, 6
  addi s8, x0, 7
  endb
  chk s4, 0
  chk s6, 0
  chk s7, 6
  chk s8, 7
#endif

#if NUM_SLOTS == 8
  /* Jump to slot 5, past the split point of a paired bundle */
  la32 t0, into_slot5
  opl jalr x0, 0(t0)
  bundle
  addi s4, x0, 8
  addi s6, x0, 9
  addi s7, x0, 10
  addi s8, x0, 11
  addi s9, x0, 12
into_slot5:
  addi s10, x0, 13
  addi s11, x0, 14
  last
  addi a6, x0, 15
  endb
  chk s4, 0
  chk s9, 0
  chk s10, 13
  chk s11, 14
  chk a6, 15
#endif

  test_pass
