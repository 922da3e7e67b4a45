package bic_lz4_dec_pkg;

  import bic_pkg::*;

  // geometry
  localparam int SLOT_BEATS = 17;
  localparam int WIN_BYTES = 16;
  localparam int LANE_W = 4;
  localparam int RUNS = 4;
  localparam int PORTS = 2;
  localparam int VIEW_BYTES = 36;
  localparam int IN_POS_W = 11;
  localparam int OUT_POS_W = 11;
  localparam int OFFSET_W = 10;
  localparam int LINES_PER_BLOCK = BLOCK_BYTES / LINE_BYTES;
  localparam int LINE_IDX_W = 4;
  localparam int HIST_ROWS = BLOCK_BYTES / WIN_BYTES;
  localparam int HIST_ROW_W = 6;
  localparam int DEC_TAG_W = 8;
  localparam int CREDIT_W = 8;
  localparam int CLASSES = 2;

  // end-of-block limits of the block format
  localparam int MATCH_START_MAX = BLOCK_BYTES - 12;
  localparam int MATCH_END_MAX = BLOCK_BYTES - 5;

  typedef enum logic {
    DEC_HOST  = 1'b0,
    DEC_PROMO = 1'b1
  } dec_class_e;

  typedef enum logic [3:0] {
    DEC_OK           = 4'd0,
    DEC_OFFSET_ZERO  = 4'd1,
    DEC_OFFSET_RANGE = 4'd2,
    DEC_OUT_OVERRUN  = 4'd3,
    DEC_IN_OVERRUN   = 4'd4,
    DEC_SHORT        = 4'd5,
    DEC_END_MATCH    = 4'd6,
    DEC_END_RULE     = 4'd7,
    DEC_MEM          = 4'd8
  } dec_code_e;

  // block job as queued by a requester
  typedef struct packed {
    logic [MEM_ADDR_W-1:0]  addr;
    logic [BLOCK_LEN_W-1:0] len;
    logic                   raw;
    logic                   urgent;
    logic [DEC_TAG_W-1:0]   tag;
  } dec_job_t;

  // job handed from an input slot to a parser
  typedef struct packed {
    logic [5:0]             first;
    logic [BLOCK_LEN_W-1:0] len;
    logic                   raw;
    logic                   err;
    logic [5:0]             base;
  } dec_start_t;

  // job fields kept for the output stage
  typedef struct packed {
    logic [MEM_ADDR_W-1:0] addr;
    logic [DEC_TAG_W-1:0]  tag;
    logic                  urgent;
  } dec_info_t;

  typedef enum logic [1:0] {
    RUN_LIT   = 2'd0,
    RUN_MATCH = 2'd1,
    RUN_END   = 2'd2
  } run_kind_e;

  // literal runs hold at most one window of bytes, matches up to a block
  typedef struct packed {
    run_kind_e                 kind;
    logic [OUT_POS_W-1:0]      len;
    logic [OUT_POS_W-1:0]      end_pos;
    logic [OFFSET_W-1:0]       offset;
    dec_code_e                 code;
    logic [WIN_BYTES-1:0][7:0] data;
  } run_t;

  // one run's share of an output window
  typedef struct packed {
    logic                      valid;
    run_kind_e                 kind;
    logic [LANE_W:0]           start;
    logic [LANE_W:0]           count;
    logic [LANE_W-1:0]         skip;
    logic [OFFSET_W-1:0]       offset;
    logic                      hist;
    logic                      port;
    logic [WIN_BYTES-1:0]      banks;
    logic [WIN_BYTES-1:0][7:0] data;
  } plan_run_t;

  // output window planned for one context
  typedef struct packed {
    logic                 valid;
    dec_class_e           ctx;
    logic [OUT_POS_W-1:0] pos;
    logic [LANE_W:0]      count;
    logic                 last;
    dec_code_e            code;
    plan_run_t [RUNS-1:0] runs;
  } plan_t;

  // resolved window toward the line assembly
  typedef struct packed {
    logic                      valid;
    dec_class_e                ctx;
    logic [OUT_POS_W-1:0]      pos;
    logic [LANE_W:0]           count;
    logic                      last;
    dec_code_e                 code;
    logic [WIN_BYTES-1:0][7:0] data;
  } window_t;

  typedef enum logic [1:0] {
    LANE_LIT    = 2'd0,
    LANE_HIST   = 2'd1,
    LANE_RECENT = 2'd2,
    LANE_INTRA  = 2'd3
  } lane_kind_e;

  typedef struct packed {
    dec_class_e            cls;
    logic [DEC_TAG_W-1:0]  tag;
    logic [LINE_IDX_W-1:0] line;
    logic [DATA_W-1:0]     data;
  } dec_line_t;

  typedef struct packed {
    dec_class_e           cls;
    logic [DEC_TAG_W-1:0] tag;
    logic                 ok;
    dec_code_e            code;
  } dec_done_t;

endpackage
