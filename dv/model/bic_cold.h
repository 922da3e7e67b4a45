#ifndef BIC_COLD_H
#define BIC_COLD_H

#include <stdint.h>

const uint8_t *cold_image(void);
int cold_corrupt_mask(void);
int cold_decode_extent(uint64_t addr, const unsigned *length, uint8_t *page);

#endif
