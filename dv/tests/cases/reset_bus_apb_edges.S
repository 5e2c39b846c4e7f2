/* Program work while configuration transfers meet the end of bus resets */

#include "reset_work.inc"

  .data
  .balign 16
table:
  .space 256

  .text
  .globl test_main
test_main:
  table_mix table, 200
  test_pass
