#include "bic_cold.h"

#include <lz4.h>
#include <stdio.h>
#include <string.h>

#include "bic_dram.h"
#include "corpus_gen.h"
#include "svdpi.h"

enum { BLOCK = 1024, BLOCKS = 4, PAGE = 4096, STREAM_MAX = 1200, SEQUENCES_MAX = 1100 };

static const unsigned class_bytes[5] = {512, 1024, 1536, 2048, 3072};

static struct {
  uint8_t image[PAGE];
  uint8_t stream[BLOCKS][STREAM_MAX];
  int length[BLOCKS];
  int corrupt;
  uint32_t random;
} cold;

static uint32_t next_random(void) {
  uint32_t x = cold.random ? cold.random : 1;
  x ^= x << 13;
  x ^= x >> 17;
  x ^= x << 5;
  cold.random = x;
  return x;
}

const uint8_t *cold_image(void) { return cold.image; }
int cold_corrupt_mask(void) { return cold.corrupt; }
int cold_length(int block) { return cold.length[block & 3]; }

int cold_stored_bytes(void) {
  int sum = 0;
  for (int k = 0; k < BLOCKS; k++) sum += cold.length[k];
  return sum;
}

/* smallest extent class that holds the four blocks, or -1 for a page that stays hot */
int cold_class(void) {
  int sum = cold_stored_bytes();
  for (int c = 0; c < 5; c++)
    if ((unsigned)sum <= class_bytes[c]) return c;
  return -1;
}

/* an LZ4 form of 1,024 bytes or more is stored raw */
static int pack_block(int k) {
  char packed[LZ4_COMPRESSBOUND(BLOCK)];
  uint8_t check[BLOCK];
  const char *source = (const char *)&cold.image[k * BLOCK];
  int size = LZ4_compress_default(source, packed, BLOCK, (int)sizeof(packed));
  if (size <= 0 || size >= BLOCK) {
    memcpy(cold.stream[k], source, BLOCK);
    cold.length[k] = BLOCK;
    return 0;
  }
  memcpy(cold.stream[k], packed, (size_t)size);
  cold.length[k] = size;
  if (LZ4_decompress_safe(packed, (char *)check, size, BLOCK) != BLOCK || memcmp(check, source, BLOCK) != 0) {
    printf("ERROR cold model: liblz4 does not decode its own stream of block %d\n", k);
    return -1;
  }
  return 0;
}

static int pack_all(void) {
  cold.corrupt = 0;
  for (int k = 0; k < BLOCKS; k++)
    if (pack_block(k) < 0) return -2;
  return cold_class();
}

int cold_pack_corpus(int kind, unsigned seed) {
  corpus_page(kind, seed, cold.image);
  return pack_all();
}

/* block k comes from the same place in a page of kinds[k] */
int cold_pack_blocks(int kind0, int kind1, int kind2, int kind3, unsigned seed) {
  uint8_t page[PAGE];
  int kinds[BLOCKS] = {kind0, kind1, kind2, kind3};
  for (int k = 0; k < BLOCKS; k++) {
    corpus_page(kinds[k], seed + (unsigned)k, page);
    memcpy(&cold.image[k * BLOCK], &page[k * BLOCK], BLOCK);
  }
  return pack_all();
}

/* a text page whose chosen block is a hand-made stream of one shape, decoded by liblz4 */
int cold_pack_shaped(unsigned seed, int block, int lead, int literals, int match, int count, int tail) {
  uint8_t stream[STREAM_MAX];
  int size;
  int cls = cold_pack_corpus(CORPUS_TEXT, seed);
  if (cls < -1) return cls;
  if (lead + (count - 1) * literals + count * match + tail != BLOCK ||
      lead + count * (literals + 4) + tail + 8 > STREAM_MAX) {
    printf("ERROR cold model: a stream of this shape does not make one block\n");
    return -2;
  }
  size = corpus_shaped_stream(seed, lead, literals, match, count, tail, stream);
  block &= 3;
  if (size >= BLOCK ||
      LZ4_decompress_safe((const char *)stream, (char *)&cold.image[block * BLOCK], size, BLOCK) != BLOCK) {
    printf("ERROR cold model: liblz4 rejects the shaped stream\n");
    return -2;
  }
  memcpy(cold.stream[block], stream, (size_t)size);
  cold.length[block] = size;
  return cold_class();
}

void cold_set_line(int line, const svBitVecVal *data) {
  for (int i = 0; i < 64; i++) cold.image[(line & 63) * 64 + i] = (uint8_t)(data[i / 4] >> (8 * (i % 4)));
}

int cold_pack_image(void) { return pack_all(); }

void cold_image_line(int line, svBitVecVal *data) {
  const uint8_t *bytes = &cold.image[(line & 63) * 64];
  for (int i = 0; i < 16; i++)
    data[i] = (uint32_t)bytes[4 * i] | (uint32_t)bytes[4 * i + 1] << 8 | (uint32_t)bytes[4 * i + 2] << 16 |
              (uint32_t)bytes[4 * i + 3] << 24;
}

/* one 64-byte line of the extent and the strobe of its stored bytes */
uint64_t cold_stored_line(int index, svBitVecVal *data) {
  uint8_t bytes[64];
  uint64_t strobe = 0;
  int sum = cold_stored_bytes();
  memset(bytes, 0, sizeof(bytes));
  for (int i = 0; i < 64; i++) {
    int at = index * 64 + i;
    if (at >= sum) break;
    int k = 0;
    while (at >= cold.length[k]) at -= cold.length[k++];
    bytes[i] = cold.stream[k][at];
    strobe |= 1ull << i;
  }
  for (int i = 0; i < 16; i++)
    data[i] = (uint32_t)bytes[4 * i] | (uint32_t)bytes[4 * i + 1] << 8 | (uint32_t)bytes[4 * i + 2] << 16 |
              (uint32_t)bytes[4 * i + 3] << 24;
  return strobe;
}

/* stream editing */

typedef struct {
  int literal_at;
  int literals;
  int declared;
  int match;
  int offset;
  int out_at_match;
} sequence_t;

static sequence_t sequences[SEQUENCES_MAX];

static int read_length(const uint8_t *s, int size, int *at, int nibble) {
  int value = nibble;
  if (nibble != 15) return value;
  for (;;) {
    if (*at >= size) return -1;
    int b = s[(*at)++];
    value += b;
    if (b != 255) return value;
  }
}

/* the last sequence has no match */
static int parse(const uint8_t *s, int size) {
  int at = 0;
  int out = 0;
  int n = 0;
  while (at < size && n < SEQUENCES_MAX) {
    sequence_t *q = &sequences[n++];
    int token = s[at++];
    q->literals = read_length(s, size, &at, token >> 4);
    if (q->literals < 0) return -1;
    q->declared = q->literals;
    q->literal_at = at;
    at += q->literals;
    out += q->literals;
    q->match = 0;
    q->offset = 0;
    if (at >= size) break;
    q->offset = s[at] | s[at + 1] << 8;
    at += 2;
    q->match = read_length(s, size, &at, token & 15);
    if (q->match < 0) return -1;
    q->match += 4;
    q->out_at_match = out;
    out += q->match;
  }
  return n;
}

static void put_length(uint8_t *d, int *at, int value) {
  value -= 15;
  while (value >= 255) {
    d[(*at)++] = 255;
    value -= 255;
  }
  d[(*at)++] = (uint8_t)value;
}

static int serialize(const uint8_t *source, int n, uint8_t *d) {
  int at = 0;
  for (int i = 0; i < n; i++) {
    const sequence_t *q = &sequences[i];
    int lit_nibble = q->declared < 15 ? q->declared : 15;
    int match_nibble = q->match ? (q->match - 4 < 15 ? q->match - 4 : 15) : 0;
    if (at + q->literals + 16 > STREAM_MAX) return -1;
    d[at++] = (uint8_t)(lit_nibble << 4 | match_nibble);
    if (q->declared >= 15) put_length(d, &at, q->declared);
    memcpy(&d[at], &source[q->literal_at], (size_t)q->literals);
    at += q->literals;
    if (!q->match) continue;
    d[at++] = (uint8_t)(q->offset & 0xff);
    d[at++] = (uint8_t)(q->offset >> 8);
    if (q->match - 4 >= 15) put_length(d, &at, q->match - 4);
  }
  return at;
}

/* Edits the liblz4 stream of one block so that it fails validation, and returns the new class.
   Kinds: 1 offset before the block start, 2 match past 1,024 output bytes, 3 literal run past 1,024 output
   bytes, 4 literal run past the input, 5 output short of 1,024 bytes, 6 block ending with a match.
   Returns -2 when the block is raw or the edit cannot be made, and -3 when liblz4 still accepts the result. */
int cold_corrupt(int block, int kind, unsigned seed) {
  uint8_t source[STREAM_MAX];
  uint8_t check[BLOCK + 64];
  int k = block & 3;
  int size = cold.length[k];
  if (size >= BLOCK) return -2;
  memcpy(source, cold.stream[k], (size_t)size);
  int n = parse(source, size);
  if (n < 2) return -2;
  sequence_t *last_match = &sequences[n - 2];
  sequence_t *tail = &sequences[n - 1];
  cold.random = seed * 2654435761u + 99u;

  switch (kind) {
    case 1: {
      sequence_t *q = &sequences[next_random() % (unsigned)(n - 1)];
      q->offset = q->out_at_match + 1 + (int)(next_random() % 40);
      break;
    }
    case 2:
      last_match->match += 200;
      break;
    case 3:
      tail->declared += BLOCK;
      break;
    case 4:
      if (tail->literals < 4) return -2;
      tail->literals -= 3;
      break;
    case 5:
      if (tail->literals < 4) return -2;
      tail->literals -= 3;
      tail->declared -= 3;
      break;
    case 6:
      last_match->match += tail->literals;
      n--;
      break;
    default:
      return -2;
  }

  int edited = serialize(source, n, cold.stream[k]);
  if (edited <= 0 || edited >= BLOCK) return -2;
  cold.length[k] = edited;
  cold.corrupt |= 1 << k;
  if (LZ4_decompress_safe((const char *)cold.stream[k], (char *)check, edited, BLOCK) == BLOCK) {
    printf("ERROR cold model: liblz4 accepts corrupted block %d (kind %d)\n", k, kind);
    return -3;
  }
  return cold_class();
}

/* decodes the extent at a DRAM byte address into a page, returning a mask of blocks that do not decode */
int cold_decode_extent(uint64_t addr, const unsigned *length, uint8_t *page) {
  uint8_t stored[3072 + 64];
  unsigned sum = 0;
  int failed = 0;
  for (int k = 0; k < BLOCKS; k++) sum += length[k];
  if (sum > 3072) return 0xf;
  for (unsigned i = 0; i < sum; i += 64) dram_get_line(addr + i, &stored[i]);
  unsigned at = 0;
  for (int k = 0; k < BLOCKS; k++) {
    char *out = (char *)&page[k * BLOCK];
    if (length[k] == BLOCK)
      memcpy(out, &stored[at], BLOCK);
    else if (LZ4_decompress_safe((const char *)&stored[at], out, (int)length[k], BLOCK) != BLOCK)
      failed |= 1 << k;
    at += length[k];
  }
  return failed;
}

/* Decodes the four blocks that a demotion wrote from a DRAM byte address, without their lengths, against the page
   image set with cold_set_line. Each block is the shortest stream that liblz4 decodes to its 1 KB of the image, or
   else a raw copy of it. Returns a mask of blocks that match neither, and 0x10 when the blocks run past the bytes
   written. */
int cold_check_written(uint64_t addr, int bytes) {
  uint8_t stored[4096 + 64];
  uint8_t out[BLOCK];
  int at = 0;
  int failed = 0;
  if (bytes > 4096) bytes = 4096;
  for (int i = 0; i < bytes; i += 64) dram_get_line(addr + (uint64_t)i, &stored[i]);
  for (int k = 0; k < BLOCKS; k++) {
    const uint8_t *expect = &cold.image[k * BLOCK];
    int length = 0;
    for (int n = 1; n < BLOCK && at + n <= bytes && !length; n++)
      if (LZ4_decompress_safe((const char *)&stored[at], (char *)out, n, BLOCK) == BLOCK &&
          memcmp(out, expect, BLOCK) == 0)
        length = n;
    if (!length && at + BLOCK <= bytes && memcmp(&stored[at], expect, BLOCK) == 0) length = BLOCK;
    if (!length) {
      printf("ERROR cold model: block %d written at %llx does not decode to the page that was compressed\n", k,
             (unsigned long long)(addr + (uint64_t)at));
      failed |= 1 << k;
      break;
    }
    at += length;
  }
  if (failed) failed |= at + 1 > bytes ? 0x10 : 0;
  printf("written blocks at %llx: %d of %d bytes used, mask %x\n", (unsigned long long)addr, at, bytes, failed);
  return failed;
}
