/* Interrupt entries in place of a device load that gives way, with slow device reads */

/*
 * The program checks the entries and the results and leaves their timing to the cycle rule,
 * which compares mandatory mode, where the later divide sits in the second group, with off mode.
 */
#define YIELD_TIMING_BY_MODES
#include "irq_divide_yield.inc"
