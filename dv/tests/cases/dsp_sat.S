/* Saturating unit operations and their corners */

#include "bundle.h"

  .data
  .balign 16
table_sadd:
  .word 0x7fffffff, 0x00000001, 0x7fffffff
  .word 0x80000000, 0xffffffff, 0x80000000
  .word 0x7fffffff, 0x7fffffff, 0x7fffffff
  .word 0x80000000, 0x80000000, 0x80000000
  .word 0x00000064, 0xffffffce, 0x00000032
  .word 0x40000000, 0x3fffffff, 0x7fffffff
  .word 0xc0000000, 0xc0000000, 0x80000000
table_ssub:
  .word 0x80000000, 0x00000001, 0x80000000
  .word 0x7fffffff, 0xffffffff, 0x7fffffff
  .word 0x00000000, 0x80000000, 0x7fffffff
  .word 0x00000005, 0x00000007, 0xfffffffe
  .word 0xffffffff, 0x7fffffff, 0x80000000
  .word 0xfffffffe, 0x7fffffff, 0x80000000
table_sneg:
  .word 0x80000000, 0x00000000, 0x7fffffff
  .word 0x7fffffff, 0x00000000, 0x80000001
  .word 0x00000000, 0x00000000, 0x00000000
  .word 0x00000001, 0x00000000, 0xffffffff
  .word 0xffffffff, 0x00000000, 0x00000001
  .word 0x80000001, 0x00000000, 0x7fffffff
table_sabs:
  .word 0x80000000, 0x00000000, 0x7fffffff
  .word 0xfffffffb, 0x00000000, 0x00000005
  .word 0x00000005, 0x00000000, 0x00000005
  .word 0x00000000, 0x00000000, 0x00000000
  .word 0x80000001, 0x00000000, 0x7fffffff
table_ssll:
  .word 0x00000001, 0x0000001f, 0x7fffffff
  .word 0x40000000, 0x00000001, 0x7fffffff
  .word 0xffffffff, 0x0000001f, 0x80000000
  .word 0xc0000000, 0x00000002, 0x80000000
  .word 0x00000001, 0x00000021, 0x00000002
  .word 0x00012345, 0x00000000, 0x00012345
  .word 0xffff8000, 0x00000010, 0x80000000
  .word 0xffff7fff, 0x00000010, 0x80000000
  .word 0x00000003, 0x0000001e, 0x7fffffff
  .word 0x80000000, 0x00000020, 0x80000000
  .word 0x00000000, 0x0000001f, 0x00000000
table_dmin:
  .word 0xffffffff, 0x00000001, 0xffffffff
  .word 0x80000000, 0x7fffffff, 0x80000000
  .word 0x00000007, 0x00000007, 0x00000007
  .word 0x00000001, 0xffffffff, 0xffffffff
table_dmax:
  .word 0xffffffff, 0x00000001, 0x00000001
  .word 0x80000000, 0x7fffffff, 0x7fffffff
  .word 0x00000007, 0x00000007, 0x00000007
  .word 0x00000001, 0xffffffff, 0x00000001
table_dminu:
  .word 0xffffffff, 0x00000001, 0x00000001
  .word 0x80000000, 0x7fffffff, 0x7fffffff
  .word 0x00000007, 0x00000007, 0x00000007
  .word 0x00000001, 0xffffffff, 0x00000001
table_dmaxu:
  .word 0xffffffff, 0x00000001, 0xffffffff
  .word 0x80000000, 0x7fffffff, 0x80000000
  .word 0x00000007, 0x00000007, 0x00000007
  .word 0x00000001, 0xffffffff, 0xffffffff
table_cls:
  .word 0x00000000, 0x00000000, 0x0000001f
  .word 0xffffffff, 0x00000000, 0x0000001f
  .word 0x00000001, 0x00000000, 0x0000001e
  .word 0x40000000, 0x00000000, 0x00000000
  .word 0x80000000, 0x00000000, 0x00000000
  .word 0xc0000000, 0x00000000, 0x00000001
  .word 0x00008000, 0x00000000, 0x0000000f
  .word 0xffff0000, 0x00000000, 0x0000000f
  .word 0x7fffffff, 0x00000000, 0x00000000
  .word 0xbfffffff, 0x00000000, 0x00000000
  .word 0xfffffffe, 0x00000000, 0x0000001e
table_mov:
  .word 0x89abcdef, 0x00000000, 0x89abcdef
  .word 0x00000000, 0x00000000, 0x00000000

  .text
  .globl test_main
test_main:
  /* Register operands, from the tables */
  table_two sadd, table_sadd, 7, 0x100
  table_two ssub, table_ssub, 6, 0x200
  table_one sneg, table_sneg, 6, 0x300
  table_one sabs, table_sabs, 5, 0x400
  table_two ssll, table_ssll, 11, 0x500
  table_two dmin, table_dmin, 4, 0x600
  table_two dmax, table_dmax, 4, 0x700
  table_two dminu, table_dminu, 4, 0x800
  table_two dmaxu, table_dmaxu, 4, 0x900
  table_one cls, table_cls, 11, 0xa00
  table_one mov, table_mov, 2, 0xb00

  /* Immediate operands */
  li32 a1, 0x00000001
  op1 sslli a3, a1, 31
  chk a3, 0x7fffffff
  li32 a1, 0x00010000
  op1 sslli a3, a1, 15
  chk a3, 0x7fffffff
  li32 a1, 0xfffffffe
  op1 sslli a3, a1, 30
  chk a3, 0x80000000
  li32 a1, 0x00000005
  op1 sslli a3, a1, 0
  chk a3, 0x00000005
  li32 a1, 0xfffffffd
  op1 sslli a3, a1, 30
  chk a3, 0x80000000
  li32 a1, 0x00001234
  op1 sslli a3, a1, 4
  chk a3, 0x00012340
  li32 a1, 0x000000c8
  op1 clip a3, a1, 7
  chk a3, 0x0000007f
  li32 a1, 0xffffff38
  op1 clip a3, a1, 7
  chk a3, 0xffffff80
  li32 a1, 0x00000005
  op1 clip a3, a1, 7
  chk a3, 0x00000005
  li32 a1, 0x0000007f
  op1 clip a3, a1, 7
  chk a3, 0x0000007f
  li32 a1, 0x00000080
  op1 clip a3, a1, 7
  chk a3, 0x0000007f
  li32 a1, 0xffffff80
  op1 clip a3, a1, 7
  chk a3, 0xffffff80
  li32 a1, 0xffffff7f
  op1 clip a3, a1, 7
  chk a3, 0xffffff80
  li32 a1, 0x7fffffff
  op1 clip a3, a1, 0
  chk a3, 0x00000000
  li32 a1, 0x80000000
  op1 clip a3, a1, 0
  chk a3, 0xffffffff
  li32 a1, 0x00000000
  op1 clip a3, a1, 0
  chk a3, 0x00000000
  li32 a1, 0x12345678
  op1 clip a3, a1, 31
  chk a3, 0x12345678
  li32 a1, 0x80000000
  op1 clip a3, a1, 31
  chk a3, 0x80000000
  li32 a1, 0x7fffffff
  op1 clip a3, a1, 30
  chk a3, 0x3fffffff
  li32 a1, 0x80000000
  op1 clip a3, a1, 30
  chk a3, 0xc0000000
  li32 a1, 0x00008000
  op1 clip a3, a1, 15
  chk a3, 0x00007fff
  li32 a1, 0xffff7fff
  op1 clip a3, a1, 15
  chk a3, 0xffff8000

  /* Destination x0 and source x0 */
  li32 a1, 0x7fffffff
  op1 sadd x0, a1, a1
  op1 add a3, x0, x0
  chk a3, 0
  op1 sneg a3, x0
  chk a3, 0
  op1 mov a3, x0
  chk a3, 0

  /* Saturating operations in every slot of one bundle */
  li32 a1, 0x7ffffff0
  li32 a2, 0x20
  bundle
  sadd s0, a1, a2
  ssub s1, a2, a1
#if NUM_SLOTS >= 4
  sneg s2, a1
  sslli s3, a2, 30
#endif
#if NUM_SLOTS == 8
  clip s4, a1, 10
  cls s5, a2
  dmax s6, a1, a2
  mov s7, a2
#endif
  endb
  chk s0, 0x7fffffff
  chk s1, 0x80000030
#if NUM_SLOTS >= 4
  chk s2, 0x80000010
  chk s3, 0x7fffffff
#endif
#if NUM_SLOTS == 8
  chk s4, 0x3ff
  chk s5, 25
  chk s6, 0x7ffffff0
  chk s7, 0x20
#endif

  /* Results forwarded to the next bundle */
  li32 a1, 0x80000000
  op1 sneg a3, a1
  op1 sadd a3, a3, a3
  op1 addi a3, a3, 1
  chk a3, 0x80000000

  test_pass
