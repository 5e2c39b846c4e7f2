/* Machine CSR reads, writes and read-only checks */

#include "bundle.h"

#define W_CSRW_MISA 0x30101073
#define W_CSRR_7C1 0x7c102bf3
#define W_CSRW_MVENDORID 0xf1141073
#define W_CSRW_MIP 0x34441073
#define W_CSRRWI_MHARTID 0xf140d073

  .macro illegal_csr count, word
  op1 addi s7, x0, 0x77
  bundle
  last
illegal_csr\count:
  .word \word
  endb
  chk s11, \count
  chk t3, CAUSE_ILLEGAL
  chka t4, illegal_csr\count
  chk gp, \word
  chk s7, 0x77
  .endm

  .text
  .globl test_main
test_main:
  trap_record_install

  /* mscratch through every access form */
  li32 a1, 0xa5a5f00f
  opl csrw mscratch, a1
  opl csrr a3, mscratch
  chk a3, 0xa5a5f00f
  li32 a2, 0x0000ffff
  opl csrrw a3, mscratch, a2
  chk a3, 0xa5a5f00f
  li32 a1, 0x00ff0000
  opl csrrs a3, mscratch, a1
  chk a3, 0x0000ffff
  li32 a1, 0x0000000f
  opl csrrc a3, mscratch, a1
  chk a3, 0x00ffffff
  opl csrrs a3, mscratch, x0
  chk a3, 0x00fffff0
  opl csrrwi a3, mscratch, 0x15
  chk a3, 0x00fffff0
  opl csrrsi a3, mscratch, 0x0a
  chk a3, 0x15
  opl csrrci a3, mscratch, 0x11
  chk a3, 0x1f
  opl csrr a3, mscratch
  chk a3, 0x0e

  /* Read and write of one CSR in one operation */
  li32 a3, 0x1234
  opl csrrw a3, mscratch, a3
  chk a3, 0x0e
  opl csrr a3, mscratch
  chk a3, 0x1234

  /* mtvec keeps only the bundle-aligned base */
  la32 a1, trap_record + BUNDLE_BYTES - 1
  opl csrw mtvec, a1
  opl csrr a3, mtvec
  chka a3, trap_record
  la32 a1, trap_record
  opl csrw mtvec, a1

  /* mepc bits 1:0 read as zero, mcause and mtval hold what is written */
  li32 a1, 0x00001237
  opl csrw mepc, a1
  opl csrr a3, mepc
  chk a3, 0x00001234
  li32 a1, 7
  opl csrw mcause, a1
  opl csrr a3, mcause
  chk a3, 7
  li32 a1, 0xdeadbeef
  opl csrw mtval, a1
  opl csrr a3, mtval
  chk a3, 0xdeadbeef

  /* Identification registers */
  opl csrr a3, misa
  chk a3, 0x40801100
  opl csrr a3, mvendorid
  chk a3, 0
  opl csrr a3, marchid
  chk a3, 0
  opl csrr a3, mimpid
  chk a3, 0
  opl csrr a3, mhartid
  chk a3, 0

  /* Interrupt registers hold nothing beyond MEIE and MEIP, bit 11 */
  li32 a1, -1
  li32 a2, -2049
  opl csrw mie, a1
  opl csrr a3, mie
  op1 and a3, a3, a2
  chk a3, 0
  opl csrr a3, mip
  op1 and a3, a3, a2
  chk a3, 0
  opl csrw mie, x0

  /* mstatus, MPP reads 3 and MIE holds a write */
  opl csrr a3, mstatus
  op1 srli a3, a3, 11
  op1 andi a3, a3, 3
  chk a3, 3
  opl csrsi mstatus, 8
  opl csrr a3, mstatus
  op1 andi a3, a3, 8
  chk a3, 8
  opl csrci mstatus, 8
  opl csrr a3, mstatus
  op1 andi a3, a3, 8
  chk a3, 0

  /*
   * minstret counts operations, NOPs excluded. A read returns the count
   * before its own operation, so the second read sees the first read and
   * the four operations between them.
   */
  opl csrr s0, minstret
  bundle
  addi a1, x0, 1
  addi x0, s0, 0
  endb
  bundle
  addi a2, x0, 2
  last
  addi a4, x0, 3
  endb
  opl csrr s1, minstret
  op1 sub a3, s1, s0
  chk a3, 5

  /* Earlier slots of the reading bundle commit first, so they are counted */
  opl csrr s0, minstret
  bundle
  addi a1, x0, 1
#if NUM_SLOTS >= 4
  addi a2, x0, 2
#endif
  last
  csrr s1, minstret
  endb
  op1 sub a3, s1, s0
#if NUM_SLOTS >= 4
  chk a3, 3
#else
  chk a3, 2
#endif

  /* A written minstret is read back before further operations count */
  li32 a1, 1000
  opl csrw minstret, a1
  opl csrr a3, minstret
  op1 addi a3, a3, -1000
  op1 sltiu a3, a3, 2
  chk a3, 1
  opl csrr a3, minstreth
  opl csrr a4, mcycleh

  /* mcycle advances */
  opl csrr s0, mcycle
  op1 addi a1, x0, 1
  opl csrr s1, mcycle
  op1 sltu a3, s0, s1
  chk a3, 1

  /* WFI runs as a NOP without the interrupt controller */
  bundle
  addi a1, x0, 6
  last
  wfi
  endb
  chk a1, 6

  /* Writes to read-only registers and an absent register */
  illegal_csr 1, W_CSRW_MISA
  illegal_csr 2, W_CSRR_7C1
  illegal_csr 3, W_CSRW_MVENDORID
  illegal_csr 4, W_CSRW_MIP
  illegal_csr 5, W_CSRRWI_MHARTID

  /* Reads of read-only registers with no write are legal */
  opl csrrs a3, misa, x0
  opl csrrsi a3, mhartid, 0
  opl csrrc a3, mvendorid, x0
  chk s11, 5

  test_pass

  trap_record_handler
