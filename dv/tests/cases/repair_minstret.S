/* minstret after re-pairing, with a shadow lane stuck */

#include "repair_minstret.inc"
