/* Illegal instructions: bundle rules and reserved encodings */

#include "bundle.h"

/* Words of the illegal operations */
#define W_ADDI_S7_S5 0x001a8b93
#define W_ACCRDL_S7_ACC0 0x12000bab
#define W_BEQ_FWD 0x00000463
#define W_JAL_FWD 0x0080006f
#define W_CSRR_S7_MSCRATCH 0x34002bf3
#define W_ECALL 0x00000073
#define W_FENCE 0x0ff0000f
#define W_LW_S7_S0 0x00042b83
#define W_MUL_S7 0x02c58bb3
#define W_MULQ15_S7 0x20616b8b
#define W_MAC_ACC0 0x0061602b
#define W_SNEG_RS2 0x04096b8b
#define W_ACCRDL_RS2 0x12180bab
#define W_ACCCLR_RS1 0x1a00202b
#define W_MAC_ACC4 0x0061622b
#define W_ACCRD_ACC5 0x1010abab
#define W_CUSTOM0_F0D 0x1a616b8b
#define W_CUSTOM0_F12 0x24616b8b
#define W_CUSTOM0_F7F 0xfe616b8b
#define W_CUSTOM1_F04 0x08616bab
#define W_CUSTOM1_F0B 0x16616bab
#define W_LPSETUP_LOOP2 0x2021612b
#define W_MOV_X40_A1 0x1801740b
#define W_MOV_S7_X33 0x18042b8b
#define W_SADD_S7_X63 0x01f96b8b
#define W_ZERO 0x00000000
#define W_ONES 0xffffffff
#define W_CUSTOM3 0x00000bfb
#define W_SLLI_32 0x020b9b93

  .macro prep
  bundle
  addi s7, x0, 0x77
  addi s9, x0, 0
  endb
  .endm

  /* Check the trap count, cause, slot and word, and that s7 kept its value */
  .macro after count, site, word
  chk s11, \count
  chk t3, CAUSE_ILLEGAL
  chka t4, \site
  chk gp, \word
  chk s7, 0x77
  .endm

  /* One illegal word alone in slot 0, the witness in slot 1 */
  .macro lone count, word
  prep
  bundle
illegal_lone\count:
.Llone_site\count:
  .word \word
  addi s9, x0, 5
  endb
  after \count, .Llone_site\count, \word
  chk s9, 5
  chk s10, 0
  .endm

  .text
  .globl test_main
test_main:
  trap_record_install
  la32 s0, test_main
  li32 a1, 3
  li32 a2, 4

  /* Rule 1, the reader after the writer */
  prep
  bundle
illegal_rule1_after:
  addi s5, x0, 1
.Lsite1:
  .word W_ADDI_S7_S5
  endb
  after 1, .Lsite1, W_ADDI_S7_S5
  chk s5, 1

  /* Rule 1, the reader before the writer, so nothing commits before it */
  op1 addi s5, x0, 0
  prep
  bundle
illegal_rule1_before:
.Lsite2:
  .word W_ADDI_S7_S5
  addi s5, x0, 2
  endb
  after 2, .Lsite2, W_ADDI_S7_S5
  chk s5, 2

  /* Rule 1 through an accumulator */
  prep
  bundle
illegal_rule1_acc:
  mac acc0, a1, a2
.Lsite3:
  .word W_ACCRDL_S7_ACC0
  endb
  after 3, .Lsite3, W_ACCRDL_S7_ACC0
  op1 accrdl a3, acc0
  chk a3, 12

  /* Rule 3, branch, jump, CSR access, ECALL and FENCE outside the last slot */
  lone 4, W_BEQ_FWD
  lone 5, W_JAL_FWD
  lone 6, W_CSRR_S7_MSCRATCH
  lone 7, W_ECALL
  lone 8, W_FENCE

  /* Must-be-zero fields and unlisted function codes */
  lone 9, W_SNEG_RS2
  lone 10, W_ACCRDL_RS2
  lone 11, W_ACCCLR_RS1
  lone 12, W_MAC_ACC4
  lone 13, W_ACCRD_ACC5
  lone 14, W_CUSTOM0_F0D
  lone 15, W_CUSTOM0_F12
  lone 16, W_CUSTOM0_F7F
  lone 17, W_CUSTOM1_F04
  lone 18, W_CUSTOM1_F0B

  /* Reserved words */
  lone 19, W_ZERO
  lone 20, W_ONES
  lone 21, W_CUSTOM3
  lone 22, W_SLLI_32

  /* Hardware-loop setup of a loop that does not exist */
  prep
  bundle
illegal_lpsetup:
  last
.Lsite23:
  .word W_LPSETUP_LOOP2
  endb
  after 23, .Lsite23, W_LPSETUP_LOOP2

  .set .Lcount, 23

#if NUM_SLOTS >= 4
  /* Rule 4, a load in slot 2 */
  prep
  bundle
illegal_rule4:
  addi s6, x0, 9
  slot 2
.Lsite24:
  .word W_LW_S7_S0
  addi s9, x0, 5
  endb
  after 24, .Lsite24, W_LW_S7_S0
  chk s6, 9
  chk s9, 5
  chk s10, 0

  /* Rule 5, multiplies and accumulator operations outside the multiply slots */
  prep
  bundle
illegal_rule5_mul:
  slot 2
.Lsite25:
  .word W_MUL_S7
  endb
  after 25, .Lsite25, W_MUL_S7
  prep
  bundle
illegal_rule5_mulq:
  slot 3
.Lsite26:
  .word W_MULQ15_S7
  endb
  after 26, .Lsite26, W_MULQ15_S7
  op1 accclr acc0
  prep
  bundle
illegal_rule5_mac:
  slot 2
.Lsite27:
  .word W_MAC_ACC0
  endb
  after 27, .Lsite27, W_MAC_ACC0
  op1 accrdl a3, acc0
  chk a3, 0

  /*
   * The lowest breaking slot traps first, here rule 1 in slot 1 before
   * rule 4 in slot 2. The return to slot 2 then traps on the load, so two
   * traps show that slot 1 was taken first.
   */
  prep
  bundle
illegal_lowest:
  addi s5, x0, 6
  .word W_ADDI_S7_S5
.Lsite28:
  .word W_LW_S7_S0
  endb
  chk s11, 29
  chk t3, CAUSE_ILLEGAL
  chka t4, .Lsite28
  chk gp, W_LW_S7_S0
  chk s7, 0x77
  chk s5, 6
  .set .Lcount, 29
#endif

#if NUM_SLOTS == 8
  /*
   * Trap in the second group of a split bundle. The first group and slot 4
   * commit, the slot after the trap runs on the return.
   */
  prep
  bundle
  addi s6, x0, 11
  addi s5, x0, 12
  slot 4
  addi s4, x0, 13
illegal_second_group:
  .word W_SNEG_RS2
  addi s9, x0, 5
  endb
  chk s11, 30
  chk t3, CAUSE_ILLEGAL
  chka t4, illegal_second_group
  chk gp, W_SNEG_RS2
  chk s6, 11
  chk s5, 12
  chk s4, 13
  chk s9, 5
  chk s10, 0
  .set .Lcount, 30
#endif

#if NUM_SLOTS < 8
  /* Registers beyond the 32 of this build */
#if NUM_SLOTS >= 4
  lone 30, W_MOV_X40_A1
  lone 31, W_MOV_S7_X33
  lone 32, W_SADD_S7_X63
#else
  lone 24, W_MOV_X40_A1
  lone 25, W_MOV_S7_X33
  lone 26, W_SADD_S7_X63
#endif
  .set .Lcount, .Lcount + 3
#endif

  /* A write to x0 is no write, so this bundle is legal */
  bundle
  addi x0, x0, 1
  addi s7, x0, 1
  endb
  chk s7, 1
  chk s11, .Lcount

  /* Entered past the writer, the reader breaks no rule */
  op1 addi s5, x0, 20
  opl j .Lentry
  bundle
illegal_skipped_writer:
  addi s5, x0, 30
.Lentry:
  addi s7, s5, 1
  endb
  chk s7, 21
  chk s11, .Lcount

  test_pass

  trap_record_handler
