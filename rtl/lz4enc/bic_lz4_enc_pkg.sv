package bic_lz4_enc_pkg;

  import bic_pkg::*;

  // block geometry
  localparam int WORD_BYTES = 8;
  localparam int BLOCK_WORDS = BLOCK_BYTES / WORD_BYTES;
  localparam int BLOCK_LINES = BLOCK_BYTES / LINE_BYTES;
  localparam int WORD_W = $clog2(BLOCK_WORDS);
  localparam int BLOCK_LINE_W = $clog2(BLOCK_LINES);
  localparam int POS_W = $clog2(BLOCK_BYTES);
  localparam int BUF_SLOTS = 2;
  localparam int BUF_LINE_W = BLOCK_LINE_W + 1;
  localparam int HALF_BYTES = LINE_BYTES / 2;
  localparam int HALF_OFS_W = $clog2(HALF_BYTES);
  localparam int BUF_HALF_W = BUF_LINE_W + 1;
  localparam int BLOCK_IDX_W = $clog2(BLOCKS_PER_PAGE);

  // end-of-block rules of the block format, so a match starts at most 12 bytes
  // before the end and leaves the last 5 bytes as literals
  localparam int MATCH_START_MAX = BLOCK_BYTES - 12;
  localparam int MATCH_END_MAX = BLOCK_BYTES - 5;

  // hash table
  localparam int HASH_BANKS = 8;
  localparam int HASH_BANK_W = $clog2(HASH_BANKS);
  localparam int HASH_INDEX_W = 7;
  localparam int HASH_ENTRIES = 1 << HASH_INDEX_W;
  localparam int HASH_W = HASH_BANK_W + HASH_INDEX_W;
  localparam int KEY_BYTES = 4;
  localparam int KEY_W = KEY_BYTES * 8;

  // candidate and continuation windows, in bytes
  localparam int SCAN_BYTES = 3 * WORD_BYTES;
  localparam int PROBE_BYTES = 4 * WORD_BYTES;
  localparam int WINDOW_W = POS_W + 2;

  // output
  localparam int CHUNK_BYTES = 16;
  localparam int CHUNK_CNT_W = $clog2(CHUNK_BYTES + 1);
  localparam int HEAD_BYTES = 5;
  localparam int TAIL_BYTES = 6;
  localparam int STAGE_SLOTS = 2;
  localparam int STAGE_SLOT_W = $clog2(STAGE_SLOTS);
  localparam int STAGE_BYTES = 3 * BLOCK_BYTES;
  localparam int STAGE_LINES = STAGE_BYTES / LINE_BYTES;
  localparam int STAGE_LINE_W = $clog2(STAGE_LINES);
  localparam int STAGE_PTR_W = $clog2(PAGE_BYTES) + 1;
  localparam int SEQ_DEPTH = 16;
  localparam int SEQ_PUSH = 2;
  localparam int ENC_TAG_W = 8;

  // page job
  typedef struct packed {
    logic [MEM_ADDR_W-1:0] frame;
    logic [ENC_TAG_W-1:0]  tag;
  } enc_job_t;

  // page result
  typedef struct packed {
    logic [ENC_TAG_W-1:0]                        tag;
    logic [STAGE_SLOT_W-1:0]                     slot;
    logic [BLOCKS_PER_PAGE-1:0][BLOCK_LEN_W-1:0] len;
    logic                                        zero;
    logic                                        over;
    logic                                        err;
  } enc_done_t;

  // block held in a buffer slot
  typedef struct packed {
    logic [ENC_TAG_W-1:0]   tag;
    logic [BLOCK_IDX_W-1:0] index;
    logic                   zero;
    logic                   err;
  } enc_block_t;

  // candidate probed for a word: the first one, and the last one for when a match ends
  // inside the word after the first
  localparam int PROBES = 2;
  localparam int PROBE_FIRST = 0;
  localparam int PROBE_LAST = 1;

  typedef struct packed {
    logic [$clog2(WORD_BYTES)-1:0] index;
    logic [POS_W-1:0]              offset;
    logic signed [WINDOW_W-1:0]    window;
  } enc_probe_t;

  // word leaving the hash pipeline toward the matcher
  typedef struct packed {
    logic                       valid;
    logic                       slot;
    logic [WORD_W-1:0]          word;
    logic [SCAN_BYTES-1:0][7:0] bytes;
    logic                       cand;
    logic                       last_ok;
    enc_probe_t [PROBES-1:0]    probe;
  } enc_word_t;

  // one sequence of literals from lit_start and a match from match_start to match_end,
  // where a last record is followed by literals up to the end of the block
  typedef struct packed {
    logic [POS_W:0]   lit_start;
    logic [POS_W:0]   match_start;
    logic [POS_W:0]   match_end;
    logic [POS_W-1:0] offset;
    logic             match;
    logic             last;
  } enc_seq_t;

  // emitter to staging events
  typedef enum logic [1:0] {
    EV_CHUNK  = 2'd0,
    EV_BLOCK  = 2'd1,
    EV_REWIND = 2'd2,
    EV_PAGE   = 2'd3
  } enc_event_e;

  // hash of the four bytes at a position: xor folds only, so eight fit in a cycle
  function automatic logic [HASH_W-1:0] key_hash(input logic [KEY_W-1:0] key);
    logic [2*HASH_W-1:0] mix;
    mix = (2 * HASH_W)'(key ^ (key >> 11) ^ (key >> 21) ^ (key << 3));
    return mix[HASH_W-1:0] ^ mix[2*HASH_W-1:HASH_W];
  endfunction

  // extension bytes of a literal or match length field beyond its nibble
  function automatic logic [2:0] ext_count(input logic [POS_W:0] value);
    if (value < 11'd15) return 3'd0;
    else if (value < 11'd270) return 3'd1;
    else if (value < 11'd525) return 3'd2;
    else if (value < 11'd780) return 3'd3;
    else return 3'd4;
  endfunction

  function automatic logic [7:0] ext_last(input logic [POS_W:0] value);
    // the remainder is below 255, so eight bits of the difference are enough
    if (value < 11'd270) return value[7:0] - 8'd15;
    else if (value < 11'd525) return value[7:0] - 8'(270);
    else if (value < 11'd780) return value[7:0] - 8'(525);
    else return value[7:0] - 8'(780);
  endfunction

endpackage
