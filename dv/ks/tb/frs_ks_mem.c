#include <stdint.h>

#include "../model/frs_ks_model.h"

/* the simulator may build this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

uint64_t frs_mem_rd64(uint64_t addr);
void frs_mem_wr64(uint64_t addr, uint64_t value);

/* the job model sees the memory model's backing store */
uint64_t frs_ks_mem_rd64(uint64_t addr)
{
  return frs_mem_rd64(addr);
}

void frs_ks_mem_wr64(uint64_t addr, uint64_t value)
{
  frs_mem_wr64(addr, value);
}

#ifdef __cplusplus
}
#endif
