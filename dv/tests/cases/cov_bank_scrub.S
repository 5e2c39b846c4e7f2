/* Loads that keep one DTCM bank busy while DMA reads find corrected words there */

#include "bundle.h"

#define PASSES 24

  .data
  .balign 256
cells:
  .word 0x11111111, 0x12121212, 0x13131313, 0x14141414, 0x15151515, 0x16161616, 0x17171717, 0x18181818
  .word 0x21212121, 0x22222222, 0x23232323, 0x24242424, 0x25252525, 0x26262626, 0x27272727, 0x28282828
  .word 0x31313131, 0x32323232, 0x33333333, 0x34343434, 0x35353535, 0x36363636, 0x37373737, 0x38383838
  .word 0x41414141, 0x42424242, 0x43434343, 0x44444444, 0x45454545, 0x46464646, 0x47474747, 0x48484848

  .text
  .globl test_main
test_main:
  li32 s1, PASSES
  la32 s0, cells
  op1 addi s2, x0, 0

  /* Load the bank-0 words of cells eight times over, one load a bundle, then fold */
.Lpass:
  .rept 8
  .irp offset, 0, 32, 64, 96
  op1 lw a0, \offset(s0)
  .endr
  .endr
  op1 add s2, s2, a0
  op1 addi s1, s1, -1
  opl bne s1, x0, .Lpass

  /* The last word loaded, and the sum of one from each pass: 24 times 0x41414141, modulo 2**32 */
  chk a0, 0x41414141
  chk s2, 0x1e1e1e18

  test_pass
