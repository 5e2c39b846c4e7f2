/* Divides behind split bundles whose first group waits in EX2 */

#include "bundle.h"

  .data
  .balign 64
words:
  .word 0x11, 0x22, 0x33, 0x44, 0x55, 0x66, 0x77, 0x88
  .word 0x99, 0xaa, 0xbb, 0xcc, 0xdd, 0xee, 0xff, 0x100

  .text
  .globl test_main
test_main:
  la32 s0, words
  li32 a1, 1000
  li32 a2, 7
  li32 a3, 0x5a

  /*
   * A split bundle whose slot-0 load waits for the drain of a byte store to its word, then a
   * divide. Off mode starts the divide in EX1 while the load waits, and mandatory mode must
   * take only the split's one cycle more.
   */
  op1 sb a3, 17(s0)
  op1 addi x0, x0, 0
  bundle
  lw t0, 16(s0)
  last
  addi t1, x0, 1
  endb
  op1 rem t2, a1, a2
  chk t0, 0x5a55
  chk t2, 6

  /* The same with a slot-1 load that waits for the bank its slot-0 neighbour takes */
#if NUM_SLOTS > 2
  bundle
  lw t0, 0(s0)
  lw t3, 32(s0)
  last
  addi t1, x0, 2
  endb
  op1 div t2, a1, a2
  chk t3, 0x99
  chk t2, 142
#endif
  test_pass
