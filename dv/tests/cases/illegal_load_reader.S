/* A rule-1 reader ahead of a load outside the memory slots, in one bundle */

#include "bundle.h"

#define DTCM_WORDS (DTCM_BASE + 0x100)

/* Words of the two illegal operations */
#define W_ADD_X6 0x00850333
#define W_LW_X10 0x0000a503

/* Slots of the 8-slot bundle, moved into range on the narrower builds */
#if NUM_SLOTS >= 8
#define READER_SLOT 2
#define LOAD_SLOT 5
#elif NUM_SLOTS >= 4
#define READER_SLOT 1
#define LOAD_SLOT 3
#else
#define READER_SLOT 0
#define LOAD_SLOT 1
#endif

  .text
  .globl test_main
test_main:
  trap_record_install
  li32 x1, DTCM_WORDS
  li32 x8, 0x30
  li32 x10, 0x11
  li32 x6, 0x66
  op1 sw x8, 0(x1)

  /* The reader traps first, and the load traps after the return past it */
  bundle
#if READER_SLOT > 0
  addi x20, x20, 1
#endif
  slot READER_SLOT
illegal_reader:
.Lreader_site:
  add x6, x10, x8
  slot LOAD_SLOT
.Lload_site:
  lw x10, 0(x1)
#if LOAD_SLOT < LAST_SLOT
  slot LAST_SLOT
  addi x21, x21, 1
#endif
  endb

  chk_trap 2, CAUSE_ILLEGAL, .Lload_site, W_LW_X10
  chk s10, 0
  chk x6, 0x66
  chk x10, 0x11
#if READER_SLOT > 0
  chk x20, 1
#endif
#if LOAD_SLOT < LAST_SLOT
  chk x21, 1
#endif
  test_pass

  trap_record_handler
