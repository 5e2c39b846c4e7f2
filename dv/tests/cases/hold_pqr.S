/* Older results reaching groups held behind bank waits, partial stores and a full buffer */

#include "bundle.h"

/* Second multiply slot, which starts the second group of a split bundle in paired builds */
#if NUM_SLOTS == 4
#define MUL_HIGH 1
#else
#define MUL_HIGH HALF_SLOT
#endif

  .data
  .balign 64
words:
  .word 0x1234, 0x10, 0x20, 0x30, 0x40, 0x50, 0x60, 0x70
  .word 0x2000, 0x80, 0x90, 0xa0, 0xb0, 0xc0, 0xd0, 0xe0
burst:
  .space 512

  /*
   * Q: a group held in EX2. The bank variant makes slot 1 wait for the bank that slot 0
   * takes (words 32 bytes apart share a bank), and the partial variant makes a word load
   * wait for the drain of a byte store two bundles ahead.
   */
  .macro hold_bank
#if NUM_SLOTS == 2
  op1 lw t1, 32(s10)
#else
  bundle
  lw t0, 0(s10)
  lw t1, 32(s10)
  endb
#endif
  .endm

  .macro hold_partial
  op1 lw t1, 8(s10)
  .endm

  .macro store_partial
  op1 sb a2, 9(s10)
  .endm

  /* Sixteen byte stores to one bank fill the store buffer, so issue stalls behind them */
  .macro hold_full
  .set .Loffset, 0
  .rept 16
  op1 sb a1, .Loffset(s11)
  .set .Loffset, .Loffset + 32
  .endr
  .endm

  .macro nothing
  .endm

  /*
   * P, Q, R: a producer, a held group and a consumer of P's result. Each variant checks
   * the GPR, load and accumulator paths, with P and R also in a second group.
   */
  .macro pqr before, hold, code
  op1 accclr acc0
  li32 s3, 40
  \before
  op1 addi s3, s3, 100
  \hold
  op1 add s4, s3, a1
  chk s4, 143

  \before
  op1 lw s7, 0(s10)
  \hold
  op1 add s8, s7, a1
  chk s8, 0x1237

  \before
  op1 mul s5, a3, a4
  \hold
  op1 add s6, s5, a1
  chk s6, 80

  \before
  op1 mac acc0, a1, a2
  \hold
  op1 mac acc0, a3, a4
  op1 accrdl s2, acc0
  chk s2, 92

  op1 accclr acc1
  \before
  bundle
  addi s1, x0, \code
  slot MUL_HIGH
  mac acc1, a2, a2
  endb
  \hold
  bundle
  addi s1, x0, \code + 1
  slot MUL_HIGH
  mac acc1, a4, a4
  endb
  op1 accrdl s2, acc1
  chk s2, 146
  .endm

  .text
  .globl test_main
test_main:
  li32 a1, 3
  li32 a2, 5
  li32 a3, 7
  li32 a4, 11
  la32 s10, words
  la32 s11, burst

  pqr nothing, hold_bank, 10
  pqr store_partial, hold_partial, 20
  pqr nothing, hold_full, 30

  /* The partial word holds every byte store made above */
  op1 lw t2, 8(s10)
  chk t2, 0x0520
  op1 lbu t2, 0(s11)
  chk t2, 3
  test_pass
