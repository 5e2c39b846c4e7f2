/* Full bundles on every lane, for permanent-fault and re-pairing runs */

#include "bundle.h"

  .data
  .balign 16
table:
  .word 0x12345678, 0x0badf00d, -5, 77, 0x7fffffff, 0x80000000, 19, -1234
  .word 0x00ff00ff, 0x55aa55aa, 3, -3, 1000000, -999999, 0x13579bdf, 42

  .bss
  .balign 16
buffer:
  .space 64

  .text
  .globl test_main
test_main:
#if NUM_SLOTS == 8
  /* Set up pointers, count and operands */
  la32 s0, table
  la32 s5, buffer
  li32 s1, 16
  li32 s6, 0x1234
  bundle
  addi a1, x0, 3
  addi a2, x0, -5
  addi a4, x0, 0
  addi a5, x0, 0
  addi s4, x0, 0
  endb
  op1 accclr acc0
  op1 accclr acc1

  /* Two full bundles a pass, with memory, multiply and ALU work on every lane */
1:
  bundle
  lw a3, 0(s0)
  mac acc1, a1, a2
  addi a4, a4, 7
  xor a5, a5, s6
  mac acc0, a2, a1
  mul a6, a1, s6
  addi s5, s5, 4
  addi s1, s1, -1
  endb

  /* Two writers of one register, whose re-paired lanes can run in the other order */
  bundle
  slot 2
  addi s7, a4, 1
  addi s8, a4, 2
  addi t0, a4, 3
  addi s8, a4, 4
  addi s7, a4, 5
  endb

  bundle
  sw a3, -4(s5)
  lw t2, -4(s5)
  slli t3, a4, 1
  or t4, a5, a6
  mulh s3, a6, a1
  addi s0, s0, 4
  add s4, s4, a4
  bne s1, x0, 1b
  endb

  /* Fold the results */
  bundle
  accrdl a1, acc0
  accrdl a2, acc1
  add a4, t2, t3
  xor a5, t4, s3
  endb
  chk s1, 0
  chk s4, 952
  chk a1, -240
  chk a2, -240
  chk s7, 117
  chk s8, 116
#endif

  test_pass
