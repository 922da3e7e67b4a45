#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "bic_cold.h"
#include "bic_dram.h"
#include "bic_line_map.h"
#include "svdpi.h"

enum { RESP_OKAY = 0, RESP_SLVERR = 2, RESP_DECERR = 3 };

/* flags returned beside the response at acceptance */
enum { ACCEPT_REJECTED = 0x10, ACCEPT_ALLOC_FAIL = 0x20, ACCEPT_STREAM = 0x40 };
enum { TIER_ZERO = 0, TIER_HOT = 1, TIER_COLD = 2, TIER_INVALID = 3 };
enum { POOLS = 6 };

static const uint32_t pool_units[POOLS] = {8, 1, 2, 3, 4, 6};

typedef struct {
  uint32_t base;
  uint32_t count;
  uint32_t stack_base;
  uint32_t stack_depth;
  uint32_t bump;
  uint32_t cached;
  uint32_t free_count;
} pool_t;

static struct {
  uint64_t host_pages;
  uint32_t meta_base;
  uint32_t frame_reserve;
  uint64_t hot_pages;
  uint64_t cold_pages;
  uint64_t alloc_refused;
  int enable;
  int fatal;
  uint8_t *tier;
  uint8_t *corrupt;
  uint8_t *preloaded[POOLS];
  line_map_t lines;
  pool_t pool[POOLS];
} model;

/* configuration and commands */

void bm_set_layout(uint64_t host_pages, uint32_t meta_base, uint32_t frame_reserve) {
  model.host_pages = host_pages;
  model.meta_base = meta_base;
  model.frame_reserve = frame_reserve;
}

void bm_set_pool(int c, uint32_t base, uint32_t count, uint32_t stack_base) {
  model.pool[c].base = base;
  model.pool[c].count = count;
  model.pool[c].stack_base = stack_base;
}

void bm_set_pool_status(int c, uint32_t depth, uint32_t bump, uint32_t cached, uint32_t free_count) {
  model.pool[c].stack_depth = depth;
  model.pool[c].bump = bump;
  model.pool[c].cached = cached;
  model.pool[c].free_count = free_count;
}

void bm_init(void) {
  line_map_clear(&model.lines);
  free(model.tier);
  model.tier = calloc(model.host_pages ? model.host_pages : 1, 1);
  free(model.corrupt);
  model.corrupt = calloc(model.host_pages ? model.host_pages : 1, 1);
  for (int c = 0; c < POOLS; c++) {
    free(model.preloaded[c]);
    model.preloaded[c] = calloc(model.pool[c].count ? model.pool[c].count : 1, 1);
  }
  model.hot_pages = 0;
  model.cold_pages = 0;
  model.fatal = 0;
}

/* a cold page written into DRAM by the testbench, with the image of the last cold_pack call */
void bm_load_cold(uint64_t page, int cls, uint32_t loc) {
  const uint8_t *image = cold_image();
  pool_t *p = &model.pool[cls + 1];
  if (model.tier[page] == TIER_HOT) model.hot_pages--;
  if (model.tier[page] != TIER_COLD) model.cold_pages++;
  model.tier[page] = TIER_COLD;
  model.corrupt[page] = (uint8_t)cold_corrupt_mask();
  for (int l = 0; l < 64; l++) {
    line_entry_t *entry = line_map_insert(&model.lines, (page << 6) + (uint64_t)l);
    memcpy(entry->data, &image[l * LINE_BYTES], LINE_BYTES);
    entry->known = 1;
  }
  if (loc >= p->base && loc - p->base < p->count * pool_units[cls + 1])
    model.preloaded[cls + 1][(loc - p->base) / pool_units[cls + 1]] = 1;
}

/* the tier that the DRAM image shows after FLUSH, for a page that the block moved on its own */
void bm_sync_tier(uint64_t page, int tier) {
  if (page >= model.host_pages || tier < TIER_ZERO || tier > TIER_COLD) return;
  if (model.tier[page] == TIER_HOT) model.hot_pages--;
  if (model.tier[page] == TIER_COLD) model.cold_pages--;
  model.tier[page] = (uint8_t)tier;
  if (tier == TIER_HOT) model.hot_pages++;
  if (tier == TIER_COLD) model.cold_pages++;
}

int bm_page_tier(uint64_t page) { return page < model.host_pages ? model.tier[page] : -1; }
int bm_page_corrupt(uint64_t page) { return page < model.host_pages ? model.corrupt[page] : 0; }

void bm_set_enable(int enable) { model.enable = enable; }
void bm_set_fatal(int fatal) { model.fatal = fatal; }
uint64_t bm_free_frames(void) { return model.pool[0].count - model.hot_pages; }

/* Allocation requests refused for host writes since the simulation began (statistics counter 14). Policy
   migrations are not modelled, so a test compares this with the counter only where they cannot be refused. */
uint64_t bm_alloc_refused(void) { return model.alloc_refused; }

/* acceptance, in the order of the block */

static int line_range_ok(uint64_t addr, int size, int burst, int len) {
  unsigned beats = (unsigned)len + 1;
  if (size != 6) return 0;
  if (burst == 1) return ((addr >> 6) & 63) + beats <= 64;
  if (burst == 2) return beats == 2 || beats == 4 || beats == 8 || beats == 16;
  return 0;
}

static int reject(uint64_t addr, int size, int burst, int len) {
  if (model.fatal) return RESP_SLVERR;
  if (!model.enable) return RESP_SLVERR;
  if (!line_range_ok(addr, size, burst, len)) return RESP_SLVERR;
  if ((addr >> 12) >= model.host_pages) return RESP_DECERR;
  return RESP_OKAY;
}

/* blocks of the page that a burst's line range covers */
static int blocks_covered(uint64_t addr, int burst, int len) {
  unsigned line = (unsigned)(addr >> 6) & 63;
  unsigned beats = (unsigned)len + 1;
  unsigned low = burst == 2 ? line / beats * beats : line;
  unsigned high = low + beats - 1;
  int mask = 0;
  for (unsigned b = low / 16; b <= high / 16 && b < 4; b++) mask |= 1 << b;
  return mask;
}

int bm_read_accept(uint64_t addr, int size, int burst, int len) {
  int resp = reject(addr, size, burst, len);
  if (resp != RESP_OKAY) return resp | ACCEPT_REJECTED;
  uint64_t page = addr >> 12;
  if (model.tier[page] == TIER_COLD && (model.corrupt[page] & blocks_covered(addr, burst, len))) return RESP_SLVERR;
  return RESP_OKAY;
}

/* A refused write counts as one refused allocation request, which is exact while no other write to the page is
   outstanding. A write that waited on an earlier refused fill of its page makes no request of its own. */
int bm_write_accept(uint64_t addr, int size, int burst, int len) {
  int resp = reject(addr, size, burst, len);
  if (resp != RESP_OKAY) return resp | ACCEPT_REJECTED;
  uint64_t page = addr >> 12;
  if (model.tier[page] == TIER_ZERO) {
    if (model.pool[0].count - model.hot_pages <= model.frame_reserve) {
      model.alloc_refused++;
      return RESP_SLVERR | ACCEPT_ALLOC_FAIL;
    }
    model.tier[page] = TIER_HOT;
    model.hot_pages++;
  } else if (model.tier[page] == TIER_COLD) {
    /* a promotion decodes all four blocks and may use the frame reserve */
    if (model.corrupt[page]) return RESP_SLVERR | ACCEPT_STREAM;
    if (model.hot_pages >= model.pool[0].count) {
      model.alloc_refused++;
      return RESP_SLVERR | ACCEPT_ALLOC_FAIL;
    }
    model.tier[page] = TIER_HOT;
    model.hot_pages++;
    model.cold_pages--;
  }
  return RESP_OKAY;
}

void bm_write_line(uint64_t addr, const svBitVecVal *data, uint64_t strobe) {
  uint64_t line = addr >> 6;
  line_entry_t *entry = line_map_find(&model.lines, line);
  if (!entry) {
    entry = line_map_insert(&model.lines, line);
    entry->known = 1;
  }
  for (int i = 0; i < LINE_BYTES; i++)
    if ((strobe >> i) & 1) entry->data[i] = (uint8_t)(data[i / 4] >> (8 * (i % 4)));
  if (strobe == ~0ull) entry->known = 1;
}

int bm_read_line(uint64_t addr, svBitVecVal *data) {
  line_entry_t *entry = line_map_find(&model.lines, addr >> 6);
  for (int i = 0; i < LINE_BYTES / 4; i++) {
    data[i] = 0;
    if (entry)
      data[i] = (uint32_t)entry->data[4 * i] | (uint32_t)entry->data[4 * i + 1] << 8 |
                (uint32_t)entry->data[4 * i + 2] << 16 | (uint32_t)entry->data[4 * i + 3] << 24;
  }
  return entry ? entry->known : 1;
}

/* bytes of a write that failed on a memory error are unknown until rewritten whole */
void bm_poison_line(uint64_t addr) {
  line_entry_t *entry = line_map_insert(&model.lines, addr >> 6);
  entry->known = 0;
}

/* DRAM image checks after FLUSH */

typedef struct {
  unsigned tier, mig, cls, reserved_bit;
  uint32_t loc;
  unsigned len[4];
} entry_t;

static uint64_t bits(const uint8_t *e, unsigned lo, unsigned width) {
  uint64_t value = 0;
  for (unsigned i = 0; i < width; i++) value |= (uint64_t)((e[(lo + i) / 8] >> ((lo + i) % 8)) & 1) << i;
  return value;
}

static void decode(const uint8_t *raw, entry_t *entry) {
  entry->tier = (unsigned)bits(raw, 0, 2);
  entry->mig = (unsigned)bits(raw, 2, 2);
  entry->cls = (unsigned)bits(raw, 4, 3);
  entry->loc = (uint32_t)bits(raw, 8, 27);
  for (int k = 0; k < 4; k++) entry->len[k] = (unsigned)bits(raw, 40 + 11 * k, 11);
  entry->reserved_bit = bits(raw, 7, 1) || bits(raw, 35, 5) || bits(raw, 106, 22);
}

static const unsigned class_bytes[5] = {512, 1024, 1536, 2048, 3072};

static const char *entry_error(const entry_t *e) {
  if (e->tier == TIER_INVALID) return "tier 3";
  if (e->mig > 1) return "mig invalid";
  if (e->cls > 4) return "class invalid";
  if (e->reserved_bit) return "reserved bit set";
  unsigned lengths = e->len[0] | e->len[1] | e->len[2] | e->len[3];
  if (e->tier == TIER_ZERO) {
    if (e->mig || e->cls || e->loc || lengths) return "zero page with fields set";
    return NULL;
  }
  if (e->tier == TIER_HOT) {
    const pool_t *p = &model.pool[0];
    if (e->cls || lengths) return "hot page with class or length";
    if (e->loc < p->base || (e->loc - p->base) % 8 || (uint64_t)e->loc + 8 > p->base + (uint64_t)p->count * 8)
      return "hot page outside the frame pool";
    return NULL;
  }
  const pool_t *p = &model.pool[e->cls + 1];
  unsigned unit = pool_units[e->cls + 1];
  unsigned sum = 0;
  if (e->loc < p->base || (e->loc - p->base) % unit || (uint64_t)e->loc + unit > p->base + (uint64_t)p->count * unit)
    return "cold page outside its pool";
  if (e->mig) return "cold page with mig";
  for (int k = 0; k < 4; k++) {
    if (e->len[k] == 0 || e->len[k] > 1024) return "cold block length";
    sum += e->len[k];
  }
  if (sum > class_bytes[e->cls]) return "cold length sum above class";
  return NULL;
}

static int report_limit;

static void report(int *errors, const char *fmt, ...) {
  (*errors)++;
  if (report_limit-- <= 0) return;
  va_list args;
  va_start(args, fmt);
  printf("ERROR dram image: ");
  vprintf(fmt, args);
  printf("\n");
  va_end(args);
}

/* owner codes: 0 none, 1 page, 2 stack, 3 never allocated */
static int claim(uint8_t *owner, uint32_t item, uint8_t who, int *errors, int c) {
  static const char *names[] = {"none", "page", "free stack", "bump range"};
  if (owner[item]) {
    report(errors, "pool %d item %u owned by %s and %s", c, item, names[owner[item]], names[who]);
    return 0;
  }
  owner[item] = who;
  return 1;
}

int bm_check_dram(int strict_tier) {
  int errors = 0;
  uint8_t *owner[POOLS];
  uint64_t pages_hot = 0, pages_cold = 0;
  report_limit = 20;

  for (int c = 0; c < POOLS; c++) {
    pool_t *p = &model.pool[c];
    owner[c] = calloc(p->count ? p->count : 1, 1);
    if (p->cached) report(&errors, "pool %d holds %u pointers on chip after FLUSH", c, p->cached);
    if (p->bump > p->count) report(&errors, "pool %d bump %u above count %u", c, p->bump, p->count);
    if (p->free_count != (uint64_t)p->stack_depth + p->cached + p->count - p->bump)
      report(&errors, "pool %d free count %u, stack %u cached %u count %u bump %u", c, p->free_count,
             p->stack_depth, p->cached, p->count, p->bump);
  }

  /* pages */
  for (uint64_t page = 0; page < model.host_pages; page++) {
    uint8_t line[LINE_BYTES];
    uint64_t addr = (uint64_t)model.meta_base * 512 + page * 16;
    dram_get_line(addr, line);
    entry_t e;
    decode(&line[addr & 63], &e);
    const char *why = entry_error(&e);
    if (why) {
      const uint8_t *raw = &line[addr & 63];
      report(&errors, "page %llu entry invalid (%s), bytes 15 to 0: %02x%02x%02x%02x %02x%02x%02x%02x %02x%02x%02x%02x "
             "%02x%02x%02x%02x", (unsigned long long)page, why, raw[15], raw[14], raw[13], raw[12], raw[11], raw[10],
             raw[9], raw[8], raw[7], raw[6], raw[5], raw[4], raw[3], raw[2], raw[1], raw[0]);
      continue;
    }
    if (strict_tier && e.tier != model.tier[page])
      report(&errors, "page %llu tier %u, expected %u", (unsigned long long)page, e.tier, model.tier[page]);
    if (!strict_tier && (e.tier == TIER_ZERO) != (model.tier[page] == TIER_ZERO)) {
      /* a page whose data is all zero may become a zero page again */
      int all_zero = 1;
      for (int l = 0; l < 64 && all_zero; l++) {
        line_entry_t *m = line_map_find(&model.lines, (page << 6) + l);
        if (m)
          for (int b = 0; b < LINE_BYTES; b++) all_zero &= m->data[b] == 0;
      }
      if (!all_zero || e.tier != TIER_ZERO)
        report(&errors, "page %llu tier %u, model tier %u", (unsigned long long)page, e.tier, model.tier[page]);
    }
    if (e.tier == TIER_HOT) {
      uint32_t item = (e.loc - model.pool[0].base) / 8;
      pages_hot++;
      if (!claim(owner[0], item, 1, &errors, 0)) continue;
      for (int l = 0; l < 64; l++) {
        uint8_t frame[LINE_BYTES];
        dram_get_line((uint64_t)e.loc * 512 + (uint64_t)l * 64, frame);
        line_entry_t *m = line_map_find(&model.lines, (page << 6) + l);
        if (m && !m->known) continue;
        for (int b = 0; b < LINE_BYTES; b++) {
          uint8_t expect = m ? m->data[b] : 0;
          if (frame[b] != expect) {
            report(&errors, "page %llu line %d byte %d in frame %u is %02x, expected %02x", (unsigned long long)page,
                   l, b, item, frame[b], expect);
            break;
          }
        }
      }
    } else if (e.tier == TIER_COLD) {
      uint32_t item = (e.loc - model.pool[e.cls + 1].base) / pool_units[e.cls + 1];
      uint8_t image[4096];
      pages_cold++;
      if (!claim(owner[e.cls + 1], item, 1, &errors, e.cls + 1)) continue;
      if (model.corrupt[page]) continue;
      int failed = cold_decode_extent((uint64_t)e.loc * 512, e.len, image);
      if (failed) {
        report(&errors, "page %llu extent of class %u at %07x: blocks %x do not decode", (unsigned long long)page,
               e.cls, e.loc, failed);
        continue;
      }
      for (int l = 0; l < 64; l++) {
        line_entry_t *m = line_map_find(&model.lines, (page << 6) + l);
        if (m && !m->known) continue;
        for (int b = 0; b < LINE_BYTES; b++) {
          uint8_t expect = m ? m->data[b] : 0;
          if (image[l * LINE_BYTES + b] != expect) {
            report(&errors, "page %llu line %d byte %d of its extent decodes to %02x, expected %02x",
                   (unsigned long long)page, l, b, image[l * LINE_BYTES + b], expect);
            l = 64;
            break;
          }
        }
      }
    }
  }

  /* free lists */
  for (int c = 0; c < POOLS; c++) {
    pool_t *p = &model.pool[c];
    for (uint32_t i = 0; i < p->stack_depth; i++) {
      uint32_t word = dram_get_word((uint64_t)p->stack_base * 512 + 4ull * i);
      uint32_t pointer = word & 0x7ffffff;
      if (word >> 27) report(&errors, "pool %d stack entry %u has upper bits set (%08x)", c, i, word);
      if (pointer < p->base || (pointer - p->base) % pool_units[c] ||
          (pointer - p->base) / pool_units[c] >= p->count) {
        report(&errors, "pool %d stack entry %u points outside the pool (%07x)", c, i, pointer);
        continue;
      }
      uint32_t item = (pointer - p->base) / pool_units[c];
      if (item >= p->bump && !model.preloaded[c][item])
        report(&errors, "pool %d stack entry %u holds never-allocated item %u", c, i, item);
      claim(owner[c], item, 2, &errors, c);
    }
    /* extents preloaded by the testbench sit above the bump index and belong to their page or the stack */
    for (uint32_t item = p->bump; item < p->count; item++)
      if (!model.preloaded[c][item]) claim(owner[c], item, 3, &errors, c);
    for (uint32_t item = 0; item < p->bump && item < p->count; item++)
      if (model.preloaded[c][item]) report(&errors, "pool %d bump index %u passed preloaded item %u", c, p->bump, item);
    for (uint32_t item = 0; item < p->count; item++)
      if (!owner[c][item]) report(&errors, "pool %d item %u owned by nothing (leaked)", c, item);
    free(owner[c]);
  }

  if (strict_tier && pages_hot != model.hot_pages)
    report(&errors, "%llu hot pages in DRAM, model has %llu", (unsigned long long)pages_hot,
           (unsigned long long)model.hot_pages);
  if (strict_tier && pages_cold != model.cold_pages)
    report(&errors, "%llu cold pages in DRAM, model has %llu", (unsigned long long)pages_cold,
           (unsigned long long)model.cold_pages);
  if (strict_tier && model.pool[0].free_count != model.pool[0].count - model.hot_pages)
    report(&errors, "frame free count %u, model expects %llu", model.pool[0].free_count,
           (unsigned long long)(model.pool[0].count - model.hot_pages));
  printf("dram image: %llu hot and %llu cold pages, %d errors\n", (unsigned long long)pages_hot,
         (unsigned long long)pages_cold, errors);
  return errors;
}

/* frame pointer of a page, from the DRAM image after FLUSH */
uint32_t bm_dram_entry_loc(uint64_t page) {
  uint8_t line[LINE_BYTES];
  uint64_t addr = (uint64_t)model.meta_base * 512 + page * 16;
  dram_get_line(addr, line);
  return (uint32_t)bits(&line[addr & 63], 8, 27);
}
