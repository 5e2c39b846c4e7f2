/* Narrow DMA writes in flight at each bus reset */

#include "reset_bus_dma.S"
