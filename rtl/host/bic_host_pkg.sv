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

  // host buffer blocks of 2 to the power of class beats, aligned to their size
  localparam int BUF_BEATS = 1 << BUF_IDX_W;
  localparam int BLOCK_CLASSES = LINE_W + 1;
  localparam int BLOCK_CLASS_W = $clog2(BLOCK_CLASSES);

  // top block of the read buffer, taken only by cold reads that gave their block back
  localparam int RESERVE_CLASS = $clog2(BLOCK_BYTES / LINE_BYTES);
  localparam logic [BUF_IDX_W-1:0] RESERVE_BASE = BUF_IDX_W'(BUF_BEATS - (1 << RESERVE_CLASS));

  typedef struct packed {
    logic [BUF_IDX_W-1:0]     base;
    logic [BLOCK_CLASS_W-1:0] size_class;
    logic [LINE_W-1:0]        len;
  } buf_block_t;

  function automatic logic [LINE_W-1:0] class_mask(input logic [BLOCK_CLASS_W-1:0] size_class);
    return LINE_W'((LINE_W + 1)'(1) << size_class) - 1'b1;
  endfunction

  function automatic logic [BUF_BEATS-1:0] block_mask(input logic [BUF_IDX_W-1:0] base,
                                                      input logic [BLOCK_CLASS_W-1:0] size_class);
    logic [BUF_IDX_W-1:0] keep;
    keep = ~((BUF_IDX_W'(1) << size_class) - 1'b1);
    for (int slot = 0; slot < BUF_BEATS; slot++) begin
      block_mask[slot] = (((BUF_IDX_W'(slot) ^ base) & keep) == '0);
    end
  endfunction

endpackage
