/* I-cache misses behind loads that trap in EX1 or EX2 */

#include "bundle.h"

#define ROUNDS 4

/* Bundles of a 64-byte cache line */
#define LINE_BUNDLES (64 / BUNDLE_BYTES)
#define LINE_FILL ((LINE_BUNDLES - 3 % LINE_BUNDLES) % LINE_BUNDLES)

/* A divide slot in the second group of a split bundle where the build has one */
#if NUM_SLOTS == 8
#define DIV_SLOT (HALF_SLOT + 1)
#else
#define DIV_SLOT 1
#endif

  .data
  .balign 16
cells:
  .word 0x11111111
  .word 0x22222222

  /*
   * A routine whose first line ends in a load that traps, and the handler resumes at the next
   * slot. Split bundles run ahead of it, and the refills are slow, so a refill of the next line
   * that went out before the trap would still be on the bus when the program reaches that line,
   * and its wait would hide the cycles of the handler's split bundles.
   */
  .macro fault_routine name, insn:vararg
  .balign 64
\name:
  .rept LINE_FILL
  op1 addi s3, s3, 1
  .endr
  bundle
  addi s9, a3, 5
  slot DIV_SLOT
  div a4, a5, a6
  endb
  bundle
  mulhsu t2, a5, a6
  slot HALF_SLOT
  add a7, a5, a6
  endb
  bundle
  \insn
  last
  sltiu a3, a5, -2048
  endb
  op1 add a1, a1, a5
  op1 add a2, a2, a7
  opl ret
  .endm

  /* Call a routine and check the cause of its trap */
  .macro call_fault name, cause
  la32 t0, \name
  opl jalr ra, 0(t0)
  chk t3, \cause
  .endm

  .text
  .globl test_main
test_main:
  trap_record_install
  la32 s0, cells
  li32 s1, LRW_BASE + 0x800
  op1 addi a5, x0, 100
  op1 addi a6, x0, 7
  op1 addi s2, x0, ROUNDS

  /* Each round empties the I-cache, so the line behind each trap misses again */
.Lround:
  opl fence_i
  call_fault fault_misaligned, CAUSE_LOAD_MISALIGNED
  call_fault fault_window, CAUSE_LOAD_ACCESS
  op1 addi s2, s2, -1
  opl bne s2, x0, .Lround

  chk s3, 2 * ROUNDS * LINE_FILL
  chk s11, 2 * ROUNDS
  chk a1, 2 * ROUNDS * 100
  chk a2, 2 * ROUNDS * 107
  chk a3, 1
  chk a4, 14
  test_pass

  trap_record_handler

  .section .devtext, "ax"

  /* A misaligned load, which EX1 raises */
  fault_routine fault_misaligned, lw t1, 1(s0)

  /* A window load of an offset that no register decodes, which EX2 raises */
  fault_routine fault_window, lw t1, 0x7fc(s1)
