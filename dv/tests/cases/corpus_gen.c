#include "corpus_gen.h"

#include <math.h>
#include <stdint.h>
#include <string.h>

static uint32_t next_random(uint32_t *state) {
  uint32_t x = *state;
  x ^= x << 13;
  x ^= x >> 17;
  x ^= x << 5;
  *state = x;
  return x;
}

static const char *const words[] = {
    "the",    "memory", "page",    "of",      "and",   "a",       "to",     "block",
    "is",     "in",     "that",    "for",     "data",  "with",    "cache",  "host",
    "read",   "write",  "request", "address", "line",  "frame",   "extent", "server",
    "kernel", "buffer", "value",   "return",  "error", "compress"};

const char *corpus_name(int kind) {
  switch (kind) {
    case CORPUS_ZERO: return "zero";
    case CORPUS_SPARSE: return "sparse";
    case CORPUS_TEXT: return "text";
    case CORPUS_POINTER: return "pointer";
    case CORPUS_FLOAT: return "float";
    default: return "random";
  }
}

void corpus_page(int kind, unsigned seed, unsigned char *page) {
  uint32_t state = seed * 2654435761u + 12345u;
  int i;
  if (state == 0) state = 1;
  memset(page, 0, CORPUS_PAGE_BYTES);

  switch (kind) {
    case CORPUS_ZERO:
      break;

    // a few short nonzero fields in a zero page
    case CORPUS_SPARSE: {
      int fields = 8 + (int)(next_random(&state) % 40);
      for (i = 0; i < fields; i++) {
        int at = (int)(next_random(&state) % (CORPUS_PAGE_BYTES - 8)) & ~3;
        int width = 1 + (int)(next_random(&state) % 8);
        int b;
        for (b = 0; b < width; b++) page[at + b] = (unsigned char)next_random(&state);
      }
      break;
    }

    // words, spaces, punctuation and line breaks
    case CORPUS_TEXT: {
      int at = 0;
      while (at < CORPUS_PAGE_BYTES) {
        const char *word = words[next_random(&state) % (sizeof(words) / sizeof(words[0]))];
        int length = (int)strlen(word);
        int b;
        for (b = 0; b < length && at < CORPUS_PAGE_BYTES; b++) page[at++] = (unsigned char)word[b];
        if (at < CORPUS_PAGE_BYTES) {
          uint32_t r = next_random(&state) % 16;
          page[at++] = (unsigned char)(r == 0 ? '\n' : r == 1 ? ',' : r == 2 ? '.' : ' ');
        }
      }
      break;
    }

    // 64-bit pointers into a few heap regions
    case CORPUS_POINTER: {
      uint64_t region[4];
      for (i = 0; i < 4; i++) {
        region[i] = 0x00007f0000000000ull | ((uint64_t)(next_random(&state) & 0xffff) << 24);
      }
      for (i = 0; i < CORPUS_PAGE_BYTES / 8; i++) {
        uint64_t value = 0;
        if (next_random(&state) % 8 != 0) {
          value = region[next_random(&state) % 4] + (uint64_t)(next_random(&state) % 65536) * 16;
        }
        memcpy(page + 8 * i, &value, 8);
      }
      break;
    }

    // smooth signal with noise in the low mantissa bits
    case CORPUS_FLOAT: {
      double phase = (double)(next_random(&state) % 1000) / 100.0;
      for (i = 0; i < CORPUS_PAGE_BYTES / 4; i++) {
        float value = (float)(sin(phase + i * 0.01) * 100.0);
        uint32_t bits;
        memcpy(&bits, &value, 4);
        bits &= ~0xffu;
        bits |= next_random(&state) & 0x0fu;
        memcpy(page + 4 * i, &bits, 4);
      }
      break;
    }

    default:
      for (i = 0; i < CORPUS_PAGE_BYTES; i++) page[i] = (unsigned char)next_random(&state);
      break;
  }
}

/* A hand-made LZ4 block of count sequences of the given literal and match lengths, the first with lead literals,
   and tail literals at the end. Offsets are random over everything written so far. */
int corpus_shaped_stream(unsigned seed, int lead, int literals, int match, int count, int tail,
                         unsigned char *stream) {
  uint32_t state = seed * 2246822519u + 777u;
  int at = 0;
  int pos = 0;
  int i;
  int b;
  if (state == 0) state = 1;

  for (i = 0; i < count; i++) {
    int run = i == 0 ? lead : literals;
    unsigned offset;
    stream[at++] = (unsigned char)((run < 15 ? run : 15) << 4 | (match - 4 < 15 ? match - 4 : 15));
    if (run >= 15) stream[at++] = (unsigned char)(run - 15);
    for (b = 0; b < run; b++) stream[at++] = (unsigned char)next_random(&state);
    pos += run;
    offset = 1 + next_random(&state) % (unsigned)(pos < 65535 ? pos : 65535);
    stream[at++] = (unsigned char)(offset & 0xff);
    stream[at++] = (unsigned char)(offset >> 8);
    if (match - 4 >= 15) stream[at++] = (unsigned char)(match - 19);
    pos += match;
  }

  stream[at++] = (unsigned char)((tail < 15 ? tail : 15) << 4);
  if (tail >= 15) stream[at++] = (unsigned char)(tail - 15);
  for (i = 0; i < tail; i++) stream[at++] = (unsigned char)next_random(&state);
  return at;
}

#ifdef CORPUS_GEN_MAIN
#include <stdio.h>
#include <stdlib.h>

int main(int argc, char **argv) {
  unsigned char page[CORPUS_PAGE_BYTES];
  int kind;
  unsigned seed;
  if (argc != 3) {
    fprintf(stderr, "usage: %s kind seed > page.bin\n", argv[0]);
    return 1;
  }
  kind = atoi(argv[1]);
  seed = (unsigned)strtoul(argv[2], 0, 0);
  corpus_page(kind, seed, page);
  fwrite(page, 1, sizeof(page), stdout);
  return 0;
}
#endif
