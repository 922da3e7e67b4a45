// the package holds the constants of every unit, and no build uses all of them
/* verilator lint_off UNUSEDPARAM */
package bic_pkg;

  // port widths
  localparam int HOST_ADDR_W = 38;
  localparam int MEM_ADDR_W = 36;
  localparam int DATA_W = 512;
  localparam int STRB_W = DATA_W / 8;
  localparam int MEM_ID_W = 6;
  localparam int AXI_LEN_W = 8;
  localparam int AXI_SIZE_W = 3;
  localparam int AXI_BURST_W = 2;
  localparam int AXI_RESP_W = 2;
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;
  localparam int ERR_ID_W = 16;

  localparam logic [AXI_SIZE_W-1:0] AXI_SIZE_FULL = 3'd6;
  localparam logic [AXI_BURST_W-1:0] AXI_BURST_FIXED = 2'd0;
  localparam logic [AXI_BURST_W-1:0] AXI_BURST_INCR = 2'd1;
  localparam logic [AXI_BURST_W-1:0] AXI_BURST_WRAP = 2'd2;
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_OKAY = 2'd0;
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_SLVERR = 2'd2;
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_DECERR = 2'd3;

  // address geometry
  localparam int LINE_BYTES = 64;
  localparam int PAGE_BYTES = 4096;
  localparam int UNIT_BYTES = 512;
  localparam int LINE_OFS_W = 6;
  localparam int LINE_W = 6;
  localparam int PAGE_OFS_W = 12;
  localparam int UNIT_OFS_W = 9;
  localparam int PAGE_W = HOST_ADDR_W - PAGE_OFS_W;
  localparam int PAGE_CNT_W = PAGE_W + 1;
  localparam int PTR_W = MEM_ADDR_W - UNIT_OFS_W;
  localparam int DRAM_PAGE_CNT_W = MEM_ADDR_W - PAGE_OFS_W + 1;
  localparam int MEM_LINE_W = MEM_ADDR_W - LINE_OFS_W;
  localparam int COUNT_W = PTR_W + 1;
  localparam int UNITS_PER_FRAME = PAGE_BYTES / UNIT_BYTES;
  localparam int LINES_PER_PAGE = PAGE_BYTES / LINE_BYTES;
  localparam int BLOCK_BYTES = 1024;
  localparam int BLOCKS_PER_PAGE = 4;
  localparam int BLOCK_LEN_W = 11;
  localparam int ENTRY_BYTES = 16;
  localparam int ENTRY_W = ENTRY_BYTES * 8;
  localparam int ENTRIES_PER_LINE = LINE_BYTES / ENTRY_BYTES;

  // host tags and buffers
  localparam int READ_TAGS = 64;
  localparam int WRITE_TAGS = 64;
  localparam int TAGS = READ_TAGS + WRITE_TAGS;
  localparam int TAG_W = $clog2(TAGS);
  localparam int RTAG_W = $clog2(READ_TAGS);
  localparam int WTAG_W = $clog2(WRITE_TAGS);
  localparam int RBUF_BEATS = 128;
  localparam int WBUF_BEATS = 128;
  localparam int BUF_IDX_W = 7;
  localparam int SEQ_W = 16;

  // migration slots
  localparam int SLOTS = 8;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int HOST_SLOTS = 2;

  // metadata cache
  localparam int META_SETS = 512;
  localparam int META_WAYS = 4;
  localparam int SET_W = $clog2(META_SETS);
  localparam int WAY_W = $clog2(META_WAYS);
  localparam int META_TAG_W = PAGE_W - SET_W;
  localparam int MSHRS = 16;
  localparam int MSHR_W = $clog2(MSHRS);
  localparam int POLICY_PIN_MAX = 2;
  localparam int HOST_PIN_MAX = 3;

  // hotness
  localparam int HOT_W = 6;
  localparam int EPOCH_W = 16;

  // memory port
  localparam int MEM_READS = 64;
  localparam int MEM_WRITES = 64;
  localparam int CTX_W = 8;
  localparam int CAP_W = 16;

  // metadata entry fields
  typedef enum logic [1:0] {
    TIER_ZERO = 2'd0,
    TIER_HOT  = 2'd1,
    TIER_COLD = 2'd2,
    TIER_BAD  = 2'd3
  } tier_e;

  typedef enum logic [1:0] {
    MIG_NONE           = 2'd0,
    MIG_INCOMPRESSIBLE = 2'd1,
    MIG_BAD2           = 2'd2,
    MIG_BAD3           = 2'd3
  } mig_state_e;

  typedef enum logic [2:0] {
    CLASS_512 = 3'd0,
    CLASS_1K  = 3'd1,
    CLASS_1K5 = 3'd2,
    CLASS_2K  = 3'd3,
    CLASS_3K  = 3'd4
  } size_class_e;

  // byte 0 of the entry in DRAM holds bits 7:0
  typedef struct packed {
    logic [21:0]                                 rsvd_hi;
    logic [EPOCH_W-1:0]                          epoch;
    logic [HOT_W-1:0]                            hot;
    logic [BLOCKS_PER_PAGE-1:0][BLOCK_LEN_W-1:0] len;
    logic [4:0]                                  rsvd_mid;
    logic [PTR_W-1:0]                            loc;
    logic                                        rsvd_lo;
    size_class_e                                 size_class;
    mig_state_e                                  mig;
    tier_e                                       tier;
  } meta_entry_t;

  // allocator pools
  typedef enum logic [2:0] {
    POOL_FRAME = 3'd0,
    POOL_E512  = 3'd1,
    POOL_E1K   = 3'd2,
    POOL_E1K5  = 3'd3,
    POOL_E2K   = 3'd4,
    POOL_E3K   = 3'd5
  } pool_e;

  localparam int POOLS = 6;
  localparam int POOL_W = 3;

  typedef struct packed {
    logic [PTR_W-1:0]   base;
    logic [COUNT_W-1:0] count;
    logic [PTR_W:0]     limit;
    logic [PTR_W-1:0]   stack_base;
  } pool_cfg_t;

  // item size of each pool in 512-byte units
  function automatic logic [3:0] pool_units(input logic [POOL_W-1:0] pool);
    case (pool)
      POOL_FRAME: return 4'd8;
      POOL_E512:  return 4'd1;
      POOL_E1K:   return 4'd2;
      POOL_E1K5:  return 4'd3;
      POOL_E2K:   return 4'd4;
      POOL_E3K:   return 4'd6;
      default:    return 4'd0;
    endcase
  endfunction

  // run-time configuration, held by the register block
  typedef struct packed {
    logic                       enable;
    logic                       fatal;
    logic [PAGE_CNT_W-1:0]      host_pages;
    logic [DRAM_PAGE_CNT_W-1:0] dram_pages;
    logic [PTR_W-1:0]           meta_base;
    pool_cfg_t [POOLS-1:0]      pool;
    logic [COUNT_W-1:0]         frame_reserve;
    logic [COUNT_W-1:0]         frame_low_wm;
    logic [COUNT_W-1:0]         frame_high_wm;
    logic [COUNT_W-1:0]         ext_low_wm;
    logic [31:0]                epoch_len;
    logic [HOT_W-1:0]           promote_thresh;
    logic [HOT_W-1:0]           demote_thresh;
    logic                       cap_unlimited;
    logic [CAP_W-1:0]           cap_beats;
    logic [CAP_W-1:0]           cap_interval;
  } cfg_t;

  // memory port clients
  typedef enum logic [2:0] {
    RD_SRC_HOST  = 3'd0,
    RD_SRC_META  = 3'd1,
    RD_SRC_ALLOC = 3'd2,
    RD_SRC_DEC   = 3'd3,
    RD_SRC_ENC   = 3'd4,
    RD_SRC_SCAN  = 3'd5,
    RD_SRC_DECP  = 3'd6
  } rd_src_e;

  localparam int RD_SRCS = 7;

  typedef enum logic [2:0] {
    WR_SRC_HOST  = 3'd0,
    WR_SRC_META  = 3'd1,
    WR_SRC_ALLOC = 3'd2,
    WR_SRC_MIG   = 3'd3,
    WR_SRC_INIT  = 3'd4,
    WR_SRC_DEC   = 3'd5,
    WR_SRC_ENC   = 3'd6
  } wr_src_e;

  localparam int WR_SRCS = 7;
  localparam int SRC_W = 3;

  typedef enum logic {
    CLS_HOST = 1'b0,
    CLS_MIG  = 1'b1
  } mem_class_e;

  // addr is a byte address aligned to 64 bytes, len is beats minus one
  typedef struct packed {
    logic [MEM_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
    mem_class_e            cls;
    logic [CTX_W-1:0]      ctx;
  } mem_req_t;

  typedef struct packed {
    logic [SRC_W-1:0]     src;
    logic [CTX_W-1:0]     ctx;
    logic [AXI_LEN_W-1:0] beat;
    logic                 last;
    logic                 err;
  } mem_rd_info_t;

  typedef struct packed {
    logic [SRC_W-1:0] src;
    logic [CTX_W-1:0] ctx;
    logic             err;
  } mem_wr_rsp_t;

  // accepted host request, in acceptance order
  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic              write;
    logic [PAGE_W-1:0] page;
    logic [LINE_W-1:0] line_lo;
    logic [LINE_W-1:0] line_hi;
  } host_req_t;

  // request pipeline operations
  typedef enum logic [2:0] {
    OP_HOST_READ  = 3'd0,
    OP_HOST_WRITE = 3'd1,
    OP_MIG_PIN    = 3'd2,
    OP_MIG_WRITE  = 3'd3,
    OP_MIG_UNPIN  = 3'd4,
    OP_MIG_LOOKUP = 3'd5
  } pipe_op_e;

  // count: a hit of this lookup updates the hotness count
  typedef struct packed {
    pipe_op_e          op;
    logic [PAGE_W-1:0] page;
    logic              host_class;
    logic              count;
  } mc_req_t;

  typedef enum logic [2:0] {
    MC_HIT    = 3'd0,
    MC_MISS   = 3'd1,
    MC_RETRY  = 3'd2,
    MC_BAD    = 3'd3,
    MC_PIN_NO = 3'd4
  } mc_status_e;

  typedef struct packed {
    mc_status_e        status;
    logic [MSHR_W-1:0] mshr;
    logic [WAY_W-1:0]  way;
    logic              pinned;
    logic              pin_ok;
    meta_entry_t       entry;
  } mc_rsp_t;

  typedef enum logic [2:0] {
    MIG_KIND_ZFILL  = 3'd0,
    MIG_KIND_WPROMO = 3'd1,
    MIG_KIND_PPROMO = 3'd2,
    MIG_KIND_DEMOTE = 3'd3
  } mig_kind_e;

  typedef struct packed {
    pipe_op_e          op;
    logic [SLOT_W-1:0] slot;
    logic [PAGE_W-1:0] page;
    meta_entry_t       entry;
  } mig_op_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    mc_status_e        status;
    meta_entry_t       entry;
  } mig_op_rsp_t;

  // allocator requests
  typedef enum logic [1:0] {
    ALLOC_ZFILL  = 2'd0,
    ALLOC_HOST   = 2'd1,
    ALLOC_POLICY = 2'd2,
    ALLOC_EXTENT = 2'd3
  } alloc_kind_e;

  // error log
  typedef enum logic [4:0] {
    ERR_NONE         = 5'd0,
    ERR_BURST        = 5'd1,
    ERR_RANGE        = 5'd2,
    ERR_DISABLED     = 5'd3,
    ERR_META         = 5'd4,
    ERR_META_FILL    = 5'd5,
    ERR_HOST_MEM     = 5'd6,
    ERR_STREAM       = 5'd7,
    ERR_ALLOC        = 5'd8,
    ERR_CMD_REFUSED  = 5'd9,
    ERR_INIT_CFG     = 5'd10,
    ERR_MIG_MEM      = 5'd11,
    ERR_FATAL_WB     = 5'd12,
    ERR_FATAL_SPILL  = 5'd13,
    ERR_FATAL_REFILL = 5'd14,
    ERR_FATAL_STATE  = 5'd15
  } err_cause_e;

  typedef struct packed {
    err_cause_e             cause;
    logic [HOST_ADDR_W-1:0] addr;
    logic [ERR_ID_W-1:0]    id;
  } err_rec_t;

  localparam int ERR_SRCS = 5;

  // register map, byte offsets
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CMD = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_HOST_PAGES = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_DRAM_PAGES = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_META_BASE = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_FRAME_RESERVE = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_FRAME_LOW_WM = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_FRAME_HIGH_WM = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_EXT_LOW_WM = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_EPOCH_LEN = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_THRESH = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_CAP = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_CAP_INTERVAL = 12'h03C;
  // pool p: base at 0x040 + 16p, count at +4, stack base at +8
  localparam logic [APB_ADDR_W-1:0] REG_POOL0 = 12'h040;
  // pool p status: free count at 0x100 + 16p, stack depth +4, bump +8, cached +12
  localparam logic [APB_ADDR_W-1:0] REG_POOL_STAT0 = 12'h100;
  // statistics counter n: low word at 0x200 + 8n, high 16 bits at +4
  localparam logic [APB_ADDR_W-1:0] REG_STAT0 = 12'h200;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_COUNT = 12'h300;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_CLEAR = 12'h304;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_FIRST = 12'h310;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_LAST = 12'h320;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h340;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h344;

  // ID register: "BIC" in ASCII, then the release as major and minor
  typedef struct packed {
    logic [23:0] part;
    logic [3:0]  major;
    logic [3:0]  minor;
  } id_reg_t;

  localparam id_reg_t BIC_ID_VALUE = '{part: 24'h42_4943, major: 4'd1, minor: 4'd0};

  typedef enum logic [2:0] {
    IRQ_ALLOC_FAIL = 3'd0,
    IRQ_ERROR      = 3'd1,
    IRQ_FATAL      = 3'd2,
    IRQ_CMD_DONE   = 3'd3,
    IRQ_DECODE     = 3'd4
  } irq_bit_e;

  localparam int IRQS = 5;

  typedef enum logic [4:0] {
    STAT_RD_ZERO     = 5'd0,
    STAT_RD_HOT      = 5'd1,
    STAT_RD_COLD     = 5'd2,
    STAT_WR_ZERO     = 5'd3,
    STAT_WR_HOT      = 5'd4,
    STAT_WR_COLD     = 5'd5,
    STAT_META_HIT    = 5'd6,
    STAT_META_MISS   = 5'd7,
    STAT_META_WB     = 5'd8,
    STAT_ZERO_FILL   = 5'd9,
    STAT_PROMOTE     = 5'd10,
    STAT_DEMOTE      = 5'd11,
    STAT_ABORT_WRITE = 5'd12,
    STAT_ABORT_ERROR = 5'd13,
    STAT_ALLOC_FAIL  = 5'd14,
    STAT_ENC_IN      = 5'd15,
    STAT_ENC_OUT     = 5'd16,
    STAT_DEC_IN      = 5'd17,
    STAT_DEC_OUT     = 5'd18,
    STAT_DEC_ERR     = 5'd19,
    STAT_MIG_BEATS   = 5'd20,
    STAT_HOST_ERR    = 5'd21
  } stat_e;

  localparam int STATS = 22;
  localparam int STAT_W = 48;

  // metadata location of a page
  // the low two page bits pick the entry within the line, not the line
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [MEM_ADDR_W-1:0] meta_line_addr(input logic [PTR_W-1:0] meta_base,
                                                           input logic [PAGE_W-1:0] page);
    logic [MEM_LINE_W-1:0] line;
    line = {meta_base, 3'b000} + {{(MEM_LINE_W - PAGE_W + 2) {1'b0}}, page[PAGE_W-1:2]};
    return {line, {LINE_OFS_W{1'b0}}};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // halve once per epoch passed since the stamp, modulo the stamp width
  function automatic logic [HOT_W-1:0] hot_decay(input logic [HOT_W-1:0] hot,
                                                 input logic [EPOCH_W-1:0] stamp,
                                                 input logic [EPOCH_W-1:0] epoch);
    logic [EPOCH_W-1:0] passed;
    passed = epoch - stamp;
    return (passed >= EPOCH_W'(HOT_W)) ? '0 : hot >> passed;
  endfunction

  function automatic logic [MEM_ADDR_W-1:0] ptr_addr(input logic [PTR_W-1:0] ptr);
    return {ptr, {UNIT_OFS_W{1'b0}}};
  endfunction

  // RAM macros of the platform, the one-port kinds first and then the register files, with
  // placed area including the halo in units of 0.01 um2
  localparam int RAM_MACRO_MIN_BITS = 4096;
  localparam int RAM_1P_FIRST = 0;
  localparam int RAM_1P_KINDS = 15;
  localparam int RAM_1R1W_FIRST = RAM_1P_FIRST + RAM_1P_KINDS;
  localparam int RAM_1R1W_KINDS = 3;

  // RAM wrapper inputs taken on the falling edge of the clock
  typedef enum logic [1:0] {
    RAM_CAPTURE_NONE  = 2'd0,
    RAM_CAPTURE_WRITE = 2'd1,
    RAM_CAPTURE_ALL   = 2'd2
  } ram_capture_e;

  function automatic int ram_macro_width(input int kind);
    case (kind)
      0: return 256;
      1: return 256;
      2: return 64;
      3: return 39;
      4: return 32;
      5: return 34;
      6: return 21;
      7: return 25;
      8: return 28;
      9: return 128;
      10: return 64;
      11: return 8;
      12: return 46;
      13: return 20;
      14: return 22;
      15: return 64;
      16: return 64;
      default: return 46;
    endcase
  endfunction

  function automatic int ram_macro_depth_log2(input int kind);
    case (kind)
      0: return 8;
      1: return 6;
      2: return 7;
      3: return 11;
      4: return 8;
      5: return 8;
      6: return 6;
      7: return 6;
      8: return 6;
      9: return 8;
      10: return 8;
      11: return 9;
      12: return 5;
      13: return 6;
      14: return 6;
      15: return 7;
      16: return 6;
      default: return 5;
    endcase
  endfunction

  function automatic int ram_macro_area(input int kind);
    case (kind)
      0: return 327800;
      1: return 189230;
      2: return 53043;
      3: return 415070;
      4: return 56856;
      5: return 59478;
      6: return 14455;
      7: return 17110;
      8: return 18630;
      9: return 182336;
      10: return 95312;
      11: return 37628;
      12: return 15322;
      13: return 14166;
      14: return 15033;
      15: return 46474;
      16: return 39552;
      default: return 20966;
    endcase
  endfunction

  function automatic int ram_tile_count(input int kind, input int width, input int depth);
    int columns;
    int rows;
    columns = (width + ram_macro_width(kind) - 1) / ram_macro_width(kind);
    rows = (depth + (1 << ram_macro_depth_log2(kind)) - 1) / (1 << ram_macro_depth_log2(kind));
    return columns * rows;
  endfunction

  // least placed area, then fewest macros, as an index from first
  function automatic int ram_pick_macro(input int first, input int kinds, input int width,
                                        input int depth);
    int best;
    int best_area;
    int area;
    best = first;
    best_area = ram_tile_count(first, width, depth) * ram_macro_area(first);
    for (int kind = first + 1; kind < first + kinds; kind++) begin
      area = ram_tile_count(kind, width, depth) * ram_macro_area(kind);
      if (area < best_area || (area == best_area && ram_tile_count(
              kind, width, depth
          ) < ram_tile_count(
              best, width, depth
          ))) begin
        best = kind;
        best_area = area;
      end
    end
    return best - first;
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
