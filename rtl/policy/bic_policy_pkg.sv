package bic_policy_pkg;

  import bic_pkg::*;

  // candidate table
  localparam int CAND_SLOTS = 256;
  localparam int OFFER_MAX = SLOTS;

  // demotion scanner
  localparam int SCAN_LINES = 8;
  localparam int SCAN_W = $clog2(SCAN_LINES);
  localparam int LINE_PAGE_W = PAGE_W - 2;

  typedef enum logic [1:0] {
    LINE_FREE  = 2'd0,
    LINE_WAIT  = 2'd1,
    LINE_READY = 2'd2
  } line_state_e;

endpackage
