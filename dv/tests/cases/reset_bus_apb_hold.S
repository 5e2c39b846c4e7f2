/* Program work while a configuration write ends at the edge that blocks the bus domain */

#include "reset_work.inc"

  .data
  .balign 16
table:
  .space 256

  .text
  .globl test_main
test_main:
  table_mix table, 100
  test_pass
