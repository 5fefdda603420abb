#ifndef CHR_REGS_H
#define CHR_REGS_H

#include <stdint.h>

/* PAGES */
#define CHR_REG_SPACE_BYTES 0x1000u
#define CHR_CTX_PAGE_BYTES 0x100u
#define CHR_CTX_PAGE(ctx) (CHR_CTX_PAGE_BYTES * (uint32_t)(ctx))
#define CHR_GLOBAL_PAGE 0xF00u

/* CONTEXT REGISTERS, offsets inside a context page */
#define CHR_REG_RING_BASE 0x00u
#define CHR_REG_RING_SIZE 0x04u
#define CHR_REG_RING_HEAD 0x08u
#define CHR_REG_RING_TAIL 0x0Cu
#define CHR_REG_CTRL 0x10u
#define CHR_REG_WEIGHT 0x14u
#define CHR_REG_PRIO_BURST 0x18u
#define CHR_NUM_WINDOWS 4u
#define CHR_REG_WIN_BASE(w) (0x20u + 0x10u * (uint32_t)(w))
#define CHR_REG_WIN_LIMIT(w) (0x24u + 0x10u * (uint32_t)(w))
#define CHR_REG_WIN_PERM(w) (0x28u + 0x10u * (uint32_t)(w))
#define CHR_REG_REG_RATE 0x60u
#define CHR_REG_REG_BURST 0x64u
#define CHR_REG_TEX_WAYS 0x68u
#define CHR_REG_MISS_SHARE 0x6Cu
#define CHR_REG_QUAD_QUOTA 0x70u
#define CHR_REG_SAVE_BASE 0x74u
#define CHR_REG_SAVE_SIZE 0x78u
#define CHR_REG_IRQ_STATUS 0x80u
#define CHR_REG_IRQ_ENABLE 0x84u
#define CHR_REG_FAULT_CAUSE 0x88u
#define CHR_REG_FAULT_ADDR 0x8Cu
#define CHR_REG_TILE_COUNT 0x90u
#define CHR_REG_QUAD_COUNT 0x94u
#define CHR_REG_TEXEL_COUNT 0x98u

/* GLOBAL REGISTERS, offsets from the start of the register space */
#define CHR_REG_ID 0xF00u
#define CHR_REG_BUILD 0xF04u
#define CHR_REG_GCTRL 0xF08u
#define CHR_REG_IRQ_SUMMARY 0xF0Cu

/* RESET VALUES */
#define CHR_REG_RING_BASE_RESET 0x0u
#define CHR_REG_RING_SIZE_RESET 0x0u
#define CHR_REG_RING_HEAD_RESET 0x0u
#define CHR_REG_RING_TAIL_RESET 0x0u
#define CHR_REG_CTRL_RESET 0x0u
#define CHR_REG_WEIGHT_RESET 0x1u
#define CHR_REG_PRIO_BURST_RESET 0x0u
#define CHR_REG_WIN_BASE_RESET 0x0u
#define CHR_REG_WIN_LIMIT_RESET 0x0u
#define CHR_REG_WIN_PERM_RESET 0x0u
#define CHR_REG_REG_RATE_RESET 0x0u
#define CHR_REG_REG_BURST_RESET 0x0u
#define CHR_REG_TEX_WAYS_RESET 0xFFu
#define CHR_REG_MISS_SHARE_RESET 64u
#define CHR_REG_QUAD_QUOTA_RESET 256u
#define CHR_REG_SAVE_BASE_RESET 0x0u
#define CHR_REG_SAVE_SIZE_RESET 0x0u
#define CHR_REG_IRQ_STATUS_RESET 0x0u
#define CHR_REG_IRQ_ENABLE_RESET 0x0u
#define CHR_REG_FAULT_CAUSE_RESET 0x0u
#define CHR_REG_FAULT_ADDR_RESET 0x0u
#define CHR_REG_TILE_COUNT_RESET 0x0u
#define CHR_REG_QUAD_COUNT_RESET 0x0u
#define CHR_REG_TEXEL_COUNT_RESET 0x0u
#define CHR_REG_ID_RESET 0x43485242u
#define CHR_REG_GCTRL_RESET 0x0u
#define CHR_REG_IRQ_SUMMARY_RESET 0x0u

/* FIELDS, each mask in place */
#define CHR_RING_BASE_ADDR_SHIFT 6u
#define CHR_RING_BASE_ADDR_MASK 0xFFFFFFC0u

#define CHR_RING_SIZE_LOG2_ENTRIES_SHIFT 0u
#define CHR_RING_SIZE_LOG2_ENTRIES_MASK 0x0000001Fu
#define CHR_RING_SIZE_LOG2_ENTRIES_MAX 16u

#define CHR_RING_HEAD_INDEX_SHIFT 0u
#define CHR_RING_HEAD_INDEX_MASK 0x0000FFFFu

#define CHR_RING_TAIL_INDEX_SHIFT 0u
#define CHR_RING_TAIL_INDEX_MASK 0x0000FFFFu

#define CHR_CTRL_ENABLE_SHIFT 0u
#define CHR_CTRL_ENABLE_MASK 0x00000001u
#define CHR_CTRL_PRIORITY_SHIFT 1u
#define CHR_CTRL_PRIORITY_MASK 0x00000002u
#define CHR_CTRL_RESET_SHIFT 2u
#define CHR_CTRL_RESET_MASK 0x00000004u

#define CHR_WEIGHT_VALUE_SHIFT 0u
#define CHR_WEIGHT_VALUE_MASK 0x0000000Fu
#define CHR_WEIGHT_MIN 1u
#define CHR_WEIGHT_MAX 15u

#define CHR_PRIO_BURST_CLOCKS_SHIFT 0u
#define CHR_PRIO_BURST_CLOCKS_MASK 0x0000FFFFu

#define CHR_WIN_BASE_ADDR_SHIFT 0u
#define CHR_WIN_BASE_ADDR_MASK 0xFFFFFFFFu
#define CHR_WIN_LIMIT_ADDR_SHIFT 0u
#define CHR_WIN_LIMIT_ADDR_MASK 0xFFFFFFFFu
#define CHR_WIN_PERM_READ_SHIFT 0u
#define CHR_WIN_PERM_READ_MASK 0x00000001u
#define CHR_WIN_PERM_WRITE_SHIFT 1u
#define CHR_WIN_PERM_WRITE_MASK 0x00000002u

#define CHR_REG_RATE_RATE_SHIFT 0u
#define CHR_REG_RATE_RATE_MASK 0x0000FFFFu
#define CHR_REG_RATE_FRAC_BITS 8u

#define CHR_REG_BURST_BYTES_SHIFT 0u
#define CHR_REG_BURST_BYTES_MASK 0x0000FFFFu

#define CHR_TEX_WAYS_MASK_SHIFT 0u
#define CHR_TEX_WAYS_MASK_MASK 0x000000FFu
#define CHR_TEX_WAYS_MIN 1u

#define CHR_MISS_SHARE_ENTRIES_SHIFT 0u
#define CHR_MISS_SHARE_ENTRIES_MASK 0x0000007Fu
#define CHR_MISS_SHARE_MIN 1u
#define CHR_MISS_SHARE_MAX 64u

#define CHR_QUAD_QUOTA_QUADS_SHIFT 0u
#define CHR_QUAD_QUOTA_QUADS_MASK 0x000001FFu
#define CHR_QUAD_QUOTA_MIN 1u
#define CHR_QUAD_QUOTA_MAX 256u

#define CHR_SAVE_BASE_ADDR_SHIFT 6u
#define CHR_SAVE_BASE_ADDR_MASK 0xFFFFFFC0u
#define CHR_SAVE_SIZE_BYTES_SHIFT 6u
#define CHR_SAVE_SIZE_BYTES_MASK 0xFFFFFFC0u

#define CHR_IRQ_DONE_SHIFT 0u
#define CHR_IRQ_DONE_MASK 0x00000001u
#define CHR_IRQ_FAULT_SHIFT 1u
#define CHR_IRQ_FAULT_MASK 0x00000002u

#define CHR_FAULT_CAUSE_CAUSE_SHIFT 0u
#define CHR_FAULT_CAUSE_CAUSE_MASK 0x0000000Fu

#define CHR_FAULT_ADDR_ADDR_SHIFT 0u
#define CHR_FAULT_ADDR_ADDR_MASK 0xFFFFFFFFu

#define CHR_COUNT_SHIFT 0u
#define CHR_COUNT_MASK 0xFFFFFFFFu

#define CHR_BUILD_LANES_SHIFT 0u
#define CHR_BUILD_LANES_MASK 0x0000000Fu
#define CHR_BUILD_TEX_UNITS_SHIFT 4u
#define CHR_BUILD_TEX_UNITS_MASK 0x000000F0u
#define CHR_BUILD_CONTEXTS_SHIFT 8u
#define CHR_BUILD_CONTEXTS_MASK 0x00000F00u
#define CHR_BUILD_MAX_ANISO_SHIFT 12u
#define CHR_BUILD_MAX_ANISO_MASK 0x0001F000u
#define CHR_BUILD_BEAT_BYTES_SHIFT 20u
#define CHR_BUILD_BEAT_BYTES_MASK 0x0FF00000u

#define CHR_GCTRL_HIZ_DISABLE_SHIFT 0u
#define CHR_GCTRL_HIZ_DISABLE_MASK 0x00000001u

/* Bit c of IRQ_SUMMARY is the interrupt of context c */
#define CHR_IRQ_SUMMARY_CTX_MASK(ctx) (1u << (uint32_t)(ctx))

/* FAULT CAUSES */
#define CHR_FAULT_NONE 0u
#define CHR_FAULT_WIN_READ 1u
#define CHR_FAULT_WIN_WRITE 2u
#define CHR_FAULT_AXI_READ 3u
#define CHR_FAULT_AXI_WRITE 4u
#define CHR_FAULT_BAD_COMMAND 5u
#define CHR_FAULT_BAD_RECORD 6u
#define CHR_FAULT_BAD_DESC 7u

/* AXI4-LITE RESPONSES */
#define CHR_RESP_OKAY 0u
#define CHR_RESP_SLVERR 2u

/* ACCESSORS */
static inline uint32_t chr_ctx_reg(uint32_t ctx, uint32_t offset)
{
    return CHR_CTX_PAGE(ctx) + offset;
}

static inline uint32_t chr_field_get(uint32_t value, uint32_t mask, uint32_t shift)
{
    return (value & mask) >> shift;
}

static inline uint32_t chr_field_set(uint32_t value, uint32_t mask, uint32_t shift,
                                     uint32_t field)
{
    return (value & ~mask) | ((field << shift) & mask);
}

static inline uint32_t chr_build_value(uint32_t lanes, uint32_t tex_units, uint32_t contexts,
                                       uint32_t max_aniso, uint32_t beat_bytes)
{
    uint32_t value = 0u;
    value = chr_field_set(value, CHR_BUILD_LANES_MASK, CHR_BUILD_LANES_SHIFT, lanes);
    value = chr_field_set(value, CHR_BUILD_TEX_UNITS_MASK, CHR_BUILD_TEX_UNITS_SHIFT, tex_units);
    value = chr_field_set(value, CHR_BUILD_CONTEXTS_MASK, CHR_BUILD_CONTEXTS_SHIFT, contexts);
    value = chr_field_set(value, CHR_BUILD_MAX_ANISO_MASK, CHR_BUILD_MAX_ANISO_SHIFT, max_aniso);
    value = chr_field_set(value, CHR_BUILD_BEAT_BYTES_MASK, CHR_BUILD_BEAT_BYTES_SHIFT,
                          beat_bytes);
    return value;
}

static inline uint32_t chr_ring_entries(uint32_t ring_size)
{
    return 1u << chr_field_get(ring_size, CHR_RING_SIZE_LOG2_ENTRIES_MASK,
                               CHR_RING_SIZE_LOG2_ENTRIES_SHIFT);
}

static inline uint32_t chr_read32(const volatile uint32_t *base, uint32_t offset)
{
    return base[offset / 4u];
}

static inline void chr_write32(volatile uint32_t *base, uint32_t offset, uint32_t value)
{
    base[offset / 4u] = value;
}

#endif
