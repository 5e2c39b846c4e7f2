/* minstret after re-pairing, with a main lane stuck */

#include "repair_minstret.inc"
