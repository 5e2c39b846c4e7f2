/* Split bundles behind device accesses and held divides */

#include "bundle.h"

#define DEV_RAM 0x80000100

  .data
  .balign 16
cells:
  .word 0x11111111
  .word 0x22222222

  .text
  .globl test_main
test_main:
  la32 s0, cells
  li32 s1, DEV_RAM
  li32 a1, 100
  li32 a2, 7
  li32 a3, 0xabcd0123
  op1 sw a3, 0(s1)

  /* Device load, then a store and an upper-slot rem in one split bundle */
  op1 lw s7, 0(s1)
  bundle
  sw a1, 4(s0)
  slot HALF_SLOT
  rem t0, a1, a2
  endb
  chk s7, 0xabcd0123
  chk t0, 2
  op1 lw t1, 4(s0)
  chk t1, 100

  /* Byte store in the first group, divide in the second, then a load of the whole word */
  bundle
  sb a2, 0(s0)
  slot HALF_SLOT
  div t2, a1, a2
  endb
  op1 lw t3, 0(s0)
  chk t2, 14
  chk t3, 0x11111107

  /* Device store, two split bundles, then a device load of the stored word */
  op1 sw a1, 8(s1)
  bundle
  addi t4, x0, 1
  last
  addi a4, x0, 2
  endb
  bundle
  addi t4, t4, 1
  last
  addi a4, a4, 1
  endb
  op1 lw a5, 8(s1)
  chk a5, 100
  chk t4, 2
  chk a4, 3

#if NUM_SLOTS > 2
  /* Two device stores and an upper-slot remu, then a device load in slot 1 */
  bundle
  sw a3, 12(s1)
  sh a2, 12(s1)
  slot HALF_SLOT
  remu t0, a1, a2
  endb
  bundle
  addi t1, x0, 5
  lw t2, 12(s1)
  endb
  chk t2, 0xabcd0007
  chk t0, 2
  chk t1, 5
#endif

  test_pass
