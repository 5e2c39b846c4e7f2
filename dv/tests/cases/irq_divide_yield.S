/* Interrupt entries in place of a device load that gives way, timed in the program */

#include "irq_divide_yield.inc"
