/* Device traffic in flight at each bus reset */

#include "reset_device.inc"
