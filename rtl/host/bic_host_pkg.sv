package bic_host_pkg;

  import bic_pkg::*;

  // operation as it moves through the request pipeline
  typedef struct packed {
    logic              host;
    pipe_op_e          op;
    logic [TAG_W-1:0]  tag;
    logic              write;
    logic [PAGE_W-1:0] page;
    logic [LINE_W-1:0] line_lo;
    logic [LINE_W-1:0] line_hi;
    logic [SEQ_W-1:0]  seq;
    logic              err;
    err_cause_e        cause;
    logic [SLOT_W-1:0] slot;
    meta_entry_t       entry;
    logic              cache;
    logic              count;
  } stage_op_t;

  typedef enum logic [3:0] {
    DECIDE_NONE,
    DECIDE_ZERO,
    DECIDE_ERROR,
    DECIDE_READ,
    DECIDE_COLD,
    DECIDE_WRITE,
    DECIDE_PARK_MSHR,
    DECIDE_PARK_RETRY,
    DECIDE_PARK_SLOT,
    DECIDE_CLAIM
  } decision_e;

  // park kinds, same encoding as the hazard table
  localparam logic [1:0] PARK_TAG = 2'd0;
  localparam logic [1:0] PARK_MSHR = 2'd1;
  localparam logic [1:0] PARK_SLOT = 2'd2;
  localparam logic [1:0] PARK_RETRY = 2'd3;

  // a read beat with this context bit set is a decoded line, not memory data
  localparam int COLD_CTX_BIT = CTX_W - 1;

endpackage
