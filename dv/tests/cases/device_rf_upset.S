/* A device load whose base register holds a correctable upset */

#include "bundle.h"

#define DEV_FIFO 0x80010000

  .text
  .globl test_main
test_main:
  li32 s2, DEV_FIFO

  /* Writing the FIFO address to x7 arms the testbench, which flips bit 9 of the stored word */
  op1 lui t2, %hi(DEV_FIFO)
  .rept 3
  op1 addi x0, x0, 0
  .endr

  /* The flagged base keeps the load off the bus until its replay reads the corrected x7 */
  op1 lw a3, 0(t2)
  chk a3, 0x12345678
  op1 lw a3, 4(s2)
  chk a3, 1

  /* The next pop comes from the corrected address too */
  op1 lw a3, 0(t2)
  chk a3, 0xb06bd031
  op1 lw a3, 4(s2)
  chk a3, 2
  test_pass
