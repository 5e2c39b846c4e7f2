/* FENCE and FENCE.I after stores */

#include "bundle.h"

  .data
  .balign 16
cell:
  .word 0
  .word 0

  .text
  .globl test_main
test_main:
  la32 s0, cell
  li32 a1, 0x13579bdf

  /* Stores drain before the fence completes */
  op1 sw a1, 0(s0)
  op1 sb x0, 4(s0)
  opl fence
  op1 lw a3, 0(s0)
  chk a3, 0x13579bdf

  /* Fence with other work in its bundle */
  op1 addi a4, x0, 3
  bundle
  sh a1, 4(s0)
  last
  fence rw, rw
  endb
  op1 lw a3, 4(s0)
  chk a3, 0x9bdf
  chk a4, 3

  /* Instruction fence */
  op1 sw x0, 0(s0)
  opl fence_i
  op1 lw a3, 0(s0)
  chk a3, 0

  /* Back-to-back fences */
  opl fence
  opl fence
  opl fence_i
  op1 addi a4, a4, 1
  chk a4, 4

  test_pass
