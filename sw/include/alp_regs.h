/* Alappuzha-TLB control registers */
#ifndef ALP_REGS_H
#define ALP_REGS_H

#include <stdint.h>

/* APB window and block identification */
#define ALP_REG_WINDOW_BYTES 0x1000u
#define ALP_ID_VALUE 0x414C0100u
#define ALP_CMD_QUEUE_DEPTH 4u

/* Register offsets */
#define ALP_REG_ID 0x000u
#define ALP_REG_CONFIG 0x004u
#define ALP_REG_CTRL 0x008u
#define ALP_REG_TAG_BASE_LO 0x010u
#define ALP_REG_TAG_BASE_HI 0x014u
#define ALP_REG_TAG_REGIONS_LO 0x018u
#define ALP_REG_TAG_REGIONS_HI 0x01Cu
#define ALP_REG_CMD_BASE_LO 0x020u
#define ALP_REG_CMD_BASE_HI 0x024u
#define ALP_REG_CMD_PAGES_LO 0x028u
#define ALP_REG_CMD_PAGES_HI 0x02Cu
#define ALP_REG_CMD_PUSH 0x030u
#define ALP_REG_CMD_STATUS 0x034u

/* Field positions: the field is (value >> SHIFT) & ((1 << WIDTH) - 1) */
#define ALP_FIELD_MASK(name) ((uint32_t)((1ull << name##_WIDTH) - 1u) << name##_SHIFT)
#define ALP_FIELD_GET(name, value) (((uint32_t)(value) & ALP_FIELD_MASK(name)) >> name##_SHIFT)
#define ALP_FIELD_SET(name, value) (((uint32_t)(value) << name##_SHIFT) & ALP_FIELD_MASK(name))

#define ALP_CONFIG_CORES_SHIFT 0u
#define ALP_CONFIG_CORES_WIDTH 4u
#define ALP_CONFIG_SLICES_SHIFT 4u
#define ALP_CONFIG_SLICES_WIDTH 4u
#define ALP_CONFIG_WALKERS_SHIFT 8u
#define ALP_CONFIG_WALKERS_WIDTH 5u
#define ALP_CONFIG_DTLB_SHIFT 16u
#define ALP_CONFIG_DTLB_WIDTH 7u

#define ALP_CTRL_TAG_ENABLE_SHIFT 0u
#define ALP_CTRL_TAG_ENABLE_WIDTH 1u
#define ALP_CTRL_SHARED_IDS_SHIFT 1u
#define ALP_CTRL_SHARED_IDS_WIDTH 1u

/* Summary table address bits 31:3 and 55:32 */
#define ALP_TAG_BASE_LO_ADDR_SHIFT 3u
#define ALP_TAG_BASE_LO_ADDR_WIDTH 29u
#define ALP_TAG_BASE_HI_ADDR_SHIFT 0u
#define ALP_TAG_BASE_HI_ADDR_WIDTH 24u

/* Regions covered, bits 31:0 and 34:32 */
#define ALP_TAG_REGIONS_LO_COUNT_SHIFT 0u
#define ALP_TAG_REGIONS_LO_COUNT_WIDTH 32u
#define ALP_TAG_REGIONS_HI_COUNT_SHIFT 0u
#define ALP_TAG_REGIONS_HI_COUNT_WIDTH 3u

/* Range base address bits 31:12 and 55:32 */
#define ALP_CMD_BASE_LO_ADDR_SHIFT 12u
#define ALP_CMD_BASE_LO_ADDR_WIDTH 20u
#define ALP_CMD_BASE_HI_ADDR_SHIFT 0u
#define ALP_CMD_BASE_HI_ADDR_WIDTH 24u

/* Range size in 4 KiB pages, bits 31:0 and 43:32 */
#define ALP_CMD_PAGES_LO_COUNT_SHIFT 0u
#define ALP_CMD_PAGES_LO_COUNT_WIDTH 32u
#define ALP_CMD_PAGES_HI_COUNT_SHIFT 0u
#define ALP_CMD_PAGES_HI_COUNT_WIDTH 12u

#define ALP_CMD_PUSH_GO_SHIFT 0u
#define ALP_CMD_PUSH_GO_WIDTH 1u

#define ALP_CMD_STATUS_LEVEL_SHIFT 0u
#define ALP_CMD_STATUS_LEVEL_WIDTH 3u
#define ALP_CMD_STATUS_BUSY_SHIFT 8u
#define ALP_CMD_STATUS_BUSY_WIDTH 1u
#define ALP_CMD_STATUS_COMPLETED_SHIFT 16u
#define ALP_CMD_STATUS_COMPLETED_WIDTH 16u

/* Register access through the block's base address */
static inline uint32_t alp_read(uintptr_t base, uint32_t offset) {
  return *(volatile const uint32_t *)(base + offset);
}

static inline void alp_write(uintptr_t base, uint32_t offset, uint32_t value) {
  *(volatile uint32_t *)(base + offset) = value;
}

#endif
