/* Memory store access for the model */
#ifndef SMO_MEM_H
#define SMO_MEM_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

void smo_mem_read(uint64_t addr, void *buffer, size_t length);
void smo_mem_write(uint64_t addr, const void *buffer, size_t length);
uint64_t smo_mem_rd64(uint64_t addr);
uint32_t smo_mem_rd32(uint64_t addr);

#ifdef __cplusplus
}
#endif

#endif
