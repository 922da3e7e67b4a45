#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../sw/bic_regs.h"
#include "bic_cold.h"
#include "bic_dram.h"
#include "corpus_gen.h"
#include "svdpi.h"

enum { POOLS = 6, LINE = 64, WORDS = LINE / 4 };
enum { APB_END = 0, APB_WRITE = 1, APB_POLL = 2, APB_LOAD_META = 3 };
enum { OP_END = 0, OP_WRITE = 1, OP_READ = 2 };
enum { BURST_INCR = 1, SIZE_64 = 6 };

static const uint32_t pool_units[POOLS] = {8, 1, 2, 3, 4, 6};

/* model and cold page packing, from dv/model */
void bm_set_layout(uint64_t host_pages, uint32_t meta_base, uint32_t frame_reserve);
void bm_set_pool(int c, uint32_t base, uint32_t count, uint32_t stack_base);
void bm_init(void);
void bm_set_enable(int enable);
void bm_load_cold(uint64_t page, int cls, uint32_t loc);
int bm_read_accept(uint64_t addr, int size, int burst, int len);
int bm_write_accept(uint64_t addr, int size, int burst, int len);
void bm_write_line(uint64_t addr, const svBitVecVal *data, uint64_t strobe);
int bm_read_line(uint64_t addr, svBitVecVal *data);
int cold_pack_corpus(int kind, unsigned seed);
int cold_stored_bytes(void);
int cold_length(int block);
uint64_t cold_stored_line(int index, svBitVecVal *data);
void dram_reset(uint64_t seed);
void dram_write_line(uint64_t addr, const svBitVecVal *data, uint64_t strobe);

static struct {
  uint32_t host_pages, dram_pages, meta_base, frame_reserve;
  uint32_t pool_base[POOLS], pool_count[POOLS], stack_base[POOLS];
} layout;

static FILE *apb_file, *op_file, *beat_file;
static uint32_t random_state = 0x1234567u;
static int errors;

static FILE *open_out(const char *dir, const char *name) {
  char path[4096];
  snprintf(path, sizeof(path), "%s/%s", dir, name);
  FILE *file = fopen(path, "w");
  if (!file) {
    perror(path);
    exit(1);
  }
  return file;
}

static uint32_t next_random(void) {
  random_state ^= random_state << 13;
  random_state ^= random_state >> 17;
  random_state ^= random_state << 5;
  return random_state;
}

/* a 512-bit line, most significant byte first, as $readmemh reads it */
static void put_line(FILE *file, const svBitVecVal *data) {
  for (int i = WORDS - 1; i >= 0; i--) fprintf(file, "%08x", data[i]);
}

static void put_bytes(FILE *file, const uint8_t *bytes) {
  for (int i = LINE - 1; i >= 0; i--) fprintf(file, "%02x", bytes[i]);
}

static void apb(int op, uint32_t addr, uint32_t mask, uint32_t data) {
  fprintf(apb_file, "%x%03x%08x%08x\n", op, addr, mask, data);
}

/* regions in 512-byte units, as in the top-level testbench: metadata, stacks, extents, frames */
static void place(uint32_t host_pages, uint32_t frames, uint32_t extents) {
  uint32_t cursor = 3;
  layout.host_pages = host_pages;
  layout.frame_reserve = 4;
  layout.pool_count[0] = frames;
  for (int c = 1; c < POOLS; c++) layout.pool_count[c] = extents;
  layout.meta_base = cursor;
  cursor += (host_pages * 16 + 511) / 512 + 1;
  for (int c = 0; c < POOLS; c++) {
    layout.stack_base[c] = cursor;
    cursor += (layout.pool_count[c] * 4 + 511) / 512 + 1;
  }
  for (int c = 1; c < POOLS; c++) {
    layout.pool_base[c] = cursor;
    cursor += layout.pool_count[c] * pool_units[c] + 1;
  }
  cursor = (cursor + 7) / 8 * 8;
  layout.pool_base[0] = cursor;
  cursor += frames * 8;
  layout.dram_pages = (cursor + 7) / 8 + 16;
  if (layout.dram_pages < BIC_DRAM_PAGES_MIN) layout.dram_pages = BIC_DRAM_PAGES_MIN;
}

/* one host burst of INCR beats, with its response and per beat the data and compared bytes */
static void host_write(uint32_t page, uint32_t line, int beats, uint64_t strobe) {
  uint64_t addr = (uint64_t)page * 4096 + (uint64_t)line * LINE;
  int resp = bm_write_accept(addr, SIZE_64, BURST_INCR, beats - 1) & 3;
  fprintf(op_file, "%x%x%02x%012llx\n", OP_WRITE, resp, beats - 1, (unsigned long long)addr);
  for (int b = 0; b < beats; b++) {
    svBitVecVal data[WORDS];
    for (int i = 0; i < WORDS; i++) data[i] = next_random();
    if (resp == 0) bm_write_line(addr + (uint64_t)b * LINE, data, strobe);
    fprintf(beat_file, "%016llx", (unsigned long long)strobe);
    put_line(beat_file, data);
    fprintf(beat_file, "\n");
  }
}

static void host_read(uint32_t page, uint32_t line, int beats) {
  uint64_t addr = (uint64_t)page * 4096 + (uint64_t)line * LINE;
  int resp = bm_read_accept(addr, SIZE_64, BURST_INCR, beats - 1) & 3;
  fprintf(op_file, "%x%x%02x%012llx\n", OP_READ, resp, beats - 1, (unsigned long long)addr);
  for (int b = 0; b < beats; b++) {
    svBitVecVal data[WORDS];
    int known = bm_read_line(addr + (uint64_t)b * LINE, data);
    fprintf(beat_file, "%016llx", resp == 0 && known ? ~0ull : 0ull);
    put_line(beat_file, data);
    fprintf(beat_file, "\n");
  }
}

/* The page is packed by liblz4 into the top extent of its class, as a preloaded cold page.
 * Returns the DRAM line of its metadata entry, which is written after INIT clears the region. */
static uint64_t place_cold(uint32_t page, int kind, unsigned seed, uint8_t *meta_line) {
  int cls = cold_pack_corpus(kind, seed);
  if (cls < 0) {
    fprintf(stderr, "gl: corpus page %d seed %u does not fit an extent\n", kind, seed);
    errors++;
    return 0;
  }
  int c = cls + 1;
  uint32_t loc = layout.pool_base[c] + (layout.pool_count[c] - 1) * pool_units[c];
  for (int i = 0; i * LINE < cold_stored_bytes(); i++) {
    svBitVecVal data[WORDS];
    uint64_t strobe = cold_stored_line(i, data);
    dram_write_line((uint64_t)loc * 512 + (uint64_t)i * LINE, data, strobe);
  }
  bm_load_cold(page, cls, loc);

  /* entry fields: tier 1:0, class 6:4, pointer 34:8, block lengths of 11 bits from 40 */
  uint64_t addr = (uint64_t)layout.meta_base * 512 + (uint64_t)page * 16;
  uint8_t *entry = &meta_line[addr & 63];
  unsigned __int128 value = 2 | (unsigned __int128)cls << 4 | (unsigned __int128)loc << 8;
  for (int k = 0; k < 4; k++) value |= (unsigned __int128)cold_length(k) << (40 + 11 * k);
  memset(meta_line, 0, LINE);
  for (int i = 0; i < 16; i++) entry[i] = (uint8_t)(value >> (8 * i));
  printf("gl: cold page %u, corpus %s seed %u, class %d at %07x, blocks %d %d %d %d bytes\n", page,
         corpus_name(kind), seed, cls, loc, cold_length(0), cold_length(1), cold_length(2), cold_length(3));
  return addr / LINE;
}

int main(int argc, char **argv) {
  if (argc != 2) {
    fprintf(stderr, "usage: %s OUTPUT_DIR\n", argv[0]);
    return 1;
  }
  const char *dir = argv[1];
  const uint32_t cold_page = 30;

  place(BIC_HOST_PAGES_MIN, BIC_FRAMES_MIN, 4);
  bm_set_layout(layout.host_pages, layout.meta_base, layout.frame_reserve);
  for (int c = 0; c < POOLS; c++) bm_set_pool(c, layout.pool_base[c], layout.pool_count[c], layout.stack_base[c]);
  bm_init();
  dram_reset(1);

  uint8_t meta_line[LINE];
  uint64_t meta_index = place_cold(cold_page, CORPUS_TEXT, 3, meta_line);

  /* DRAM before INIT: the seeded background and the cold extent */
  FILE *dram_file = open_out(dir, "dram.hex");
  for (uint64_t line = 0; line < (uint64_t)layout.dram_pages * 4096 / LINE; line++) {
    uint8_t bytes[LINE];
    dram_get_line(line * LINE, bytes);
    put_bytes(dram_file, bytes);
    fprintf(dram_file, "\n");
  }
  fclose(dram_file);

  FILE *meta_file = open_out(dir, "meta.hex");
  fprintf(meta_file, "@%llx\n", (unsigned long long)meta_index);
  put_bytes(meta_file, meta_line);
  fprintf(meta_file, "\n");
  fclose(meta_file);

  /* layout, INIT, the cold entry, then ENABLE; migrations are held off as in hold_tiers */
  apb_file = open_out(dir, "apb.hex");
  apb(APB_WRITE, BIC_HOST_PAGES, 0, layout.host_pages);
  apb(APB_WRITE, BIC_DRAM_PAGES, 0, layout.dram_pages);
  apb(APB_WRITE, BIC_META_BASE, 0, layout.meta_base);
  apb(APB_WRITE, BIC_FRAME_RESERVE, 0, layout.frame_reserve);
  apb(APB_WRITE, BIC_FRAME_LOW_WM, 0, 0);
  apb(APB_WRITE, BIC_FRAME_HIGH_WM, 0, 0);
  apb(APB_WRITE, BIC_EXT_LOW_WM, 0, 0);
  apb(APB_WRITE, BIC_EPOCH_LEN, 0, 1);
  apb(APB_WRITE, BIC_THRESH, 0, 63u << BIC_THRESH_PROMOTE_SHIFT);
  apb(APB_WRITE, BIC_CAP, 0, BIC_CAP_UNLIMITED);
  apb(APB_WRITE, BIC_CAP_INTERVAL, 0, 0);
  for (int c = 0; c < POOLS; c++) {
    apb(APB_WRITE, BIC_POOL_BASE(c), 0, layout.pool_base[c]);
    apb(APB_WRITE, BIC_POOL_COUNT(c), 0, layout.pool_count[c]);
    apb(APB_WRITE, BIC_POOL_STACK_BASE(c), 0, layout.stack_base[c]);
  }
  apb(APB_POLL, BIC_STATUS, BIC_STATUS_IDLE, BIC_STATUS_IDLE);
  apb(APB_WRITE, BIC_CMD, 0, BIC_CMD_INIT);
  apb(APB_POLL, BIC_IRQ_STATUS, BIC_IRQ_CMD_DONE, BIC_IRQ_CMD_DONE);
  apb(APB_POLL, BIC_STATUS, 0x7f, BIC_STATUS_IDLE | BIC_STATUS_INITIALIZED);
  apb(APB_LOAD_META, 0, 0, 0);
  apb(APB_WRITE, BIC_CTRL, 0, BIC_CTRL_ENABLE);
  apb(APB_POLL, BIC_CTRL, BIC_CTRL_ENABLE, BIC_CTRL_ENABLE);
  apb(APB_END, 0, 0, 0);
  fclose(apb_file);
  bm_set_enable(1);

  /* host traffic, one burst at a time */
  op_file = open_out(dir, "ops.hex");
  beat_file = open_out(dir, "beats.hex");

  /* zero page read, then a first write that fills a frame with zeros */
  host_read(7, 3, 1);
  host_write(5, 0, 1, ~0ull);
  host_write(5, 10, 4, ~0ull);
  host_write(5, 0, 1, 0x5555aaaa0f0ff0f0ull);
  host_read(5, 0, 16);
  host_read(5, 63, 1);

  /* a second page, written and read at its end */
  host_write(6, 63, 1, ~0ull);
  host_write(6, 61, 2, ~0ull);
  host_read(6, 60, 4);

  /* cold reads, block 2 first, then the rest of the page */
  host_read(cold_page, 34, 1);
  host_read(cold_page, 32, 16);
  host_read(cold_page, 0, 16);
  host_read(cold_page, 16, 16);
  host_read(cold_page, 48, 16);

  /* hot data again after the cold reads */
  host_read(5, 8, 8);
  host_read(7, 0, 1);

  fprintf(op_file, "%x%x%02x%012llx\n", OP_END, 0, 0, 0ull);
  fclose(op_file);
  fclose(beat_file);
  printf("gl: layout of %u host pages over %u DRAM pages, %u frames\n", layout.host_pages, layout.dram_pages,
         layout.pool_count[0]);
  return errors ? 1 : 0;
}
