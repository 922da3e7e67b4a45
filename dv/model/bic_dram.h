#ifndef BIC_DRAM_H
#define BIC_DRAM_H

#include <stdint.h>

void dram_get_line(uint64_t addr, uint8_t *data);
uint32_t dram_get_word(uint64_t addr);

#endif
