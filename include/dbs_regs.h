/* =============================================================================
 * dbs_regs.h
 * Duddon-BSC registers, rings and status codes
 * ============================================================================= */

#ifndef DBS_REGS_H
#define DBS_REGS_H

#include <stddef.h>
#include <stdint.h>

/* -----------------------------------------------------------------------------
 * Register offsets
 * ----------------------------------------------------------------------------- */
#define DBS_REG_ID              0x000u
#define DBS_REG_VERSION         0x004u
#define DBS_REG_CTRL            0x008u
#define DBS_REG_STATUS          0x00Cu
#define DBS_REG_IRQ_ENABLE      0x010u
#define DBS_REG_IRQ_STATUS      0x014u
#define DBS_REG_DQ_BASE_LO      0x018u
#define DBS_REG_DQ_BASE_HI      0x01Cu
#define DBS_REG_CQ_BASE_LO      0x020u
#define DBS_REG_CQ_BASE_HI      0x024u
#define DBS_REG_DQ_PROD         0x028u
#define DBS_REG_DQ_CONS         0x02Cu
#define DBS_REG_CQ_PROD         0x030u
#define DBS_REG_CQ_CONS         0x034u
#define DBS_REG_SCRATCH_BASE_LO 0x038u
#define DBS_REG_SCRATCH_BASE_HI 0x03Cu
#define DBS_REG_SCRATCH_SIZE    0x040u
#define DBS_REG_SCRATCH_BLOCK   0x044u
#define DBS_REG_ABORT           0x048u
#define DBS_REG_ERR_INDEX       0x04Cu
#define DBS_REG_ERR_ADDR_LO     0x050u
#define DBS_REG_ERR_ADDR_HI     0x054u
#define DBS_REG_ERR_INFO        0x058u
#define DBS_REG_SORT_CYCLES     0x05Cu
#define DBS_REG_CODE_CYCLES     0x060u
#define DBS_REG_LAST            DBS_REG_CODE_CYCLES

/* -----------------------------------------------------------------------------
 * Register fields
 * ----------------------------------------------------------------------------- */

/* ID and VERSION */
#define DBS_ID_VALUE            0x44425343u
#define DBS_VERSION_VALUE       0x00010000u
#define DBS_VERSION_MAJOR_SHIFT 16u
#define DBS_VERSION_MAJOR_MASK  0xFFFF0000u

/* CTRL */
#define DBS_CTRL_ENABLE         0x00000001u
#define DBS_CTRL_HALT           0x00000002u
#define DBS_CTRL_HALT_ABORT     0x00000004u

/* STATUS */
#define DBS_STATUS_IDLE         0x00000001u
#define DBS_STATUS_HALTED       0x00000002u
#define DBS_STATUS_FATAL        0x00000004u
#define DBS_STATUS_BUSY         0x00000008u

/* IRQ_ENABLE and IRQ_STATUS */
#define DBS_IRQ_DONE            0x00000001u
#define DBS_IRQ_ERROR           0x00000002u
#define DBS_IRQ_FATAL           0x00000004u
#define DBS_IRQ_INDEX_ERR       0x00000008u
#define DBS_IRQ_IDLE            0x00000010u
#define DBS_IRQ_ALL             0x0000001Fu

/* Base and size registers */
#define DBS_DQ_BASE_LO_MASK      0xFFFFF800u
#define DBS_CQ_BASE_LO_MASK      0xFFFFFC00u
#define DBS_SCRATCH_BASE_LO_MASK 0xFFFFF000u
#define DBS_BASE_HI_MASK         0x0000FFFFu
#define DBS_SCRATCH_SIZE_MASK    0xFFFFF000u
#define DBS_SCRATCH_BLOCK_MASK   0x0000000Fu
#define DBS_DQ_ALIGN             2048u
#define DBS_CQ_ALIGN             1024u
#define DBS_SCRATCH_ALIGN        4096u
#define DBS_ADDR_MASK            0x0000FFFFFFFFFFFFull

/* Ring index registers and ABORT */
#define DBS_INDEX_MASK          0x0000FFFFu

/* ERR_INFO */
#define DBS_ERR_INFO_RESP_MASK  0x00000003u
#define DBS_ERR_INFO_RESP_SHIFT 0u
#define DBS_ERR_INFO_WRITE      0x00000004u
#define DBS_ERR_INFO_RING       0x00000008u
#define DBS_ERR_INFO_VALID      0x80000000u

/* AXI responses */
#define DBS_RESP_OKAY           0u
#define DBS_RESP_EXOKAY         1u
#define DBS_RESP_SLVERR         2u
#define DBS_RESP_DECERR         3u

/* -----------------------------------------------------------------------------
 * Completion status codes
 * ----------------------------------------------------------------------------- */
#define DBS_CMPL_OK             0u
#define DBS_CMPL_INVALID        1u
#define DBS_CMPL_MEM_ERROR      2u
#define DBS_CMPL_OVERFLOW       3u
#define DBS_CMPL_ABORTED        4u

/* -----------------------------------------------------------------------------
 * Rings
 * ----------------------------------------------------------------------------- */
#define DBS_RING_ENTRIES        64u
#define DBS_DESC_BYTES          32u
#define DBS_CMPL_BYTES          16u

#define DBS_ORDER_MIN           1u
#define DBS_ORDER_MAX           8u
#define DBS_BLOCK_CODE_MAX      14u
#define DBS_BLOCK_SHIFT_MIN     10u

#define DBS_DESC_FLAG_MTF_SC    0x01u
#define DBS_DESC_FLAG_IRQ       0x02u

/* Fields are little-endian as they lie in memory, so a big-endian host must
 * swap them. Every field is naturally aligned and the structs have no padding. */
struct dbs_desc {
    uint64_t src;
    uint64_t dst;
    uint32_t length;
    uint32_t capacity;
    uint8_t  order;
    uint8_t  block_code;
    uint8_t  flags;
    uint8_t  zero;
    uint32_t tag;
};

struct dbs_cmpl {
    uint32_t tag;
    uint8_t  status;
    uint8_t  zero0[3];
    uint32_t out_len;
    uint32_t zero1;
};

/* Layout checks */
typedef char dbs_desc_size_check[(sizeof(struct dbs_desc) == DBS_DESC_BYTES) ? 1 : -1];
typedef char dbs_desc_order_check[(offsetof(struct dbs_desc, order) == 24u) ? 1 : -1];
typedef char dbs_desc_tag_check[(offsetof(struct dbs_desc, tag) == 28u) ? 1 : -1];
typedef char dbs_cmpl_size_check[(sizeof(struct dbs_cmpl) == DBS_CMPL_BYTES) ? 1 : -1];
typedef char dbs_cmpl_len_check[(offsetof(struct dbs_cmpl, out_len) == 8u) ? 1 : -1];

/* -----------------------------------------------------------------------------
 * Ring index arithmetic
 * ----------------------------------------------------------------------------- */
static inline uint16_t dbs_ring_next(uint16_t index)
{
    return (uint16_t)(index + 1u);
}

static inline unsigned dbs_ring_slot(uint16_t index)
{
    return (unsigned)index % DBS_RING_ENTRIES;
}

static inline uint16_t dbs_ring_used(uint16_t prod, uint16_t cons)
{
    return (uint16_t)(prod - cons);
}

static inline uint16_t dbs_ring_free(uint16_t prod, uint16_t cons)
{
    return (uint16_t)(DBS_RING_ENTRIES - dbs_ring_used(prod, cons));
}

/* A DQ_PROD write of value is accepted by the same rule */
static inline int dbs_dq_prod_ok(uint16_t value, uint16_t prod, uint16_t cons)
{
    uint16_t ahead = dbs_ring_used(value, cons);
    return ahead <= DBS_RING_ENTRIES && ahead >= dbs_ring_used(prod, cons);
}

/* A CQ_CONS write of value is accepted by the same rule */
static inline int dbs_cq_cons_ok(uint16_t value, uint16_t prod, uint16_t cons)
{
    return dbs_ring_used(prod, value) <= dbs_ring_used(prod, cons);
}

static inline uint64_t dbs_ring_addr(uint64_t base, uint16_t index, unsigned entry_bytes)
{
    return base + (uint64_t)dbs_ring_slot(index) * entry_bytes;
}

/* -----------------------------------------------------------------------------
 * Scratch size
 * ----------------------------------------------------------------------------- */
static inline uint64_t dbs_block_bytes(unsigned code)
{
    return (uint64_t)1u << (DBS_BLOCK_SHIFT_MIN + code);
}

static inline uint64_t dbs_page_round(uint64_t bytes)
{
    return (bytes + DBS_SCRATCH_ALIGN - 1u) & ~(uint64_t)(DBS_SCRATCH_ALIGN - 1u);
}

/* S(Bmax) for the SCRATCH_BLOCK code */
static inline uint64_t dbs_scratch_bytes(unsigned code)
{
    uint64_t block = dbs_block_bytes(code);
    uint64_t slot  = dbs_page_round(block) + 3u * dbs_page_round(block / 2u);
    return 2u * dbs_page_round(8u * block) + 2u * slot;
}

#endif /* DBS_REGS_H */
