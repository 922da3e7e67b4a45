module bic_migrate_ports
  import bic_pkg::*;
  import bic_lz4_dec_pkg::*;
  import bic_lz4_enc_pkg::*;
  import bic_migrate_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // requests of the slots, one row per port
    input  logic       [MIG_PORTS-1:0][SLOTS-1:0] i_req,
    output logic       [MIG_PORTS-1:0][SLOTS-1:0] o_take,
    output logic       [    SLOTS-1:0]            o_free_fire,
    input  mig_alloc_t [    SLOTS-1:0]            i_alloc,
    input  mem_req_t   [    SLOTS-1:0]            i_write,
    input  mig_op_t    [    SLOTS-1:0]            i_op,
    input  mig_free_t  [    SLOTS-1:0]            i_free,
    input  mig_promo_t [    SLOTS-1:0]            i_promo,
    input  enc_job_t   [    SLOTS-1:0]            i_enc,
    input  mig_stage_t [    SLOTS-1:0]            i_stage,
    output logic       [   SLOT_W-1:0]            o_alloc_rsp_slot,

    // releases
    input  logic       [ SLOTS-1:0]             i_release_req,
    input  mig_end_t   [ SLOTS-1:0]             i_end,
    input  logic       [ SLOTS-1:0][PAGE_W-1:0] i_page,
    output logic       [ SLOTS-1:0]             o_release_take,
    output logic                                o_release_valid,
    output logic       [SLOT_W-1:0]             o_release_slot,
    output logic                                o_release_ok,
    output err_cause_e                          o_release_cause,
    output logic                                o_promo_done_valid,
    output logic       [PAGE_W-1:0]             o_promo_done_page,
    output logic                                o_promo_done_ok,

    output logic                    o_op_valid,
    output mig_op_t                 o_op,
    input  logic                    i_op_ready,
    output logic                    o_alloc_valid,
    output pool_e                   o_alloc_pool,
    output alloc_kind_e             o_alloc_kind,
    input  logic                    i_alloc_ready,
    input  logic                    i_alloc_rsp_valid,
    output logic                    o_free_valid,
    output pool_e                   o_free_pool,
    output logic        [PTR_W-1:0] o_free_ptr,
    input  logic                    i_free_ready,

    output logic                  o_wr_req_valid,
    output mem_req_t              o_wr_req,
    input  logic                  i_wr_req_ready,
    output logic                  o_wd_valid,
    output logic     [DATA_W-1:0] o_wd_data,
    output logic     [STRB_W-1:0] o_wd_strb,
    input  logic                  i_wd_ready,

    output logic                  o_dec_job_valid,
    output dec_job_t              o_dec_job,
    input  logic                  i_dec_job_ready,
    output logic                  o_copy_start_valid,
    input  logic                  i_copy_start_ready,
    output logic     [SLOT_W-1:0] o_copy_start_slot,
    output logic     [ PTR_W-1:0] o_copy_start_frame,

    output logic                        o_enc_job_valid,
    output enc_job_t                    o_enc_job,
    input  logic                        i_enc_job_ready,
    output logic                        o_stage_cmd_valid,
    input  logic                        i_stage_cmd_ready,
    output logic     [      SLOT_W-1:0] o_stage_cmd_slot,
    output logic     [STAGE_SLOT_W-1:0] o_stage_cmd_stage,
    output logic     [       PTR_W-1:0] o_stage_cmd_ptr,
    output logic     [  STAGE_LINE_W:0] o_stage_cmd_lines,

    // statistics of the slots, and the engine's own records
    input  logic     [STATS-1:0] i_stat,
    output logic                 o_busy,
    output logic                 o_err_valid,
    output err_rec_t             o_err,
    output logic     [STATS-1:0] o_stat
);

  localparam int ZFILL_BEATS = LINES_PER_PAGE;
  localparam int OWED_W = $clog2(SLOTS * ZFILL_BEATS + 1);

  logic       [MIG_PORTS-1:0][ SLOTS-1:0] fire;
  logic       [MIG_PORTS-1:0]             port_valid;
  logic       [MIG_PORTS-1:0][SLOT_W-1:0] port_index;
  mig_alloc_t                             alloc_out;
  mig_free_t                              free_out;
  mig_promo_t                             promo_out;
  mig_stage_t                             stage_out;
  logic                                   promo_ready;

  // allocator responses return in request order
  logic                                   order_ready;
  logic                                   order_valid;
  logic       [     SLOT_W:0]             order_count;

  logic       [   OWED_W-1:0]             owed_r;
  logic       [   OWED_W-1:0]             owed_nxt;
  logic                                   beat_fire;
  logic                                   write_fire;

  logic       [    SLOTS-1:0]             release_grant;
  logic       [   SLOT_W-1:0]             release_index;
  mig_end_t                               release_end;
  logic                                   err_valid_r;
  err_rec_t                               err_r;
  logic       [    STATS-1:0]             stat_r;

  // shared ports
  bic_migrate_port #(
      .N    (SLOTS),
      .WIDTH($bits(mig_alloc_t))
  ) u_alloc_port (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (i_req[PORT_ALLOC]),
      .i_data (i_alloc),
      .o_take (o_take[PORT_ALLOC]),
      .o_fire (fire[PORT_ALLOC]),
      .o_valid(port_valid[PORT_ALLOC]),
      .o_data (alloc_out),
      .o_index(port_index[PORT_ALLOC]),
      .i_ready(i_alloc_ready)
  );

  bic_migrate_port #(
      .N    (SLOTS),
      .WIDTH($bits(mem_req_t))
  ) u_write_port (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (i_req[PORT_WRITE]),
      .i_data (i_write),
      .o_take (o_take[PORT_WRITE]),
      .o_fire (fire[PORT_WRITE]),
      .o_valid(port_valid[PORT_WRITE]),
      .o_data (o_wr_req),
      .o_index(port_index[PORT_WRITE]),
      .i_ready(i_wr_req_ready)
  );

  bic_migrate_port #(
      .N    (SLOTS),
      .WIDTH($bits(mig_op_t))
  ) u_op_port (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (i_req[PORT_OP]),
      .i_data (i_op),
      .o_take (o_take[PORT_OP]),
      .o_fire (fire[PORT_OP]),
      .o_valid(port_valid[PORT_OP]),
      .o_data (o_op),
      .o_index(port_index[PORT_OP]),
      .i_ready(i_op_ready)
  );

  bic_migrate_port #(
      .N    (SLOTS),
      .WIDTH($bits(mig_free_t))
  ) u_free_port (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (i_req[PORT_FREE]),
      .i_data (i_free),
      .o_take (o_take[PORT_FREE]),
      .o_fire (fire[PORT_FREE]),
      .o_valid(port_valid[PORT_FREE]),
      .o_data (free_out),
      .o_index(port_index[PORT_FREE]),
      .i_ready(i_free_ready)
  );

  bic_migrate_port #(
      .N    (SLOTS),
      .WIDTH($bits(mig_promo_t))
  ) u_promo_port (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (i_req[PORT_DEC]),
      .i_data (i_promo),
      .o_take (o_take[PORT_DEC]),
      .o_fire (fire[PORT_DEC]),
      .o_valid(port_valid[PORT_DEC]),
      .o_data (promo_out),
      .o_index(port_index[PORT_DEC]),
      .i_ready(promo_ready)
  );

  bic_migrate_port #(
      .N    (SLOTS),
      .WIDTH($bits(enc_job_t))
  ) u_enc_port (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (i_req[PORT_ENC]),
      .i_data (i_enc),
      .o_take (o_take[PORT_ENC]),
      .o_fire (fire[PORT_ENC]),
      .o_valid(port_valid[PORT_ENC]),
      .o_data (o_enc_job),
      .o_index(port_index[PORT_ENC]),
      .i_ready(i_enc_job_ready)
  );

  bic_migrate_port #(
      .N    (SLOTS),
      .WIDTH($bits(mig_stage_t))
  ) u_stage_port (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (i_req[PORT_STAGE]),
      .i_data (i_stage),
      .o_take (o_take[PORT_STAGE]),
      .o_fire (fire[PORT_STAGE]),
      .o_valid(port_valid[PORT_STAGE]),
      .o_data (stage_out),
      .o_index(port_index[PORT_STAGE]),
      .i_ready(i_stage_cmd_ready)
  );

  bic_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(SLOTS)
  ) u_alloc_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(port_valid[PORT_ALLOC] && i_alloc_ready),
      .o_ready(order_ready),
      .i_data (port_index[PORT_ALLOC]),
      .o_valid(order_valid),
      .i_ready(i_alloc_rsp_valid),
      .o_data (o_alloc_rsp_slot),
      .o_count(order_count)
  );

  // promotion jobs
  bic_migrate_dec u_dec (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_valid           (port_valid[PORT_DEC]),
      .i_slot            (port_index[PORT_DEC]),
      .i_promo           (promo_out),
      .o_ready           (promo_ready),
      .o_copy_start_valid(o_copy_start_valid),
      .i_copy_start_ready(i_copy_start_ready),
      .o_copy_start_slot (o_copy_start_slot),
      .o_copy_start_frame(o_copy_start_frame),
      .o_job_valid       (o_dec_job_valid),
      .i_job_ready       (i_dec_job_ready),
      .o_job             (o_dec_job)
  );

  // zero data follows the granted fill bursts in order
  assign write_fire = port_valid[PORT_WRITE] && i_wr_req_ready;
  assign beat_fire  = o_wd_valid && i_wd_ready;

  always_comb begin
    owed_nxt = owed_r;
    if (write_fire) begin
      owed_nxt = owed_nxt + OWED_W'(ZFILL_BEATS);
    end
    if (beat_fire) begin
      owed_nxt = owed_nxt - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else begin
      owed_r <= owed_nxt;
    end
  end

  // release, policy answer, error record and statistics
  bic_rr_arb #(
      .N(SLOTS)
  ) u_release_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (i_release_req),
      .i_advance    (1'b1),
      .o_grant      (release_grant),
      .o_grant_index(release_index)
  );

  assign o_release_take = release_grant & i_release_req;
  assign release_end = i_end[release_index];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
      stat_r      <= '0;
    end else begin
      err_valid_r <= (|i_release_req) && (release_end.cause != ERR_NONE);
      stat_r      <= i_stat;
    end
  end

  always_ff @(posedge i_clk) begin
    if ((|i_release_req) && (release_end.cause != ERR_NONE)) begin
      err_r.cause <= release_end.cause;
      err_r.addr  <= {i_page[release_index], {PAGE_OFS_W{1'b0}}};
      err_r.id    <= ERR_ID_W'(release_index);
    end
  end

  // outputs
  assign o_free_fire = fire[PORT_FREE];
  assign o_op_valid = port_valid[PORT_OP];
  assign o_release_valid = (|i_release_req) && release_end.live;
  assign o_release_slot = release_index;
  assign o_release_ok = (release_end.cause == ERR_NONE);
  assign o_release_cause = release_end.cause;
  assign o_promo_done_valid = (|i_release_req) && release_end.policy;
  assign o_promo_done_page = i_page[release_index];
  assign o_promo_done_ok = release_end.committed;
  assign o_alloc_valid = port_valid[PORT_ALLOC];
  assign o_alloc_pool = alloc_out.pool;
  assign o_alloc_kind = alloc_out.kind;
  assign o_free_valid = port_valid[PORT_FREE];
  assign o_free_pool = free_out.pool;
  assign o_free_ptr = free_out.ptr;
  assign o_wr_req_valid = port_valid[PORT_WRITE];
  assign o_wd_valid = (owed_r != '0);
  assign o_wd_data = '0;
  assign o_wd_strb = '1;
  assign o_enc_job_valid = port_valid[PORT_ENC];
  assign o_stage_cmd_valid = port_valid[PORT_STAGE];
  assign o_stage_cmd_slot = port_index[PORT_STAGE];
  assign o_stage_cmd_stage = stage_out.stage;
  assign o_stage_cmd_ptr = stage_out.ptr;
  assign o_stage_cmd_lines = stage_out.lines;
  assign o_busy = (port_valid != '0) || (owed_r != '0);
  assign o_err_valid = err_valid_r;
  assign o_err = err_r;
  assign o_stat = stat_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_rsp_valid |-> order_valid)
  else $error("bic_migrate_ports: allocator response without request");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      port_valid[PORT_ALLOC] && i_alloc_ready |-> order_ready)
  else $error("bic_migrate_ports: allocator order queue overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_count <= (SLOT_W + 1)'(SLOTS))
  else $error("bic_migrate_ports: more allocations in flight than slots");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(beat_fire && owed_r == '0) && !(write_fire && owed_nxt < owed_r))
  else $error("bic_migrate_ports: write data count wrapped");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      i_release_req
  ) == 0 || $countones(
      o_release_take
  ) == 1)
  else $error("bic_migrate_ports: release grant lost");
`endif

endmodule
