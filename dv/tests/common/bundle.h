/* Coriander-DSP bundle and operation macros */

#ifndef CORIANDER_BUNDLE_H
#define CORIANDER_BUNDLE_H

#ifndef NUM_SLOTS
#error "NUM_SLOTS must be given, for example -DNUM_SLOTS=8"
#endif

#define BUNDLE_BYTES (4 * NUM_SLOTS)
#define LAST_SLOT (NUM_SLOTS - 1)

/* Upper half of a paired build, where a split bundle's second group starts */
#define HALF_SLOT (NUM_SLOTS / 2)

#define NOP_WORD 0x00000013
#define DTCM_BASE 0x00100000
#define DTCM_MIN_BYTES 0x4000
#define LRW_BASE 0x00200000
#define DEVICE_ADDR 0x40000000

/* Exception causes */
#define CAUSE_INSTR_MISALIGNED 0
#define CAUSE_INSTR_ACCESS 1
#define CAUSE_ILLEGAL 2
#define CAUSE_BREAKPOINT 3
#define CAUSE_LOAD_MISALIGNED 4
#define CAUSE_LOAD_ACCESS 5
#define CAUSE_STORE_MISALIGNED 6
#define CAUSE_STORE_ACCESS 7
#define CAUSE_ECALL_M 11

/* Test end system call */
#define EXIT_SYSCALL 93

  /* Relaxation would move words across bundle boundaries */
  .option norelax

  /* Register numbers for the 6-bit fields */
  .set .Lr_x0, 0; .set .Lr_x1, 1; .set .Lr_x2, 2; .set .Lr_x3, 3; .set .Lr_x4, 4; .set .Lr_x5, 5; .set .Lr_x6, 6; .set .Lr_x7, 7
  .set .Lr_x8, 8; .set .Lr_x9, 9; .set .Lr_x10, 10; .set .Lr_x11, 11; .set .Lr_x12, 12; .set .Lr_x13, 13; .set .Lr_x14, 14; .set .Lr_x15, 15
  .set .Lr_x16, 16; .set .Lr_x17, 17; .set .Lr_x18, 18; .set .Lr_x19, 19; .set .Lr_x20, 20; .set .Lr_x21, 21; .set .Lr_x22, 22; .set .Lr_x23, 23
  .set .Lr_x24, 24; .set .Lr_x25, 25; .set .Lr_x26, 26; .set .Lr_x27, 27; .set .Lr_x28, 28; .set .Lr_x29, 29; .set .Lr_x30, 30; .set .Lr_x31, 31
  .set .Lr_x32, 32; .set .Lr_x33, 33; .set .Lr_x34, 34; .set .Lr_x35, 35; .set .Lr_x36, 36; .set .Lr_x37, 37; .set .Lr_x38, 38; .set .Lr_x39, 39
  .set .Lr_x40, 40; .set .Lr_x41, 41; .set .Lr_x42, 42; .set .Lr_x43, 43; .set .Lr_x44, 44; .set .Lr_x45, 45; .set .Lr_x46, 46; .set .Lr_x47, 47
  .set .Lr_x48, 48; .set .Lr_x49, 49; .set .Lr_x50, 50; .set .Lr_x51, 51; .set .Lr_x52, 52; .set .Lr_x53, 53; .set .Lr_x54, 54; .set .Lr_x55, 55
  .set .Lr_x56, 56; .set .Lr_x57, 57; .set .Lr_x58, 58; .set .Lr_x59, 59; .set .Lr_x60, 60; .set .Lr_x61, 61; .set .Lr_x62, 62; .set .Lr_x63, 63
  .set .Lr_zero, 0; .set .Lr_ra, 1; .set .Lr_sp, 2; .set .Lr_gp, 3; .set .Lr_tp, 4; .set .Lr_t0, 5; .set .Lr_t1, 6; .set .Lr_t2, 7
  .set .Lr_s0, 8; .set .Lr_s1, 9; .set .Lr_a0, 10; .set .Lr_a1, 11; .set .Lr_a2, 12; .set .Lr_a3, 13; .set .Lr_a4, 14; .set .Lr_a5, 15
  .set .Lr_a6, 16; .set .Lr_a7, 17; .set .Lr_s2, 18; .set .Lr_s3, 19; .set .Lr_s4, 20; .set .Lr_s5, 21; .set .Lr_s6, 22; .set .Lr_s7, 23
  .set .Lr_s8, 24; .set .Lr_s9, 25; .set .Lr_s10, 26; .set .Lr_s11, 27; .set .Lr_t3, 28; .set .Lr_t4, 29; .set .Lr_t5, 30; .set .Lr_t6, 31
  .set .Lr_fp, 8
  .set .Lr_acc0, 0; .set .Lr_acc1, 1; .set .Lr_acc2, 2; .set .Lr_acc3, 3

  .set .Lbundle_start, 0
  .set .Lbundle_open, 0
  .set .Lcheck_id, 0

/* Bundle forming */

  /* Open a bundle at the next bundle boundary */
  .macro bundle
  .if .Lbundle_open
  endb
  .endif
  .balignl BUNDLE_BYTES, NOP_WORD
  .set .Lbundle_start, .
  .set .Lbundle_open, 1
  .endm

  /* Pad with NOPs up to slot n of the open bundle */
  .macro slot n
  .if (. - .Lbundle_start) > (4 * (\n))
  .error "slot \n is already filled"
  .endif
  .rept ((4 * (\n)) - (. - .Lbundle_start)) / 4
  addi x0, x0, 0
  .endr
  .endm

  .macro last
  slot LAST_SLOT
  .endm

  /*
   * Close the open bundle and fill the rest with NOPs. A bundle must hold
   * at least one word, so write addi x0, x0, 0 for a bundle of NOPs.
   */
  .macro endb
  .balignl BUNDLE_BYTES, NOP_WORD
  .org .Lbundle_start + BUNDLE_BYTES
  .set .Lbundle_open, 0
  .endm

  /* One operation in slot 0 of its own bundle */
  .macro op1 insn:vararg
  bundle
  \insn
  endb
  .endm

  /* One operation in the last slot of its own bundle */
  .macro opl insn:vararg
  bundle
  last
  \insn
  endb
  .endm

  /* Load a constant over two bundles where it needs lui and addi */
  .macro li32 reg, value
  .if ((\value) >= -2048) && ((\value) <= 2047)
  op1 addi \reg, x0, \value
  .else
  op1 lui \reg, %hi(\value)
  op1 addi \reg, \reg, %lo(\value)
  .endif
  .endm

  /* Load a symbol address over two bundles */
  .macro la32 reg, symbol
  op1 lui \reg, %hi(\symbol)
  op1 addi \reg, \reg, %lo(\symbol)
  .endm

/* Self-checking */

  /* Branch to the mismatch exit, which may lie beyond a branch's reach */
  .macro check_branch reg, other
  opl beq \reg, \other, .Lcheck_ok\@
  opl j .Lcheck_fail
.Lcheck_ok\@:
  .endm

  /* Compare reg with a constant, end with the check number on mismatch */
  .macro chk reg, value
  .set .Lcheck_id, .Lcheck_id + 1
  .if ((\value) >= -2048) && ((\value) <= 2047)
  bundle
  addi t6, x0, \value
  addi t5, x0, .Lcheck_id
  endb
  .else
  bundle
  lui t6, %hi(\value)
  addi t5, x0, .Lcheck_id
  endb
  op1 addi t6, t6, %lo(\value)
  .endif
  check_branch \reg, t6
  .endm

  /* Compare reg with a symbol address */
  .macro chka reg, symbol
  .set .Lcheck_id, .Lcheck_id + 1
  bundle
  lui t6, %hi(\symbol)
  addi t5, x0, .Lcheck_id
  endb
  op1 addi t6, t6, %lo(\symbol)
  check_branch \reg, t6
  .endm

  /* Compare two registers */
  .macro chkr reg, other
  .set .Lcheck_id, .Lcheck_id + 1
  op1 addi t5, x0, .Lcheck_id
  check_branch \reg, \other
  .endm

  /* End the test with a code, 0 for pass */
  .macro test_end code
  bundle
  addi a7, x0, EXIT_SYSCALL
  addi a0, x0, \code
  endb
  opl ecall
  .endm

  /* Pass, followed by the local mismatch exit that chk branches to */
  .macro test_pass
  test_end 0
.Lcheck_fail:
  opl j test_fail
  .endm

/* Table-driven checks */

  /*
   * Run "op a3, a1, a2" over rows of a1, a2 and the expected a3 at the
   * table, and end with code plus the row number on a mismatch. The loop
   * uses s3 to s5 and a1 to a4.
   */
  .macro table_check op, table, count, code, operands
  la32 s3, \table
  li32 s4, \count
  li32 s5, \code
.Ltable_loop\@:
  op1 lw a1, 0(s3)
  op1 lw a2, 4(s3)
  op1 lw a4, 8(s3)
  op1 \op a3, \operands
  bundle
  addi s5, s5, 1
  last
  bne a3, a4, .Ltable_fail\@
  endb
  bundle
  addi s3, s3, 12
  addi s4, s4, -1
  endb
  opl bne s4, x0, .Ltable_loop\@
  opl j .Ltable_done\@
.Ltable_fail\@:
  op1 addi t5, s5, 0
  opl j test_fail
.Ltable_done\@:
  .endm

  .macro table_two op, table, count, code
  table_check \op, \table, \count, \code, "a1, a2"
  .endm

  .macro table_one op, table, count, code
  table_check \op, \table, \count, \code, "a1"
  .endm

/* Trap recording */

  /*
   * Record mcause in t3, mepc in t4, mtval in gp and mstatus in s8, copy s9
   * to s10, count the trap in s11 and return past the trapping slot. The copy of s9 shows
   * whether a later slot of the trapping bundle wrote before the trap.
   */
  .macro trap_record_handler
  bundle
trap_record:
  last
  csrr t3, mcause
  endb
  opl csrr t4, mepc
  opl csrr gp, mtval
  opl csrr s8, mstatus
  bundle
  addi s11, s11, 1
  addi s10, s9, 0
  endb
  bundle
  addi t6, t4, 4
  addi t5, x0, CAUSE_ECALL_M
  endb
  opl bne t3, t5, .Ltrap_record_return
  op1 addi t5, x0, EXIT_SYSCALL
  opl bne a7, t5, .Ltrap_record_return
  opl j test_trap_end
.Ltrap_record_return:
  opl csrw mepc, t6
  opl mret
  .endm

  .macro trap_record_install
  la32 t0, trap_record
  opl csrw mtvec, t0
  .endm

  /* Check the last recorded trap and the trap count */
  .macro chk_trap count, cause, epc, tval
  chk s11, \count
  chk t3, \cause
  chka t4, \epc
  chk gp, \tval
  .endm

/* FENCE.I without the Zifencei option */
  .macro fence_i
  .insn i 0x0f, 1, x0, x0, 0
  .endm

/* DSP operations */

  .macro dsp_word opcode, funct7, rs2, rs1, rd
  .word (((\funct7) & 0x7f) << 25) | (((\rs2) & 0x3f) << 19) | (((\rs1) & 0x3f) << 13) | (((\rd) & 0x3f) << 7) | ((\opcode) & 0x7f)
  .endm

  .macro dsp0_rr funct7, rd, rs1, rs2
  dsp_word 0x0b, \funct7, .Lr_\rs2, .Lr_\rs1, .Lr_\rd
  .endm

  .macro dsp0_r funct7, rd, rs1
  dsp_word 0x0b, \funct7, 0, .Lr_\rs1, .Lr_\rd
  .endm

  .macro dsp0_ri funct7, rd, rs1, imm
  dsp_word 0x0b, \funct7, \imm, .Lr_\rs1, .Lr_\rd
  .endm

  /* Saturating unit, custom-0 */
  .macro sadd rd, rs1, rs2
  dsp0_rr 0x00, \rd, \rs1, \rs2
  .endm
  .macro ssub rd, rs1, rs2
  dsp0_rr 0x01, \rd, \rs1, \rs2
  .endm
  .macro sneg rd, rs1
  dsp0_r 0x02, \rd, \rs1
  .endm
  .macro sabs rd, rs1
  dsp0_r 0x03, \rd, \rs1
  .endm
  .macro ssll rd, rs1, rs2
  dsp0_rr 0x04, \rd, \rs1, \rs2
  .endm
  .macro sslli rd, rs1, imm
  dsp0_ri 0x05, \rd, \rs1, \imm
  .endm
  .macro dmin rd, rs1, rs2
  dsp0_rr 0x06, \rd, \rs1, \rs2
  .endm
  .macro dmax rd, rs1, rs2
  dsp0_rr 0x07, \rd, \rs1, \rs2
  .endm
  .macro dminu rd, rs1, rs2
  dsp0_rr 0x08, \rd, \rs1, \rs2
  .endm
  .macro dmaxu rd, rs1, rs2
  dsp0_rr 0x09, \rd, \rs1, \rs2
  .endm
  .macro clip rd, rs1, imm
  dsp0_ri 0x0a, \rd, \rs1, \imm
  .endm
  .macro cls rd, rs1
  dsp0_r 0x0b, \rd, \rs1
  .endm
  .macro mov rd, rs1
  dsp0_r 0x0c, \rd, \rs1
  .endm
  .macro mulq15 rd, rs1, rs2
  dsp0_rr 0x10, \rd, \rs1, \rs2
  .endm
  .macro mulq31 rd, rs1, rs2
  dsp0_rr 0x11, \rd, \rs1, \rs2
  .endm

  /* Accumulator unit, custom-1 */
  .macro mac acc, rs1, rs2
  dsp_word 0x2b, 0x00, .Lr_\rs2, .Lr_\rs1, .Lr_\acc
  .endm
  .macro msu acc, rs1, rs2
  dsp_word 0x2b, 0x01, .Lr_\rs2, .Lr_\rs1, .Lr_\acc
  .endm
  .macro macs acc, rs1, rs2
  dsp_word 0x2b, 0x02, .Lr_\rs2, .Lr_\rs1, .Lr_\acc
  .endm
  .macro msus acc, rs1, rs2
  dsp_word 0x2b, 0x03, .Lr_\rs2, .Lr_\rs1, .Lr_\acc
  .endm
  .macro accrd rd, acc, imm
  dsp_word 0x2b, 0x08, \imm, .Lr_\acc, .Lr_\rd
  .endm
  .macro accrdl rd, acc
  dsp_word 0x2b, 0x09, 0, .Lr_\acc, .Lr_\rd
  .endm
  .macro accrdh rd, acc
  dsp_word 0x2b, 0x0a, 0, .Lr_\acc, .Lr_\rd
  .endm
  .macro accwr acc, rs1, rs2
  dsp_word 0x2b, 0x0c, .Lr_\rs2, .Lr_\rs1, .Lr_\acc
  .endm
  .macro accclr acc
  dsp_word 0x2b, 0x0d, 0, 0, .Lr_\acc
  .endm
  .macro lpsetup loop, rs1, imm
  dsp_word 0x2b, 0x10, \imm, .Lr_\rs1, \loop
  .endm

#endif
