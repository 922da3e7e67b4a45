package bic_tb_pkg;

  localparam int ID_W = 8;
  localparam int IDS = 1 << ID_W;
  localparam int MEM_IDS = 64;
  localparam int DRAM_LATENCY = 26;
  localparam int TAGS = 64;
  localparam int BUFFER_BEATS = 128;
  localparam int RELEASED_EARLY = 4;
  // a cold read of up to this many beats holds no read buffer space while it waits to be decoded
  localparam int COLD_SPACE_BEATS = 16;

  localparam int TIER_ZERO = 0;
  localparam int TIER_HOT = 1;
  localparam int TIER_COLD = 2;

  typedef bit [511:0] line_t;
  typedef bit [63:0] strobe_t;

  localparam bit [1:0] RESP_OKAY = 2'd0;
  localparam bit [1:0] RESP_SLVERR = 2'd2;
  localparam bit [1:0] RESP_DECERR = 2'd3;
  localparam bit [1:0] BURST_FIXED = 2'd0;
  localparam bit [1:0] BURST_INCR = 2'd1;
  localparam bit [1:0] BURST_WRAP = 2'd2;

  // register map
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_CTRL = 12'h004;
  localparam bit [11:0] REG_CMD = 12'h008;
  localparam bit [11:0] REG_STATUS = 12'h00C;
  localparam bit [11:0] REG_HOST_PAGES = 12'h010;
  localparam bit [11:0] REG_DRAM_PAGES = 12'h014;
  localparam bit [11:0] REG_META_BASE = 12'h018;
  localparam bit [11:0] REG_FRAME_RESERVE = 12'h020;
  localparam bit [11:0] REG_FRAME_LOW_WM = 12'h024;
  localparam bit [11:0] REG_FRAME_HIGH_WM = 12'h028;
  localparam bit [11:0] REG_EXT_LOW_WM = 12'h02C;
  localparam bit [11:0] REG_EPOCH_LEN = 12'h030;
  localparam bit [11:0] REG_THRESH = 12'h034;
  localparam bit [11:0] REG_CAP = 12'h038;
  localparam bit [11:0] REG_CAP_INTERVAL = 12'h03C;
  localparam bit [11:0] REG_POOL_BASE = 12'h040;
  localparam bit [11:0] REG_POOL_COUNT = 12'h044;
  localparam bit [11:0] REG_STACK_BASE = 12'h048;
  localparam bit [11:0] REG_FREE_COUNT = 12'h100;
  localparam bit [11:0] REG_STACK_DEPTH = 12'h104;
  localparam bit [11:0] REG_BUMP = 12'h108;
  localparam bit [11:0] REG_CACHED = 12'h10C;
  localparam bit [11:0] REG_STAT_LO = 12'h200;
  localparam bit [11:0] REG_STAT_HI = 12'h204;
  localparam bit [11:0] REG_ERR_COUNT = 12'h300;
  localparam bit [11:0] REG_ERR_CLEAR = 12'h304;
  localparam bit [11:0] REG_ERR_FIRST_INFO = 12'h310;
  localparam bit [11:0] REG_ERR_FIRST_ADDR_LO = 12'h314;
  localparam bit [11:0] REG_ERR_FIRST_ADDR_HI = 12'h318;
  localparam bit [11:0] REG_ERR_LAST_INFO = 12'h320;
  localparam bit [11:0] REG_ERR_LAST_ADDR_LO = 12'h324;
  localparam bit [11:0] REG_ERR_LAST_ADDR_HI = 12'h328;
  localparam bit [11:0] REG_IRQ_STATUS = 12'h340;
  localparam bit [11:0] REG_IRQ_ENABLE = 12'h344;

  localparam bit [23:0] ID_PART = 24'h42_4943;
  localparam bit [3:0] ID_MAJOR = 4'd1;
  localparam bit [3:0] ID_MINOR = 4'd0;
  localparam bit [31:0] ID_VALUE = {ID_PART, ID_MAJOR, ID_MINOR};
  localparam int CMD_INIT = 0;
  localparam int CMD_FLUSH = 1;
  localparam int REFUSED_ENABLE = 2;
  localparam int ST_IDLE = 0;
  localparam int ST_INITIALIZED = 1;
  localparam int ST_INIT_BUSY = 2;
  localparam int ST_FLUSH_BUSY = 3;
  localparam int ST_FATAL = 4;
  localparam int ST_INIT_CFG_ERR = 5;
  localparam int ST_INIT_MEM_ERR = 6;
  localparam int IRQ_ALLOC_FAIL = 0;
  localparam int IRQ_ERROR = 1;
  localparam int IRQ_FATAL = 2;
  localparam int IRQ_CMD_DONE = 3;
  localparam int IRQ_DECODE = 4;

  // error causes
  localparam int CAUSE_BURST = 1;
  localparam int CAUSE_RANGE = 2;
  localparam int CAUSE_DISABLED = 3;
  localparam int CAUSE_META = 4;
  localparam int CAUSE_META_FILL = 5;
  localparam int CAUSE_HOST_MEM = 6;
  localparam int CAUSE_ALLOC = 8;
  localparam int CAUSE_CMD_REFUSED = 9;
  localparam int CAUSE_INIT_CFG = 10;
  localparam int CAUSE_MIG_MEM = 11;
  localparam int CAUSE_FATAL_WB = 12;
  localparam int CAUSE_FATAL_SPILL = 13;
  localparam int CAUSE_FATAL_REFILL = 14;
  localparam int CAUSE_FATAL_STATE = 15;

  // statistics counters
  localparam int STAT_READ_ZERO = 0;
  localparam int STAT_READ_HOT = 1;
  localparam int STAT_READ_COLD = 2;
  localparam int STAT_WRITE_ZERO = 3;
  localparam int STAT_WRITE_HOT = 4;
  localparam int STAT_WRITE_COLD = 5;
  localparam int STAT_META_HIT = 6;
  localparam int STAT_META_MISS = 7;
  localparam int STAT_META_WRITEBACK = 8;
  localparam int STAT_ZERO_FILL = 9;
  localparam int STAT_PROMOTE = 10;
  localparam int STAT_DEMOTE = 11;
  localparam int STAT_DEMOTE_ABORT = 12;
  localparam int STAT_MIG_ERROR = 13;
  localparam int STAT_ALLOC_REFUSED = 14;
  localparam int STAT_REJECTED = 21;
  localparam int STATS = 22;

  localparam int POOLS = 6;
  localparam int unsigned POOL_UNITS[POOLS] = '{8, 1, 2, 3, 4, 6};

  // reference model and DRAM store
  import "DPI-C" function void dram_reset(longint unsigned seed);
  import "DPI-C" function void dram_read_line(
    longint unsigned addr,
    output bit [511:0] data
  );
  import "DPI-C" function void dram_write_line(
    longint unsigned addr,
    input bit [511:0] data,
    longint unsigned strobe
  );
  import "DPI-C" function int unsigned dram_get_word(longint unsigned addr);
  import "DPI-C" function void bm_set_layout(
    longint unsigned host_pages,
    int unsigned meta_base,
    int unsigned frame_reserve
  );
  import "DPI-C" function void bm_set_pool(
    int c,
    int unsigned base,
    int unsigned count,
    int unsigned stack_base
  );
  import "DPI-C" function void bm_set_pool_status(
    int c,
    int unsigned depth,
    int unsigned bump,
    int unsigned cached,
    int unsigned free_count
  );
  import "DPI-C" function void bm_init();
  import "DPI-C" function void bm_set_enable(int enable);
  import "DPI-C" function void bm_set_fatal(int fatal);
  import "DPI-C" function longint unsigned bm_free_frames();
  import "DPI-C" function longint unsigned bm_alloc_refused();
  import "DPI-C" function int bm_read_accept(
    longint unsigned addr,
    int size,
    int burst,
    int len
  );
  import "DPI-C" function int bm_write_accept(
    longint unsigned addr,
    int size,
    int burst,
    int len
  );
  import "DPI-C" function void bm_write_line(
    longint unsigned addr,
    input bit [511:0] data,
    longint unsigned strobe
  );
  import "DPI-C" function int bm_read_line(
    longint unsigned addr,
    output bit [511:0] data
  );
  import "DPI-C" function void bm_poison_line(longint unsigned addr);
  import "DPI-C" function int bm_check_dram(int strict_tier);
  import "DPI-C" function int unsigned bm_dram_entry_loc(longint unsigned page);
  import "DPI-C" function int regs_header_value(string name);
  import "DPI-C" function int regs_apb_error(int addr);
  import "DPI-C" function void bm_sync_tier(longint unsigned page, int tier);
  import "DPI-C" function int bm_page_tier(longint unsigned page);

  // shared state of one run
  longint cycle;
  longint last_progress;
  int unsigned error_count;
  int unsigned error_limit = 30;
  bit stop_requested;
  bit trace;

  function automatic void tb_error(string message);
    error_count++;
    if (error_count <= error_limit) $display("ERROR @%0d: %s", cycle, message);
    if (error_count == error_limit) begin
      $display("ERROR @%0d: error limit reached", cycle);
      stop_requested = 1;
    end
  endfunction

  function automatic void tb_note(string message);
    $display("@%0d: %s", cycle, message);
  endfunction

  function automatic int unsigned percent_roll();
    return $urandom_range(99, 0);
  endfunction

  function automatic line_t random_line();
    line_t value;
    for (int i = 0; i < 16; i++) value[32*i+:32] = $urandom();
    return value;
  endfunction

  `include "bic_host_agent.svh"
  `include "bic_mem_agent.svh"
  `include "bic_apb_agent.svh"
  `include "bic_env.svh"
  `include "bic_cover.svh"
  `include "bic_tests.svh"

endpackage
