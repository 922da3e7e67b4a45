#include "bic_line_map.h"

#include <stdlib.h>
#include <string.h>

static size_t slot_of(uint64_t key, size_t capacity) {
  uint64_t x = key * 0x9e3779b97f4a7c15ull;
  x ^= x >> 29;
  return (size_t)(x & (capacity - 1));
}

void line_map_clear(line_map_t *map) {
  free(map->slots);
  map->slots = NULL;
  map->capacity = 0;
  map->count = 0;
}

line_entry_t *line_map_find(const line_map_t *map, uint64_t key) {
  if (map->capacity == 0) return NULL;
  size_t i = slot_of(key, map->capacity);
  while (map->slots[i].used) {
    if (map->slots[i].key == key) return &map->slots[i];
    i = (i + 1) & (map->capacity - 1);
  }
  return NULL;
}

static void grow(line_map_t *map) {
  size_t old_capacity = map->capacity;
  line_entry_t *old_slots = map->slots;
  map->capacity = old_capacity ? old_capacity * 2 : 4096;
  map->slots = calloc(map->capacity, sizeof(line_entry_t));
  map->count = 0;
  for (size_t i = 0; i < old_capacity; i++) {
    if (!old_slots[i].used) continue;
    line_entry_t *entry = line_map_insert(map, old_slots[i].key);
    *entry = old_slots[i];
  }
  free(old_slots);
}

line_entry_t *line_map_insert(line_map_t *map, uint64_t key) {
  line_entry_t *entry = line_map_find(map, key);
  if (entry) return entry;
  if ((map->count + 1) * 2 > map->capacity) grow(map);
  size_t i = slot_of(key, map->capacity);
  while (map->slots[i].used) i = (i + 1) & (map->capacity - 1);
  memset(&map->slots[i], 0, sizeof(line_entry_t));
  map->slots[i].used = 1;
  map->slots[i].key = key;
  map->count++;
  return &map->slots[i];
}

/* backward-shift delete keeps linear probing chains intact */
void line_map_remove(line_map_t *map, uint64_t key) {
  if (map->capacity == 0) return;
  size_t mask = map->capacity - 1;
  size_t i = slot_of(key, map->capacity);
  while (map->slots[i].used && map->slots[i].key != key) i = (i + 1) & mask;
  if (!map->slots[i].used) return;
  size_t hole = i;
  size_t j = i;
  for (;;) {
    j = (j + 1) & mask;
    if (!map->slots[j].used) break;
    size_t home = slot_of(map->slots[j].key, map->capacity);
    int movable = (hole <= j) ? (home <= hole || home > j) : (home <= hole && home > j);
    if (movable) {
      map->slots[hole] = map->slots[j];
      hole = j;
    }
  }
  map->slots[hole].used = 0;
  map->count--;
}
