/* Accumulator operations, saturation and rounded reads */

#include "bundle.h"

  .data
  .balign 16
accrd_shift0:
  .word 0x7fffffff, 0x00000000, 0x7fffffff
  .word 0x80000000, 0x00000000, 0x7fffffff
  .word 0x80000000, 0xffffffff, 0x80000000
  .word 0x7fffffff, 0xffffffff, 0x80000000
  .word 0x23456789, 0x00000001, 0x7fffffff
accrd_shift1:
  .word 0x00000003, 0x00000000, 0x00000002
  .word 0xfffffffd, 0xffffffff, 0xffffffff
  .word 0x00000001, 0x00000000, 0x00000001
  .word 0xffffffff, 0xffffffff, 0x00000000
  .word 0x00000002, 0x00000000, 0x00000001
  .word 0xfffffffe, 0xffffffff, 0xffffffff
accrd_shift16:
  .word 0xffff0000, 0x00007fff, 0x7fffffff
  .word 0xffff8000, 0x00007fff, 0x7fffffff
  .word 0x00000000, 0xffff8000, 0x80000000
  .word 0xffff7fff, 0xffff7fff, 0x80000000
  .word 0x12348000, 0x00000000, 0x00001235
accrd_shift31:
  .word 0x40000000, 0x00000000, 0x00000001
  .word 0x3fffffff, 0x00000000, 0x00000000
  .word 0xc0000000, 0xffffffff, 0x00000000
  .word 0xbfffffff, 0xffffffff, 0xffffffff
  .word 0xc0000000, 0x3fffffff, 0x7fffffff
  .word 0x00000000, 0x40000000, 0x7fffffff
  .word 0xffffffff, 0x00000000, 0x00000002
accrd_shift32:
  .word 0x80000000, 0x00000005, 0x00000006
  .word 0x7fffffff, 0x00000005, 0x00000005
  .word 0x80000000, 0xfffffffa, 0xfffffffb
  .word 0x7fffffff, 0xfffffffa, 0xfffffffa
accrd_shift63:
  .word 0xffffffff, 0x7fffffff, 0x00000001
  .word 0x00000000, 0x80000000, 0xffffffff
  .word 0x00000000, 0x40000000, 0x00000001
  .word 0xffffffff, 0x3fffffff, 0x00000000
  .word 0x00000000, 0xc0000000, 0x00000000
  .word 0xffffffff, 0xbfffffff, 0xffffffff
  .word 0x00000000, 0x00000000, 0x00000000
mac_rows_mac:
  .word 0x00000000, 0x00000000, 0x00000007, 0x00000006, 0x0000002a, 0x00000000
  .word 0x0000002a, 0x00000000, 0xffffffff, 0x00000005, 0x00000025, 0x00000000
  .word 0x00000000, 0x7fffffff, 0x7fffffff, 0x7fffffff, 0x00000001, 0xbffffffe
  .word 0xfffffff0, 0x7fffffff, 0x00000004, 0x00000004, 0x00000000, 0x80000000
mac_rows_msu:
  .word 0x00000000, 0x00000000, 0x00000007, 0x00000006, 0xffffffd6, 0xffffffff
  .word 0x00000000, 0x00000000, 0x80000000, 0x80000000, 0x00000000, 0xc0000000
  .word 0x00000010, 0x80000000, 0x00000004, 0x00000005, 0xfffffffc, 0x7fffffff
mac_rows_macs:
  .word 0x00000000, 0x7fffffff, 0x7fffffff, 0x7fffffff, 0xffffffff, 0x7fffffff
  .word 0x00000000, 0x80000001, 0x80000000, 0x7fffffff, 0x00000000, 0x80000000
  .word 0xfffffff0, 0x7fffffff, 0x00000003, 0x00000005, 0xffffffff, 0x7fffffff
  .word 0xfffffff0, 0x7fffffff, 0x00000004, 0x00000004, 0xffffffff, 0x7fffffff
  .word 0x00000000, 0x80000000, 0x80000000, 0x80000000, 0x00000000, 0xc0000000
mac_rows_msus:
  .word 0x00000000, 0x80000001, 0x7fffffff, 0x7fffffff, 0x00000000, 0x80000000
  .word 0x00000000, 0x7fffffff, 0x80000000, 0x7fffffff, 0xffffffff, 0x7fffffff
  .word 0x00000010, 0x80000000, 0x00000004, 0x00000004, 0x00000000, 0x80000000
  .word 0x00000010, 0x80000000, 0xfffffffc, 0x00000004, 0x00000020, 0x80000000
  .word 0xffffffff, 0x7fffffff, 0x80000000, 0x80000000, 0xffffffff, 0x3fffffff

  /* Load acc2 from a row, read it back with a shift, compare */
  .macro accrd_table shift, table, count, code
  la32 s3, \table
  li32 s4, \count
  li32 s5, \code
.Laccrd_loop\@:
  bundle
  lw a1, 0(s3)
  endb
  op1 lw a2, 4(s3)
  op1 lw a4, 8(s3)
  op1 accwr acc2, a1, a2
  op1 accrd a3, acc2, \shift
  bundle
  addi s5, s5, 1
  last
  bne a3, a4, .Laccrd_fail\@
  endb
  bundle
  addi s3, s3, 12
  addi s4, s4, -1
  endb
  opl bne s4, x0, .Laccrd_loop\@
  opl j .Laccrd_done\@
.Laccrd_fail\@:
  op1 addi t5, s5, 0
  opl j test_fail
.Laccrd_done\@:
  .endm

  /* Load acc1, apply op with two operands, compare both halves */
  .macro mac_table op, table, count, code
  la32 s3, \table
  li32 s4, \count
  li32 s5, \code
.Lmac_loop\@:
  op1 lw a1, 0(s3)
  op1 lw a2, 4(s3)
  op1 accwr acc1, a1, a2
  op1 lw a1, 8(s3)
  op1 lw a2, 12(s3)
  op1 \op acc1, a1, a2
  bundle
  accrdl a3, acc1
  accrdh a5, acc1
  endb
  op1 lw a4, 16(s3)
  op1 lw a6, 20(s3)
  bundle
  addi s5, s5, 1
  last
  bne a3, a4, .Lmac_fail\@
  endb
  opl bne a5, a6, .Lmac_fail\@
  bundle
  addi s3, s3, 24
  addi s4, s4, -1
  endb
  opl bne s4, x0, .Lmac_loop\@
  opl j .Lmac_done\@
.Lmac_fail\@:
  op1 addi t5, s5, 0
  opl j test_fail
.Lmac_done\@:
  .endm

  .text
  .globl test_main
test_main:
  /* Write, read and clear each accumulator */
  li32 a1, 0x89abcdef
  li32 a2, 0x01234567
  op1 accwr acc0, a1, a2
  op1 accwr acc1, a2, a1
  op1 accwr acc2, a1, a1
  op1 accwr acc3, a2, a2
  bundle
  accrdl s0, acc0
  accrdh s1, acc0
  endb
  bundle
  accrdl s2, acc1
  accrdh s3, acc1
  endb
  bundle
  accrdl s4, acc2
  accrdh s5, acc3
  endb
  chk s0, 0x89abcdef
  chk s1, 0x01234567
  chk s2, 0x01234567
  chk s3, 0x89abcdef
  chk s4, 0x89abcdef
  chk s5, 0x01234567
  op1 accclr acc1
  bundle
  accrdl s2, acc1
  accrdh s3, acc1
  endb
  bundle
  accrdl s0, acc0
  accrdh s5, acc3
  endb
  chk s2, 0
  chk s3, 0
  chk s0, 0x89abcdef
  chk s5, 0x01234567

  /* Multiply-accumulate wrap and saturation */
  mac_table mac, mac_rows_mac, 4, 0x1000
  mac_table msu, mac_rows_msu, 3, 0x1100
  mac_table macs, mac_rows_macs, 5, 0x1200
  mac_table msus, mac_rows_msus, 5, 0x1300

  /* Rounded reads with shifts 0, 1, 16, 31, 32 and 63 */
  accrd_table 0, accrd_shift0, 5, 0x100
  accrd_table 1, accrd_shift1, 6, 0x200
  accrd_table 16, accrd_shift16, 5, 0x300
  accrd_table 31, accrd_shift31, 7, 0x400
  accrd_table 32, accrd_shift32, 4, 0x500
  accrd_table 63, accrd_shift63, 7, 0x600

  /* Accumulator operations in every multiply slot */
  li32 a1, 1000
  li32 a2, -3
  op1 accclr acc0
  op1 accclr acc3
  bundle
  mac acc0, a1, a2
  msu acc3, a1, a2
#if NUM_SLOTS == 8
  slot 4
  accwr acc1, a1, a2
  accclr acc2
#endif
  endb
  bundle
  accrdl s0, acc0
  accrd s1, acc3, 1
#if NUM_SLOTS == 8
  slot 4
  accrdh s2, acc1
  accrdl s3, acc2
#endif
  endb
  chk s0, -3000
  chk s1, 1500
#if NUM_SLOTS == 8
  chk s2, -3
  chk s3, 0
#endif

  /* Accumulator results read at distances 1 to 5 */
  li32 a1, 12
  li32 a2, 11
  .irp distance, 1, 2, 3, 4, 5
  op1 accclr acc0
  op1 mac acc0, a1, a2
  .rept \distance - 1
  op1 addi a4, a4, 1
  .endr
  op1 accrdl a3, acc0
  chk a3, 132
  op1 accwr acc1, a2, a1
  .rept \distance - 1
  op1 addi a4, a4, 1
  .endr
  op1 mac acc1, a1, a1
  op1 accrdh a3, acc1
  chk a3, 12
  op1 accrd a3, acc0, 2
  .rept \distance - 1
  op1 addi a4, a4, 1
  .endr
  op1 add a5, a3, a3
  chk a5, 66
  .endr

  test_pass
