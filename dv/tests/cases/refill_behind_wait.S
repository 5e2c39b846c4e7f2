/* I-cache misses behind a first group that waits in EX2 */

#include "bundle.h"

#define ROUNDS 8

/* Bundles of a 64-byte cache line */
#define LINE_BUNDLES (64 / BUNDLE_BYTES)

/* Device RAM beyond the code, and the device's error region */
#define DEV_DATA 0x80008000
#define DEV_ERROR 0x80020000

  /* Start a routine whose last two bundles end its first line */
  .macro line_tail name
  .balign 64
\name:
  .rept LINE_BUNDLES - 2
  op1 addi s3, s3, 1
  .endr
  .endm

  /*
   * Wait in EX2 with the first group of the line's second last bundle. Mandatory mode splits it
   * on the paired builds, and its second group then holds EX1 while off mode moves the next
   * bundle on. The next line misses meanwhile.
   */
  .macro waiting_routine name, insn:vararg
  line_tail \name
  bundle
  \insn
  slot HALF_SLOT
  add t2, a5, a6
  endb
  bundle
  slot NUM_SLOTS / 4
  add a0, a0, a6
  endb
  op1 add a1, a1, a5
  op1 add a2, a2, t2
  opl ret
  .endm

  .text
  .globl test_main
test_main:
  trap_record_install
  li32 s0, DEV_DATA
  li32 s1, DEV_ERROR
  op1 addi a5, x0, 100
  op1 addi a6, x0, 7
  op1 addi s2, x0, ROUNDS

  /* Each round empties the I-cache, so both lines of each routine miss again */
.Lround:
  opl fence_i
  la32 t0, wait_device
  opl jalr ra, 0(t0)
  op1 add s4, s4, t1
  la32 t0, wait_divide
  opl jalr ra, 0(t0)
  op1 add s5, s5, t1
  la32 t0, wait_error
  opl jalr ra, 0(t0)
  chk t3, CAUSE_LOAD_ACCESS
  op1 addi s2, s2, -1
  opl bne s2, x0, .Lround

  chk s3, 3 * ROUNDS * (LINE_BUNDLES - 2)
  chk s11, ROUNDS
  chk s4, (ROUNDS * (DEV_DATA ^ 0x5a5a5a5a)) & 0xffffffff
  chk s5, 2 * ROUNDS
  chk a0, 3 * ROUNDS * 7
  chk a1, 3 * ROUNDS * 100
  chk a2, 3 * ROUNDS * 107
  test_pass

  trap_record_handler

  .section .devtext, "ax"

  /* A device load */
  waiting_routine wait_device, lw t1, 0(s0)

  /* A divide */
  waiting_routine wait_divide, remu t1, a5, a6

  /* A device load that the bus answers with an error, which the handler steps over */
  waiting_routine wait_error, lw t1, 0(s1)
