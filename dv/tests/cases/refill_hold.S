/* An I-cache miss behind a bundle that traps or serializes waits for that bundle's redirect */

#include "bundle.h"

#define ROUNDS 6

/* Bundles of a 64-byte cache line */
#define LINE_BUNDLES (64 / BUNDLE_BYTES)

  /* A bundle with work in both halves, which mandatory mode splits on the paired builds */
  .macro split_work
  bundle
  addi s4, s4, 1
  slot HALF_SLOT
  addi s5, s5, 1
  endb
  .endm

  /*
   * Call a routine whose first line ends in a trapping bundle. The handler returns behind the
   * call, so the next line is off the program's path. The split bundles run while that line's
   * refill would still be on the bus had it gone out, and the miss of the next call would then
   * wait for it, which would hide their cycles from the cycle rule.
   */
  .macro call_trap routine, next
  la32 t0, \routine
  opl jalr ra, 0(t0)
  split_work
  split_work
  split_work
  split_work
  la32 t0, \next
  opl jalr ra, 0(t0)
  .endm

  /* Fill a routine's first line up to its last bundle */
  .macro line_start name
  .balign 64
\name:
  .rept LINE_BUNDLES - 1
  op1 addi s3, s3, 0
  .endr
  .endm

  .text
  .globl test_main
test_main:
  la32 t0, hold_handler
  opl csrw mtvec, t0
  op1 addi a7, x0, 0
  op1 addi s2, x0, ROUNDS

  /* Each round empties the I-cache, so each line after a redirecting bundle misses again */
.Lround:
  opl fence_i
  la32 t0, hold_cached
  opl jalr ra, 0(t0)
  call_trap hold_illegal, hold_after_illegal
  call_trap hold_ecall, hold_after_ecall

  /* The CSR write's refetch goes on in the next line */
  la32 t0, hold_serial
  opl jalr ra, 0(t0)
  op1 addi s2, s2, -1
  opl bne s2, x0, .Lround

  chk s3, 3 * ROUNDS
  chk s4, 9 * ROUNDS
  chk s5, 9 * ROUNDS
  chk s6, 0
  chk s7, ROUNDS
  chk s8, 2 * ROUNDS
  chk s9, ROUNDS
  chk s10, 2 * ROUNDS
  test_pass

  /* Return to the caller of the trapping routine */
hold_handler:
  op1 addi s8, s8, 1
  opl csrw mepc, ra
  opl mret

  /* An illegal word, which D raises */
  .section .devtext, "ax"
  line_start hold_illegal
  bundle
  addi s3, s3, 1
  last
  .word 0
  endb
  op1 addi s6, s6, 1
  opl ret

  /* An ECALL, which D holds until the pipeline is empty */
  line_start hold_ecall
  bundle
  addi s3, s3, 1
  last
  ecall
  endb
  op1 addi s6, s6, 1
  opl ret

  /* A CSR write, whose bundle serializes */
  line_start hold_serial
  bundle
  addi s3, s3, 1
  last
  csrw mscratch, s2
  endb
  split_work
  op1 addi s7, s7, 1
  opl ret

  .balign 64
hold_cached:
  op1 addi s9, s9, 1
  opl ret

  /* Lines that miss behind the trapping routines */
  .balign 64
hold_after_illegal:
  op1 addi s10, s10, 1
  opl ret

  .balign 64
hold_after_ecall:
  op1 addi s10, s10, 1
  opl ret
