package bic_policy_pkg;

  import bic_pkg::*;

  // candidate table
  localparam int CAND_SLOTS = 256;
  localparam int CAND_W = $clog2(CAND_SLOTS);
  localparam int HINT_DEPTH = 4;
  localparam int CROSS_DEPTH = 16;
  localparam int CROSS_SEQ_W = $clog2(CROSS_DEPTH) + 1;
  localparam int OFFER_MAX = SLOTS;

  // demotion scanner
  localparam int SCAN_LINES = 8;
  localparam int SCAN_W = $clog2(SCAN_LINES);
  localparam int LINE_PAGE_W = PAGE_W - 2;

  // minimum search, a masked node loses every compare
  typedef struct packed {
    logic             masked;
    logic             valid;
    logic [HOT_W-1:0] count;
  } min_key_t;

  typedef struct packed {
    min_key_t          key;
    logic [CAND_W-1:0] slot;
  } min_node_t;

  typedef struct packed {
    logic [CAND_W-1:0]      slot;
    logic [CROSS_SEQ_W-1:0] seq;
  } cross_t;

  typedef enum logic [1:0] {
    LINE_FREE  = 2'd0,
    LINE_WAIT  = 2'd1,
    LINE_READY = 2'd2
  } line_state_e;

  // the lower key wins, the left node on a tie
  function automatic min_node_t min_pick(input min_node_t left, input min_node_t right);
    return (right.key < left.key) ? right : left;
  endfunction

endpackage
