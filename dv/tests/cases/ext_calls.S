/* Calls from the ITCM into code outside it and back, through the I-cache */

#include "bundle.h"

#define ROUNDS 12

  .text
  .globl test_main
test_main:
  op1 addi s1, x0, 0
  op1 addi s2, x0, ROUNDS

  /* Loop whose body runs on both sides of the ITCM boundary */
.Lloop:
  op1 addi s1, s1, 3
  la32 t0, ext_body
  opl jalr ra, 0(t0)
  op1 addi s2, s2, -1
  opl bne s2, x0, .Lloop
  chk s1, ROUNDS * 15

  /* Enter an outside bundle at its middle slot, so the slots before it do not run */
  op1 addi a0, x0, 0
  la32 t0, ext_middle
  op1 addi t0, t0, 4 * HALF_SLOT
  opl jalr ra, 0(t0)
  chk a0, 0
  chk a1, 2

  /* Loop entirely outside the ITCM, over more than one cache line */
  la32 t0, ext_loop
  opl jalr ra, 0(t0)
  chk a2, 40
  chk a3, 20

  test_pass

  /* Called back from outside */
itcm_helper:
  op1 addi s1, s1, 7
  opl ret

  .section .devtext, "ax"
  .balign 64
ext_body:
  op1 addi s1, s1, 5
  op1 addi sp, sp, -16
  op1 sw ra, 0(sp)
  la32 t1, itcm_helper
  opl jalr ra, 0(t1)
  op1 lw ra, 0(sp)
  op1 addi sp, sp, 16
  opl ret

  .balign 64
ext_middle:
  bundle
  addi a0, x0, 1
  slot HALF_SLOT
  addi a1, x0, 2
  endb
  opl ret

  .balign 64
ext_loop:
  bundle
  addi a2, x0, 0
  addi a3, x0, 20
  endb
.Lext_round:
  op1 addi a2, a2, 1
  op1 addi a2, a2, 1
  op1 addi a3, a3, -1
  op1 addi x0, x0, 0
  op1 addi a4, a3, 0
  opl bne a3, x0, .Lext_round
  op1 addi a3, x0, 20
  opl ret
