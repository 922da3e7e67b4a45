#ifndef BIC_LINE_MAP_H
#define BIC_LINE_MAP_H

#include <stddef.h>
#include <stdint.h>

#define LINE_BYTES 64

typedef struct {
  uint64_t key;
  uint8_t used;
  uint8_t known;
  uint8_t data[LINE_BYTES];
} line_entry_t;

typedef struct {
  line_entry_t *slots;
  size_t capacity;
  size_t count;
} line_map_t;

void line_map_clear(line_map_t *map);
line_entry_t *line_map_find(const line_map_t *map, uint64_t key);
line_entry_t *line_map_insert(line_map_t *map, uint64_t key);
void line_map_remove(line_map_t *map, uint64_t key);

#endif
