/* Counted loops through the branch target buffer */

#include "bundle.h"

  .text
  .globl test_main
test_main:
  /* Sum of 1 to 10 */
  bundle
  addi s0, x0, 10
  addi s1, x0, 0
  endb
1:
  op1 add s1, s1, s0
  op1 addi s0, s0, -1
  opl bne s0, x0, 1b
  chk s1, 55

  /* Loop closing branch in a bundle with other work */
  bundle
  addi s0, x0, 0
  addi s1, x0, 0
  endb
  li32 s2, 16
2:
  op1 addi s0, s0, 1
  bundle
  addi s1, s1, 3
  last
  bne s0, s2, 2b
  endb
  chk s0, 16
  chk s1, 48

  /* Nested loops, 3 by 4 */
  bundle
  addi s3, x0, 3
  addi s5, x0, 0
  endb
3:
  op1 addi s4, x0, 4
4:
  op1 addi s5, s5, 1
  op1 addi s4, s4, -1
  opl bne s4, x0, 4b
  op1 addi s3, s3, -1
  opl bne s3, x0, 3b
  chk s5, 12

  /* Inner forward branch taken on every other pass */
  bundle
  addi s0, x0, 9
  addi s6, x0, 0
  endb
  op1 addi s7, x0, 0
5:
  op1 andi t0, s0, 1
  opl beq t0, x0, 6f
  op1 addi s6, s6, 1
6:
  op1 addi s7, s7, 1
  op1 addi s0, s0, -1
  opl bge s0, x0, 5b
  chk s6, 5
  chk s7, 10

  /* Call inside a loop */
  op1 addi s0, x0, 4
  op1 addi s8, x0, 0
7:
  opl jal ra, add_seven
  op1 addi s0, s0, -1
  opl bltu x0, s0, 7b
  chk s8, 28
  opl j 8f

add_seven:
  op1 addi s8, s8, 7
  opl jalr x0, 0(ra)

8:
  /* Loop of a hundred passes */
  li32 s0, 100
  op1 addi s9, x0, 0
9:
  bundle
  addi s0, s0, -1
  addi s9, s9, 2
  endb
  opl blt x0, s0, 9b
  chk s9, 200

  test_pass
