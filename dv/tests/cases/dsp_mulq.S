/* Q15 and Q31 multiplies with rounding and saturation */

#include "bundle.h"

  .data
  .balign 16
table_mulq15:
  .word 0x00008000, 0x00008000, 0x00007fff
  .word 0x12348000, 0xabcd8000, 0x00007fff
  .word 0x00004000, 0x00000001, 0x00000001
  .word 0x0000c000, 0x00000001, 0x00000000
  .word 0x0000c000, 0x00000003, 0xffffffff
  .word 0x00007fff, 0x00007fff, 0x00007ffe
  .word 0x00008000, 0x00007fff, 0xffff8001
  .word 0x00004000, 0x00004000, 0x00002000
  .word 0x0000ffff, 0x0000ffff, 0x00000000
  .word 0x00000001, 0x00004000, 0x00000001
  .word 0x0000ffff, 0x00004000, 0x00000000
  .word 0x00000001, 0x0000c000, 0x00000000
  .word 0xffff8001, 0x00018000, 0x00007fff
table_mulq31:
  .word 0x80000000, 0x80000000, 0x7fffffff
  .word 0x40000000, 0x40000000, 0x20000000
  .word 0xffffffff, 0x40000000, 0x00000000
  .word 0xffffffff, 0xffffffff, 0x00000000
  .word 0x80000000, 0x7fffffff, 0x80000001
  .word 0x7fffffff, 0x7fffffff, 0x7ffffffe
  .word 0x00000001, 0x40000000, 0x00000001
  .word 0xffffffff, 0xc0000000, 0x00000001
  .word 0x80000000, 0x00000001, 0xffffffff
  .word 0x12345678, 0x9abcdef0, 0xf19927ac
  .word 0x80000001, 0x80000000, 0x7fffffff

  .text
  .globl test_main
test_main:
  /* Rounding and saturation corners */
  table_two mulq15, table_mulq15, 13, 0x100
  table_two mulq31, table_mulq31, 11, 0x200

  /* Every multiply slot */
  li32 a1, 0x80008000
  li32 a2, 0x40004000
  bundle
  mulq15 s0, a1, a1
  mulq31 s1, a2, a2
#if NUM_SLOTS == 8
  slot 4
  mulq31 s2, a1, a1
  mulq15 s3, a2, a1
#endif
  endb
  chk s0, 0x7fff
  chk s1, 0x20004000
#if NUM_SLOTS == 8
  chk s2, 0x7fff0001
  chk s3, 0xffffc000
#endif

  /* Result forwarded at distances 1 to 5 */
  .irp distance, 1, 2, 3, 4, 5
  op1 mulq15 a3, a2, a2
  .rept \distance - 1
  op1 addi a4, a4, 1
  .endr
  op1 add a5, a3, a3
  chk a5, 0x4000
  .endr

  /* Chained Q31 products */
  li32 a1, 0x40000000
  op1 mulq31 a3, a1, a1
  op1 mulq31 a3, a3, a1
  op1 mulq31 a3, a3, a3
  chk a3, 0x02000000

  test_pass
