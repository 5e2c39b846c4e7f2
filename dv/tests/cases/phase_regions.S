/* Code regions in every checking mode, from the phase table of phase_regions.cfg */

#include "bundle.h"

  /* Every slot busy, so the bundle splits wherever it runs in mandatory mode */
  .macro busy_bundle
  bundle
  .irp reg, s2, s3, s4, s5, s6, s7, s8, s9
  .if (. - .Lbundle_start) < BUNDLE_BYTES
  addi \reg, \reg, 1
  .endif
  .endr
  endb
  .endm

  /* Next region at the 2 KiB boundary that the table names. The alignment also places
     test_main at 0x0800, so the first region starts at 0x1000. */
  .macro region
  .balignl 2048, NOP_WORD
  .endm

  .text
  .globl test_main
test_main:
  busy_bundle
  opl j .Lregion_off

  /* 0x1000: off, from entry 1 */
  region
.Lregion_off:
  busy_bundle
  busy_bundle
  opl j .Lregion_opp

  /* 0x1800: opportunistic, entry 0 over entry 1 */
  region
.Lregion_opp:
  busy_bundle
  busy_bundle
  opl j .Lregion_shadowed

  /* 0x2000: off, entry 1 over the mandatory entry 2 */
  region
.Lregion_shadowed:
  busy_bundle
  busy_bundle
  opl j .Lregion_mand

  /* 0x2800: mode 3, which acts as mandatory, entered at slot 1 */
  region
  bundle
  addi s2, s2, 1
  slot 1
.Lregion_mand:
  addi s3, s3, 1
  endb
  busy_bundle
  busy_bundle
  opl j .Lregion_default

  /* 0x3000: CFG_MODE, the entry here is not valid and the next one is empty */
  region
.Lregion_default:
  busy_bundle
  chk s2, 10
  chk s3, 11
  test_pass
