/* Register header compile check */
#include "../../../sw/include/alp_regs.h"

uint32_t alp_cores(uintptr_t base);
void alp_queue_range(uintptr_t base, uint64_t address, uint64_t pages);
int alp_queue_full(uintptr_t base);

uint32_t alp_cores(uintptr_t base) {
  return ALP_FIELD_GET(ALP_CONFIG_CORES, alp_read(base, ALP_REG_CONFIG));
}

void alp_queue_range(uintptr_t base, uint64_t address, uint64_t pages) {
  alp_write(base, ALP_REG_CMD_BASE_LO, ALP_FIELD_SET(ALP_CMD_BASE_LO_ADDR, address >> 12));
  alp_write(base, ALP_REG_CMD_BASE_HI, ALP_FIELD_SET(ALP_CMD_BASE_HI_ADDR, address >> 32));
  alp_write(base, ALP_REG_CMD_PAGES_LO, ALP_FIELD_SET(ALP_CMD_PAGES_LO_COUNT, pages));
  alp_write(base, ALP_REG_CMD_PAGES_HI, ALP_FIELD_SET(ALP_CMD_PAGES_HI_COUNT, pages >> 32));
  alp_write(base, ALP_REG_CMD_PUSH, ALP_FIELD_SET(ALP_CMD_PUSH_GO, 1u));
}

int alp_queue_full(uintptr_t base) {
  uint32_t status = alp_read(base, ALP_REG_CMD_STATUS);
  return ALP_FIELD_GET(ALP_CMD_STATUS_LEVEL, status) == ALP_CMD_QUEUE_DEPTH;
}
