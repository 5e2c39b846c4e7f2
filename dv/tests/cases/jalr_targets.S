/* JALR targets that the BTB predicts, mispredicts or cannot reach, behind held groups */

#include "bundle.h"

#if NUM_SLOTS == 4
#define MUL_HIGH 1
#else
#define MUL_HIGH HALF_SLOT
#endif

  .data
  .balign 16
targets:
  .word .Lland_even, .Lland_odd
scratch:
  .word 0

  .text
  .globl test_main
test_main:
  trap_record_install
  la32 s0, targets
  la32 s9, scratch
  li32 a1, 1000
  li32 a2, 7
  op1 addi s1, x0, 1
  op1 addi s2, x0, 0
  op1 addi s3, x0, 6

  /* A loop whose JALR alternates between two targets, so the BTB mispredicts every pass */
.Lloop:
  op1 andi t0, s3, 1
  op1 slli t0, t0, 2
  op1 add t0, t0, s0
  op1 lw t1, 0(t0)
  bundle
  div t2, a1, a2
  slot MUL_HIGH
  divu t3, t1, s1
  endb
  opl jalr ra, 0(t3)
  op1 addi s2, s2, 100
.Lland_even:
  op1 addi s2, s2, 1
  bundle
.Lland_odd:
  addi s2, s2, 2
  endb
  op1 addi s3, s3, -1
  opl bne s3, x0, .Lloop
  chk s2, 3 * 3 + 3 * 2
  chk t2, 142

  /* The same target every pass, which the BTB predicts after the first, behind a load that waits */
  op1 addi s3, x0, 4
  op1 addi s2, x0, 0
.Lsame:
  bundle
  sb s3, 1(s9)
  last
  auipc t4, 0
  endb
  bundle
  lw a3, 0(s9)
  slot MUL_HIGH
  addi s4, x0, 1
  endb
  opl jalr ra, 4 * BUNDLE_BYTES - 4 * LAST_SLOT(t4)
  op1 addi s2, s2, 100
  bundle
  addi s2, s2, 1
  last
  addi s5, ra, 0
  endb
  op1 addi s3, s3, -1
  opl bne s3, x0, .Lsame
  chk s2, 4
  chka s5, .Lsame + 3 * BUNDLE_BYTES
  chk a3, 0x100

  /* A target inside a bundle, with the link read at once */
  la32 t4, .Linside
  op1 addi s6, x0, 0
  opl jalr ra, 1(t4)
  bundle
  addi s6, s6, 100
  last
.Linside:
  addi s7, ra, 0
  endb
  chk s6, 0
  chka s7, .Linside - 4 * LAST_SLOT

  /* Misaligned targets trap on the JALR and write no link */
  op1 addi s11, x0, 0
  op1 addi ra, x0, 0x55
  la32 t4, .Lmisaligned_target
  bundle
  last
.Lmisaligned:
  jalr ra, 2(t4)
  endb
  op1 addi s8, ra, 0
.Lmisaligned_target:
  chk s11, 1
  chk t3, CAUSE_INSTR_MISALIGNED
  chka t4, .Lmisaligned
  chka gp, .Lmisaligned_target + 2
  chk s8, 0x55
  test_pass

  trap_record_handler
