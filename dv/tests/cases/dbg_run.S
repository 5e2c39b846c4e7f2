/* Debug halt, register commands, steps and resume over a loop of split bundles */

#include "bundle.h"

#define ITERATIONS 3000

  .text
  .globl test_main
test_main:
  trap_record_install
  li32 a1, 0x5a5a
  opl csrw mscratch, a1
  li32 a1, 11
  li32 a2, 22
  op1 accwr acc1, a1, a2
  li32 a4, ITERATIONS

  /* Every slot busy, so mandatory mode splits each bundle */
  bundle
.Lloop:
  addi s0, s0, 1
#if NUM_SLOTS >= 4
  addi s1, s1, 2
  addi a3, a3, 3
#endif
#if NUM_SLOTS >= 8
  addi s4, s4, 4
  addi s7, s7, 5
  addi a5, a5, 6
  addi a6, a6, 7
#endif
  last
  addi a4, a4, -1
  endb
  opl bne a4, x0, .Lloop

  /* The debugger wrote s9, acc2 and mtval while the core was halted */
  chk s0, ITERATIONS
  chk s9, 0x1234
  op1 accrdl a2, acc2
  chk a2, 7
  op1 accrdh a2, acc2
  chk a2, 5
  opl csrr a2, mtval
  chk a2, 0x777
  chk s11, 0
  test_pass

  trap_record_handler
