/* A loop with a divide keeps running under an interrupt that follows its own acknowledge */

#include "bundle.h"

#define MIE_MEIE 0x800
#define DEV_RAM 0x80000000
#define ACK_FAST (DEV_RAM + 0x100)
#define ACK_SLOW (DEV_RAM + 0x200)
#define PASSES 30

  /* Run PASSES passes of the loop with MIE set */
  .macro divide_loop
  op1 addi s0, x0, 0
  li32 s1, PASSES
  opl csrsi mstatus, 8
.Lloop\@:
  bundle
  addi s0, s0, 1
  rem a0, s8, s9
  endb
  op1 sw s0, 0(s2)
  opl bne s0, s1, .Lloop\@
  opl csrci mstatus, 8
  chk s0, PASSES
  chk a0, 2
  .endm

  .text
  .globl test_main
test_main:
  la32 t0, irq_vectors
  opl csrw mtvec, t0
  li32 t0, MIE_MEIE
  opl csrs mie, t0
  li32 s2, DEV_RAM
  li32 s3, DEV_RAM + 0x40
  li32 s8, 100
  li32 s9, 7
  op1 addi s5, x0, 0

  /* Interrupts 30 cycles after each acknowledge, then 50 */
  li32 s4, ACK_FAST
  divide_loop
  op1 slti a1, s5, 2
  chk a1, 0
  op1 addi s6, s5, 0
  li32 s4, ACK_SLOW
  divide_loop
  op1 sub a1, s5, s6
  op1 slti a1, a1, 2
  chk a1, 0
  test_pass

  /* Source 17 alone is enabled, and every other entry fails */
  bundle
irq_vectors:
  last
  j test_trap_default
  endb
  .rept 16
  opl j test_trap_default
  .endr
  opl j irq_entry
  .rept 46
  opl j test_trap_default
  .endr

  /* Log mcause, mepc and minstret to the device, then acknowledge with a store and a load */
irq_entry:
  opl csrr t3, mcause
  opl csrr t4, mepc
  opl csrr t5, minstret
  op1 sw t3, 0(s3)
  op1 sw t4, 4(s3)
  bundle
  sw t5, 8(s3)
  addi s5, s5, 1
  endb
  op1 sw s5, 0(s4)
  op1 lw t6, 0(s4)
  opl mret
