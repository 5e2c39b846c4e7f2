/* Two writes of one bundle to one register, in one group and across the groups of a split */

#include "bundle.h"

  .data
  .balign 16
cells:
  .word 0x600dcafe
  .word 0

  .text
  .globl test_main
test_main:
  la32 s0, cells
  li32 a1, 0x00012345
  li32 a2, 0x00000100

  /* ALU writes in the first and the second half */
  bundle
  addi a3, x0, 1
  slot HALF_SLOT
  addi a3, x0, 2
  endb
  chk a3, 2

  /* ALU writes in the last slot of each half */
  bundle
  slot HALF_SLOT - 1
  lui a4, 0x12345
  slot LAST_SLOT
  addi a4, x0, 5
  endb
  chk a4, 5

  /* Load in slot 0 under an ALU write in the second half */
  bundle
  lw a5, 0(s0)
  slot HALF_SLOT
  addi a5, x0, 7
  endb
  chk a5, 7

  /* Multiply in slot 0 under an ALU write, and an ALU write under a multiply */
  bundle
  mul a6, a1, a2
  slot HALF_SLOT
  addi a6, x0, 3
  endb
  chk a6, 3
  bundle
  addi a6, x0, 3
  mul a6, a1, a2
  endb
  chk a6, 0x01234500

  /* Two loads into one register, the slot-1 value stands */
#if NUM_SLOTS > 2
  bundle
  lw a5, 0(s0)
  lw a5, 4(s0)
  endb
  chk a5, 0
  bundle
  addi a5, x0, 9
  lw a5, 0(s0)
  endb
  chk a5, 0x600dcafe
#endif

  /* Accumulator write under a clear, and a clear under a write */
  bundle
  accwr acc1, a1, a2
  accclr acc1
  endb
  op1 accrdl a3, acc1
  chk a3, 0
  bundle
  accclr acc1
  accwr acc1, a1, a2
  endb
  op1 accrdl a3, acc1
  chk a3, 0x00012345
  op1 accrdh a3, acc1
  chk a3, 0x00000100

  /* The same across the halves of a split bundle */
#if NUM_SLOTS == 8
  bundle
  accwr acc2, a1, a2
  slot HALF_SLOT
  accclr acc2
  endb
  op1 accrdl a3, acc2
  chk a3, 0
  bundle
  slot 1
  accclr acc3
  slot HALF_SLOT + 1
  accwr acc3, a2, a1
  endb
  op1 accrdh a3, acc3
  chk a3, 0x00012345
#endif

  test_pass
