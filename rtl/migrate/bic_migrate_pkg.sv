package bic_migrate_pkg;

  import bic_pkg::*;
  import bic_lz4_enc_pkg::*;

  typedef enum logic [3:0] {
    PH_IDLE    = 4'd0,
    PH_PIN     = 4'd1,
    PH_ALLOC   = 4'd2,
    PH_COPY    = 4'd3,
    PH_QUIET   = 4'd4,
    PH_ENC     = 4'd5,
    PH_EXTENT  = 4'd6,
    PH_STAGE   = 4'd7,
    PH_DRAIN   = 4'd8,
    PH_COMMIT  = 4'd9,
    PH_UNPIN   = 4'd10,
    PH_FREE    = 4'd11,
    PH_RELEASE = 4'd12
  } mig_phase_e;

  // shared ports of the slots
  localparam int PORT_ALLOC = 0;
  localparam int PORT_WRITE = 1;
  localparam int PORT_OP = 2;
  localparam int PORT_FREE = 3;
  localparam int PORT_DEC = 4;
  localparam int PORT_ENC = 5;
  localparam int PORT_STAGE = 6;
  localparam int MIG_PORTS = 7;

  // items a slot returns to the allocator, in the order they are freed
  localparam int ITEM_TOKEN = 0;
  localparam int ITEM_EXTENT = 1;
  localparam int ITEM_FRAME = 2;
  localparam int ITEMS = 3;

  // outcome of a compressed page
  typedef enum logic [1:0] {
    RESULT_COLD = 2'd0,
    RESULT_ZERO = 2'd1,
    RESULT_OVER = 2'd2
  } mig_result_e;

  // what a slot knows of its migration
  typedef struct packed {
    mig_kind_e                                   kind;
    logic [PAGE_W-1:0]                           page;
    logic [PTR_W-1:0]                            frame;
    logic [PTR_W-1:0]                            extent;
    size_class_e                                 size_class;
    logic [PTR_W-1:0]                            token;
    logic [BLOCKS_PER_PAGE-1:0][BLOCK_LEN_W-1:0] len;
    logic [1:0]                                  block;
    logic [STAGE_SLOT_W-1:0]                     stage;
    logic [STAGE_LINE_W:0]                       lines;
    mig_result_e                                 result;
    err_cause_e                                  cause;
  } slot_info_t;

  // sent: the phase's request is out; live: the hazard table holds the slot; held: a
  // location the slot owns; free: locations to return before the release
  typedef struct packed {
    logic             sent;
    logic             live;
    logic             committed;
    logic             abandon;
    logic             waited;
    logic             backoff;
    logic             drain;
    logic             armed;
    logic             staged;
    logic             token_held;
    logic             extent_held;
    logic             frame_held;
    logic [ITEMS-1:0] free;
  } slot_flags_t;

  typedef struct packed {
    pool_e       pool;
    alloc_kind_e kind;
  } mig_alloc_t;

  typedef struct packed {
    pool_e            pool;
    logic [PTR_W-1:0] ptr;
  } mig_free_t;

  // a promotion's four decoder jobs, critical block first
  typedef struct packed {
    logic [PTR_W-1:0]                            frame;
    logic [PTR_W-1:0]                            extent;
    logic [BLOCKS_PER_PAGE-1:0][BLOCK_LEN_W-1:0] len;
    logic [1:0]                                  block;
    logic                                        urgent;
  } mig_promo_t;

  typedef struct packed {
    logic [STAGE_SLOT_W-1:0] stage;
    logic [PTR_W-1:0]        ptr;
    logic [STAGE_LINE_W:0]   lines;
  } mig_stage_t;

  // live: the hazard table holds the slot; policy: the offer is answered at the end
  typedef struct packed {
    logic       live;
    logic       policy;
    logic       committed;
    err_cause_e cause;
  } mig_end_t;

  // kinds that a host write waits on, and kinds that decode into a frame
  function automatic logic host_kind(input mig_kind_e kind);
    return (kind == MIG_KIND_ZFILL) || (kind == MIG_KIND_WPROMO);
  endfunction

  function automatic logic promo_kind(input mig_kind_e kind);
    return (kind == MIG_KIND_WPROMO) || (kind == MIG_KIND_PPROMO);
  endfunction

  function automatic pool_e extent_pool(input size_class_e size_class);
    return pool_e'(POOL_W'(POOL_E512) + POOL_W'(size_class));
  endfunction

endpackage
