#include "bic_dram.h"

#include <string.h>

#include "bic_line_map.h"
#include "svdpi.h"

static line_map_t dram_lines;
static uint64_t dram_seed;

static uint64_t mix(uint64_t x) {
  x += 0x9e3779b97f4a7c15ull;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
  return x ^ (x >> 31);
}

/* never-written DRAM holds a seeded pattern, so nothing can rely on zeros */
static void background(uint64_t line, uint8_t *data) {
  for (int i = 0; i < LINE_BYTES; i += 8) {
    uint64_t value = mix(dram_seed ^ (line * 8 + (uint64_t)i / 8));
    memcpy(&data[i], &value, 8);
  }
}

void dram_get_line(uint64_t addr, uint8_t *data) {
  uint64_t line = addr >> 6;
  line_entry_t *entry = line_map_find(&dram_lines, line);
  if (entry)
    memcpy(data, entry->data, LINE_BYTES);
  else
    background(line, data);
}

uint32_t dram_get_word(uint64_t addr) {
  uint8_t data[LINE_BYTES];
  dram_get_line(addr, data);
  unsigned offset = (unsigned)(addr & 0x3c);
  return (uint32_t)data[offset] | (uint32_t)data[offset + 1] << 8 |
         (uint32_t)data[offset + 2] << 16 | (uint32_t)data[offset + 3] << 24;
}

void dram_reset(uint64_t seed) {
  line_map_clear(&dram_lines);
  dram_seed = mix(seed);
}

void dram_read_line(uint64_t addr, svBitVecVal *data) {
  uint8_t bytes[LINE_BYTES];
  dram_get_line(addr, bytes);
  for (int i = 0; i < LINE_BYTES / 4; i++)
    data[i] = (uint32_t)bytes[4 * i] | (uint32_t)bytes[4 * i + 1] << 8 |
              (uint32_t)bytes[4 * i + 2] << 16 | (uint32_t)bytes[4 * i + 3] << 24;
}

void dram_write_line(uint64_t addr, const svBitVecVal *data, uint64_t strobe) {
  uint64_t line = addr >> 6;
  line_entry_t *entry = line_map_find(&dram_lines, line);
  if (!entry) {
    entry = line_map_insert(&dram_lines, line);
    background(line, entry->data);
  }
  for (int i = 0; i < LINE_BYTES; i++)
    if ((strobe >> i) & 1) entry->data[i] = (uint8_t)(data[i / 4] >> (8 * (i % 4)));
}
