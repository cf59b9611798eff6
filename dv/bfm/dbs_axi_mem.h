// =============================================================================
// dbs_axi_mem.h
// Sparse byte store behind the AXI memory model
// =============================================================================

#ifndef DBS_AXI_MEM_H
#define DBS_AXI_MEM_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// -----------------------------------------------------------------------------
// C-side access for testbench glue
// -----------------------------------------------------------------------------
void    dbs_axi_mem_get(void *handle, uint64_t addr, uint8_t *buf, size_t len);
void    dbs_axi_mem_put(void *handle, uint64_t addr, const uint8_t *buf, size_t len);
uint8_t dbs_axi_mem_get_count(void *handle, uint64_t addr);

#ifdef __cplusplus
}
#endif

#endif
