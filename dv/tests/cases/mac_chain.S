/* Multiply-accumulate chains into one accumulator */

#include "bundle.h"

  .data
  .balign 16
samples:
  .word 3, -7, 11, -13, 17, 19, -23, 29, 31, -37, 41, 43
taps:
  .word 5, 2, -9, 4, -6, 8, 10, -3, 7, 1, -12, 6

  .text
  .globl test_main
test_main:
  /* One MAC a bundle into acc0 */
  li32 a1, 3
  li32 a2, 5
  op1 accclr acc0
  op1 mac acc0, a1, a2
  op1 mac acc0, a1, a2
  op1 mac acc0, a1, a1
  op1 msu acc0, a2, a2
  op1 mac acc0, a2, a2
  op1 macs acc0, a1, a2
  op1 msus acc0, a1, a1
  op1 accrdl a3, acc0
  chk a3, 45

  /* Two chains interleaved in slots 0 and 1 */
  op1 accclr acc1
  op1 accclr acc2
  .rept 6
  bundle
  mac acc1, a1, a2
  msu acc2, a1, a2
  endb
  .endr
  bundle
  accrdl a3, acc1
  accrdl a4, acc2
  endb
  chk a3, 90
  chk a4, -90

  /* Chain fed by loads, in a loop */
  la32 s0, samples
  la32 s1, taps
  op1 addi s2, x0, 12
  op1 accclr acc3
1:
  op1 lw a1, 0(s0)
  op1 lw a2, 0(s1)
  bundle
  mac acc3, a1, a2
  addi s0, s0, 4
  endb
  bundle
  addi s1, s1, 4
  addi s2, s2, -1
  endb
  opl bne s2, x0, 1b
  op1 accrdl a3, acc3
  op1 accrdh a4, acc3
  chk a3, -471
  chk a4, -1

  /* Sum of squares, each sample loaded two bundles before its MAC */
  la32 s0, samples
  op1 addi s2, x0, 12
  op1 accclr acc0
  op1 lw a1, 0(s0)
2:
  op1 mac acc0, a1, a1
  bundle
  lw a1, 4(s0)
  addi s2, s2, -1
  endb
  bundle
  addi s0, s0, 4
  last
  bne s2, x0, 2b
  endb
  op1 accrdl a3, acc0
  chk a3, 8228

  /* Saturating chain that clips and then stays clipped */
  li32 a1, 0x7fffffff
  op1 accclr acc1
  .rept 4
  op1 macs acc1, a1, a1
  .endr
  op1 msu acc1, a1, a1
  op1 accrdh a3, acc1
  chk a3, 0x40000000
  op1 accrd a4, acc1, 0
  chk a4, 0x7fffffff

#if NUM_SLOTS == 8
  /* Chain running through slots 0, 1, 4 and 5 of consecutive bundles */
  li32 a1, 2
  li32 a2, 9
  op1 accclr acc0
  bundle
  mac acc0, a1, a2
  endb
  bundle
  slot 1
  mac acc0, a1, a2
  endb
  bundle
  slot 4
  mac acc0, a1, a2
  endb
  bundle
  slot 5
  mac acc0, a1, a2
  endb
  bundle
  mac acc0, a1, a2
  endb
  op1 accrdl a3, acc0
  chk a3, 90
#endif

  test_pass
