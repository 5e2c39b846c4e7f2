/* Memory exceptions in slot 0 */

#define MEM_SLOT 0
#include "exc_mem.inc"
