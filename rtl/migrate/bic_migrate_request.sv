module bic_migrate_request
  import bic_pkg::*;
  import bic_lz4_enc_pkg::*;
  import bic_migrate_pkg::*;
#(
    parameter logic [SLOT_W-1:0] SLOT = '0
) (
    input mig_phase_e  i_phase,
    input slot_info_t  i_info,
    /* verilator lint_off UNUSEDSIGNAL */  // the held and drain flags belong to the state machine
    input slot_flags_t i_flag,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        i_fatal,
    input logic        i_cap_zero,
    input logic        i_op_rsp_valid,
    input logic        i_release_take,

    output logic       [MIG_PORTS-1:0] o_req,
    output mig_alloc_t                 o_alloc,
    output mem_req_t                   o_write,
    output mig_op_t                    o_op,
    output logic       [    ITEMS-1:0] o_free_first,
    output mig_free_t                  o_free,
    output mig_promo_t                 o_promo,
    output enc_job_t                   o_enc,
    output mig_stage_t                 o_stage,
    output mig_end_t                   o_end,
    output logic                       o_urgent,
    output logic                       o_host_cls,
    output logic       [    STATS-1:0] o_stat
);

  localparam logic [AXI_LEN_W-1:0] ZFILL_LEN = AXI_LEN_W'(LINES_PER_PAGE - 1);

  // requests
  always_comb begin
    o_req = '0;
    case (i_phase)
      PH_PIN:    o_req[PORT_OP] = !i_flag.sent && !i_flag.backoff;
      PH_ALLOC:  o_req[PORT_ALLOC] = !i_flag.sent && !i_fatal && !i_flag.abandon;
      PH_EXTENT: o_req[PORT_ALLOC] = !i_flag.sent && !i_flag.abandon;
      PH_COPY: begin
        o_req[PORT_WRITE] = !i_flag.sent && (i_info.kind == MIG_KIND_ZFILL);
        o_req[PORT_DEC]   = !i_flag.sent && promo_kind(i_info.kind);
      end
      PH_ENC:    o_req[PORT_ENC] = !i_flag.sent && !i_flag.abandon;
      PH_STAGE:  o_req[PORT_STAGE] = !i_flag.sent;
      PH_COMMIT, PH_UNPIN: o_req[PORT_OP] = !i_flag.sent;
      PH_FREE:   o_req[PORT_FREE] = !i_flag.sent && (i_flag.free != '0);
      default:   ;
    endcase
  end

  // payloads
  always_comb begin
    o_alloc.pool = (i_info.kind == MIG_KIND_DEMOTE) ? POOL_E3K : POOL_FRAME;
    case (i_info.kind)
      MIG_KIND_ZFILL:  o_alloc.kind = ALLOC_ZFILL;
      MIG_KIND_WPROMO: o_alloc.kind = ALLOC_HOST;
      MIG_KIND_PPROMO: o_alloc.kind = ALLOC_POLICY;
      default:         o_alloc.kind = ALLOC_EXTENT;
    endcase
    if (i_phase == PH_EXTENT) begin
      o_alloc.pool = extent_pool(i_info.size_class);
      o_alloc.kind = ALLOC_EXTENT;
    end
  end

  assign o_write.addr = ptr_addr(i_info.frame);
  assign o_write.len  = ZFILL_LEN;
  assign o_write.cls  = CLS_HOST;
  assign o_write.ctx  = CTX_W'(SLOT);

  // commit entries: the cache keeps its own hotness fields
  always_comb begin
    o_op      = '0;
    o_op.slot = SLOT;
    o_op.page = i_info.page;
    case (i_phase)
      PH_PIN:    o_op.op = OP_MIG_PIN;
      PH_COMMIT: o_op.op = OP_MIG_WRITE;
      default:   o_op.op = OP_MIG_UNPIN;
    endcase
    if (i_info.kind != MIG_KIND_DEMOTE) begin
      o_op.entry.tier = TIER_HOT;
      o_op.entry.loc  = i_info.frame;
    end else begin
      case (i_info.result)
        RESULT_ZERO: ;
        RESULT_OVER: begin
          o_op.entry.tier = TIER_HOT;
          o_op.entry.mig  = MIG_INCOMPRESSIBLE;
          o_op.entry.loc  = i_info.frame;
        end
        default: begin
          o_op.entry.tier       = TIER_COLD;
          o_op.entry.size_class = i_info.size_class;
          o_op.entry.loc        = i_info.extent;
          o_op.entry.len        = i_info.len;
        end
      endcase
    end
  end

  always_comb begin
    o_free_first = '0;
    for (int i = ITEMS - 1; i >= 0; i--) begin
      if (i_flag.free[i]) begin
        o_free_first = '0;
        o_free_first[i] = 1'b1;
      end
    end
  end

  always_comb begin
    o_free.pool = POOL_FRAME;
    o_free.ptr  = i_info.frame;
    if (o_free_first[ITEM_TOKEN]) begin
      o_free.pool = POOL_E3K;
      o_free.ptr  = i_info.token;
    end else if (o_free_first[ITEM_EXTENT]) begin
      o_free.pool = extent_pool(i_info.size_class);
      o_free.ptr  = i_info.extent;
    end
  end

  // set while a host write waits on the slot, so the decoder ranks its jobs with host jobs
  assign o_urgent = host_kind(i_info.kind) || i_flag.waited;
  assign o_host_cls = o_urgent || i_cap_zero;

  assign o_promo.frame  = i_info.frame;
  assign o_promo.extent = i_info.extent;
  assign o_promo.len    = i_info.len;
  assign o_promo.block  = i_info.block;
  assign o_promo.urgent = o_urgent;

  assign o_enc.frame = ptr_addr(i_info.frame);
  assign o_enc.tag = ENC_TAG_W'(SLOT);

  assign o_stage.stage = i_info.stage;
  assign o_stage.ptr = i_info.extent;
  assign o_stage.lines = i_flag.abandon ? '0 : i_info.lines;

  assign o_end.live = i_flag.live;
  assign o_end.policy = (i_info.kind == MIG_KIND_PPROMO);
  assign o_end.committed = i_flag.committed;
  assign o_end.cause = i_info.cause;

  // statistics
  always_comb begin
    o_stat = '0;
    if ((i_phase == PH_COMMIT) && i_op_rsp_valid) begin
      case (i_info.kind)
        MIG_KIND_ZFILL:  o_stat[STAT_ZERO_FILL] = 1'b1;
        MIG_KIND_DEMOTE: o_stat[STAT_DEMOTE] = (i_info.result != RESULT_OVER);
        default:         o_stat[STAT_PROMOTE] = 1'b1;
      endcase
    end
    if (i_release_take) begin
      o_stat[STAT_ABORT_WRITE] = i_flag.abandon;
      o_stat[STAT_ABORT_ERROR] = (i_info.cause == ERR_MIG_MEM) || (i_info.cause == ERR_STREAM);
    end
  end

endmodule
