/* Narrow DMA writes in flight at each core reset */

#include "reset_bus_dma.S"
