/* An I-cache miss behind a bundle that traps or serializes waits for that bundle's redirect */

#include "bundle.h"

#define ROUNDS 4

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

  .text
  .globl test_main
test_main:
  la32 t0, hold_handler
  opl csrw mtvec, t0
  op1 addi a7, x0, 0
  op1 addi s2, x0, ROUNDS

  /*
   * Each round empties the I-cache and calls both routines, so each miss behind the ECALL
   * and behind the CSR write goes to the bus again
   */
.Lround:
  opl fence_i
  la32 t0, hold_trap
  opl jalr ra, 0(t0)
  la32 t0, hold_serial
  opl jalr ra, 0(t0)
  op1 addi s2, s2, -1
  opl bne s2, x0, .Lround

  chk s3, 2 * ROUNDS
  chk s4, 5 * ROUNDS
  chk s5, 5 * ROUNDS
  chk s6, ROUNDS
  chk s7, ROUNDS
  chk s8, ROUNDS
  test_pass

  /*
   * The handler runs split bundles while the missed line would still be on its way, had its
   * refill gone out ahead of the trap. It returns to the bundle after the ECALL.
   */
hold_handler:
  split_work
  split_work
  split_work
  split_work
  opl csrr t4, mepc
  op1 addi t4, t4, 4
  opl csrw mepc, t4
  bundle
  addi s8, s8, 1
  last
  mret
  endb

  /* Each routine ends its first line with the bundle that redirects, and goes on in the next */
  .section .devtext, "ax"
  .balign 64
hold_trap:
  .rept LINE_BUNDLES - 1
  op1 addi s3, s3, 0
  .endr
  bundle
  addi s3, s3, 1
  last
  ecall
  endb
  op1 addi s6, s6, 1
  opl ret

  .balign 64
hold_serial:
  .rept LINE_BUNDLES - 1
  op1 addi s3, s3, 0
  .endr
  bundle
  addi s3, s3, 1
  last
  csrw mscratch, s2
  endb
  split_work
  op1 addi s7, s7, 1
  opl ret
