/* A split bundle whose device load is retried behind its slot-0 store, among DTCM stores */

#include "bundle.h"

#define DEV_FIFO 0x80010000

  .data
  .balign 16
cells:
  .space 1024

  .text
  .globl test_main
test_main:
  la32 x1, cells + 512
  li32 x25, DEV_FIFO
  li32 x5, 0x5a0f3c21
  li32 x6, 0x00b3d00d
  li32 x7, 0x1234fedc
  li32 x9, 0x0f0f00ff
  li32 x12, 0x3456789a
  li32 x13, 0x00c0ffee
  li32 x16, 0x7fff0000
  li32 x17, 0x13579bdf
  li32 x20, 0x2468ace0
  li32 x23, 0x00000100
  li32 x24, 0x00000042
  opl csrr s0, mcycle

  /* Stores in both memory slots ahead of the retried load */
  bundle
  lhu x8, -234(x1)
  sh x13, 98(x1)
  slot 7
  and x22, x13, x0
  endb
  bundle
  slot 1
  sb x12, 124(x1)
  slot 3
  or x19, x9, x12
  slt x24, x23, x16
  endb

  /* FIFO load in slot 1 behind the slot-0 store, retried from slot 1 */
  bundle
  sh x7, -98(x1)
  lw x11, 0(x25)
  xor x12, x6, x20
  slot 5
  andi x22, x5, -1
  endb
  bundle
  slot 1
  sw x7, 156(x1)
  slot 3
  lui x14, 0xffa07
  slot 5
  rem x22, x6, x0
  endb
  bundle
  add x22, x17, x0
  slot 6
  sltu x14, x0, x24
  endb
  opl csrr s1, mcycle

  chk x11, 0x12345678
  chk x22, 0x13579bdf
  chk x14, 1
  op1 lw a3, 156(x1)
  chk a3, 0x1234fedc
  op1 lhu a4, -98(x1)
  chk a4, 0xfedc
  op1 lw a5, 4(x25)
  chk a5, 1
  test_pass
