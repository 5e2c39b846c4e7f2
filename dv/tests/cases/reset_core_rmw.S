/* Core resets during the read-modify-writes of byte stores */

#include "bundle.h"

#define RUNS 4
#define AREA_BYTES 8

  .data
  .balign 16
boot_count:
  .word 0
  .balign 64
areas:
  .space RUNS * AREA_BYTES

  .text
  .globl test_main
test_main:
  la32 s0, boot_count
  op1 lw s1, 0(s0)
  li32 s2, RUNS
  opl bgeu s1, s2, .Lcheck

  /* Count the run, and let the count drain long before the reset */
  la32 s3, areas
  op1 slli s4, s1, 3
  bundle
  add s3, s3, s4
  addi s1, s1, 1
  endb
  op1 sw s1, 0(s0)
  opl fence

  /* Eight nonzero bytes that tell run and position apart */
  op1 slli s5, s1, 4
  bundle
  addi a0, s5, 1
  addi a1, s5, 2
  endb
  bundle
  addi a2, s5, 3
  addi a3, s5, 4
  endb
  bundle
  addi a4, s5, 5
  addi a5, s5, 6
  endb
  bundle
  addi a6, s5, 7
  addi t0, s5, 8
  endb

  /* Byte stores, two a bundle into one word, with the reset timed from their first bundle */
  .globl reset_site
reset_site:
  bundle
  sb a0, 0(s3)
  sb a1, 1(s3)
  endb
  bundle
  sb a2, 2(s3)
  sb a3, 3(s3)
  endb
  bundle
  sb a4, 4(s3)
  sb a5, 5(s3)
  endb
  bundle
  sb a6, 6(s3)
  sb t0, 7(s3)
  endb

  /* Wait for the reset, and fail a run that is not reset */
  li32 s6, 4000
.Lwait:
  op1 addi s6, s6, -1
  opl bne s6, x0, .Lwait
  op1 addi t5, x0, 100
  opl j test_fail

  /* Check that every area holds a prefix of its burst, byte by byte */
.Lcheck:
  la32 s3, areas
  op1 addi s7, x0, RUNS * AREA_BYTES
  op1 addi s8, x0, 0
  op1 addi s9, x0, 0
.Lword:
  op1 lbu a0, 0(s3)
  opl beq a0, x0, .Lempty
  opl beq s9, x0, .Lnext
  op1 addi t5, x0, 101
  opl j test_fail
.Lempty:
  op1 addi s9, x0, 1
.Lnext:
  bundle
  addi s3, s3, 1
  addi s8, s8, 1
  endb
  op1 andi t1, s8, AREA_BYTES - 1
  opl bne t1, x0, .Lsame
  op1 addi s9, x0, 0
.Lsame:
  opl bltu s8, s7, .Lword
  chk s1, RUNS

  test_pass
