/* Words that look like NOPs but are operations */

#include "bundle.h"

  .text
  .globl test_main
test_main:
  li32 x1, 0x1234
  li32 s0, 77

  /* addi x1, x0, 0 in the upper half of a bundle, where a shadow would run */
  bundle
  addi s1, x0, 5
  slot HALF_SLOT
  addi x1, x0, 0
  endb
  chk x1, 0
  chk s1, 5

  /* The same word alone in the upper half */
  li32 x1, 0x5678
  bundle
  slot HALF_SLOT
  addi x1, x0, 0
  endb
  chk x1, 0

  /* The same word in slot 0 with NOPs around it */
  li32 x1, 0x9abc
  op1 addi x1, x0, 0
  chk x1, 0

  /* Operations with no effect are issued and leave the state alone */
  bundle
  addi x0, s0, 0
  slot HALF_SLOT
  add x0, s0, s0
  endb
  bundle
  ori x0, x0, 0
  last
  addi x0, x0, 1
  endb
  chk s0, 77
  op1 add a3, x0, x0
  chk a3, 0

  test_pass
