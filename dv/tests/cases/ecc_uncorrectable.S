/* Loads and fetches that meet words planted with two flipped bits by ecc_uncorrectable.flip */

#include "bundle.h"

  .data
  .balign 16
cells:
  .word 0x11111111
  .word 0x22222222
  .word 0x33333333

  .text
  .globl test_main
test_main:
  la32 t0, .Ltrap
  opl csrw mtvec, t0
  la32 s0, cells

  /* The load of the word at 0x00100004 faults and leaves its register alone */
  op1 addi a3, x0, 0x55
  bundle
.Lload:
  lw a3, 4(s0)
  endb
  chk s11, 1
  chk t3, CAUSE_LOAD_ACCESS
  chka t4, .Lload
  chka gp, cells + 4
  chk a3, 0x55

  /* Its neighbours read clean */
  op1 lw a4, 0(s0)
  chk a4, 0x11111111
  op1 lw a4, 8(s0)
  chk a4, 0x33333333

  /* A whole-word store writes it clean again, and the load waits until it has drained */
  li32 a5, 0x44444444
  op1 sw a5, 4(s0)
  opl fence
  op1 lw a4, 4(s0)
  chk a4, 0x44444444
  op1 addi a6, x0, 0
  opl j .Lcode

  /* The bundle at 0x1000 has two flipped bits in slot 0, which faults on every visit */
  .balignl 2048, NOP_WORD
.Lcode:
  bundle
  addi a6, x0, 7
  endb
  chk s11, 2
  chk t3, CAUSE_INSTR_ACCESS
  chka t4, .Lcode
  chka gp, .Lcode
  chk a6, 0
  test_pass

  /* Record the trap and go on at the next bundle */
  bundle
.Ltrap:
  last
  csrr t3, mcause
  endb
  opl csrr t4, mepc
  opl csrr gp, mtval
  bundle
  addi s11, s11, 1
  addi t6, t4, BUNDLE_BYTES
  endb
  op1 andi t6, t6, -BUNDLE_BYTES
  opl csrw mepc, t6
  opl mret
