#ifndef CORPUS_GEN_H
#define CORPUS_GEN_H

#define CORPUS_PAGE_BYTES 4096
#define CORPUS_BLOCK_BYTES 1024

enum corpus_kind {
  CORPUS_ZERO,
  CORPUS_SPARSE,
  CORPUS_TEXT,
  CORPUS_POINTER,
  CORPUS_FLOAT,
  CORPUS_RANDOM,
  CORPUS_KINDS
};

#ifdef __cplusplus
extern "C" {
#endif

const char *corpus_name(int kind);
void corpus_page(int kind, unsigned seed, unsigned char *page);
int corpus_shaped_stream(unsigned seed, int lead, int literals, int match, int count, int tail,
                         unsigned char *stream);

#ifdef __cplusplus
}
#endif

#endif
