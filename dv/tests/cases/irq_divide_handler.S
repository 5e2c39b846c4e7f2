/* A loop with a divide keeps running when the interrupt handler divides in the same lane */

#include "bundle.h"

#define MIE_MEIE 0x800
#define DEV_RAM 0x80000000
#define ACK_30 (DEV_RAM + 0x100)
#define ACK_50 (DEV_RAM + 0x200)
#define ACK_80 (DEV_RAM + 0x300)
#define PASSES 30
#define DIVIDEND 100
#define CAUSE_SOURCE_17 (0x80000010 + 17)

  /* Run PASSES passes of the loop with MIE set, the REM in slot \lane */
  .macro divide_loop lane, divisor
  op1 addi s0, x0, 0
  opl csrsi mstatus, 8
.Lloop\@:
  bundle
  .if \lane
  addi s0, s0, 1
  rem a0, s8, s9
  .else
  rem a0, s8, s9
  addi s0, s0, 1
  .endif
  endb
  op1 sw s0, 0(s2)
  opl bne s0, s1, .Lloop\@
  opl csrci mstatus, 8
  chk s0, PASSES
  chk a0, DIVIDEND % (\divisor)
  .endm

  /*
   * Run one phase and bound its interrupts. Each phase divides by its own
   * divisor, so that no divider engine keeps a reusable result from an earlier
   * phase that would spare the loop its REM.
   */
  .macro phase vectors, ack, lane, divisor, fewest, most
  la32 t0, \vectors
  opl csrw mtvec, t0
  li32 s4, \ack
  li32 s9, \divisor
  li32 s10, CAUSE_SOURCE_17 / (\divisor)
  op1 addi s6, s5, 0
  divide_loop \lane, \divisor
  op1 sub a1, s5, s6
  op1 slti t0, a1, \fewest
  chk t0, 0
  op1 slti t0, a1, \most + 1
  chk t0, 1
  .endm

  .text
  .globl test_main
test_main:
  li32 t0, MIE_MEIE
  opl csrs mie, t0
  li32 s1, PASSES
  li32 s2, DEV_RAM
  li32 s3, DEV_RAM + 0x40
  li32 s8, DIVIDEND
  op1 addi s5, x0, 0
  op1 addi a2, x0, 0

  /*
   * Run both divides in slot 1, then both in slot 0. No entry takes the place
   * of the REM's group, so each request is entered after one pass at 30 and 50
   * cycles and after two passes at 80. A request 30 cycles after the
   * acknowledge can also replace a first group without a divide, such as the
   * one that the paired 2-slot build runs ahead of a slot-1 REM in mandatory
   * mode, so the 30-cycle phases allow more entries.
   */
  phase vectors_slot1, ACK_30, 1, 7, PASSES - 2, PASSES + PASSES / 2
  phase vectors_slot1, ACK_50, 1, 9, PASSES - 2, PASSES + 2
  phase vectors_slot1, ACK_80, 1, 11, PASSES / 2 - 2, PASSES / 2 + 2
  phase vectors_slot0, ACK_30, 0, 13, PASSES - 2, PASSES + PASSES / 2
  phase vectors_slot0, ACK_50, 0, 17, PASSES - 2, PASSES + 2
  phase vectors_slot0, ACK_80, 0, 19, PASSES / 2 - 2, PASSES / 2 + 2

  /* Check the quotient of every handler */
  chk a2, 0
  chk s11, CAUSE_SOURCE_17 / 19
  test_pass

  /* Source 17 alone is enabled, and every other entry fails */
  .macro vector_table name, handler
  bundle
\name:
  last
  j test_trap_default
  endb
  .rept 16
  opl j test_trap_default
  .endr
  opl j \handler
  .rept 46
  opl j test_trap_default
  .endr
  .endm

  /*
   * Log minstret, mcause and mepc to the device, divide mcause by the phase's
   * divisor in slot \lane, then acknowledge with a store and a load
   */
  .macro divide_handler name, lane
  bundle
\name:
  last
  csrr t5, minstret
  endb
  bundle
  sw t5, 8(s3)
  last
  csrr t3, mcause
  endb
  bundle
  sw t3, 0(s3)
  last
  csrr t4, mepc
  endb
  bundle
  slot \lane
  divu s11, t3, s9
  endb
  bundle
  sw t4, 4(s3)
  addi s5, s5, 1
  endb
  op1 xor t5, s11, s10
  op1 or a2, a2, t5
  op1 sw s5, 0(s4)
  op1 lw t6, 0(s4)
  opl mret
  .endm

  vector_table vectors_slot1, handler_slot1
  vector_table vectors_slot0, handler_slot0
  divide_handler handler_slot1, 1
  divide_handler handler_slot0, 0
