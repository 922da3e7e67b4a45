module bic_lz4_dec
  import bic_pkg::*;
  import bic_lz4_dec_pkg::*;
#(
    parameter int HOST_INPUT_SLOTS = 2,
    parameter int PROMO_INPUT_SLOTS = 1,
    parameter int JOB_QUEUE_DEPTH = 4,
    parameter int RUN_QUEUE_DEPTH = 16,
    parameter int HOST_CREDITS = 32,
    parameter int PROMO_CREDITS = 16,
    parameter int URGENT_PASSES = 8,
    parameter logic [SRC_W-1:0] HOST_SRC = RD_SRC_DEC,
    parameter logic [SRC_W-1:0] PROMO_SRC = RD_SRC_DECP
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // block jobs
    input  logic                       i_host_job_valid,
    output logic                       o_host_job_ready,
    input  dec_job_t                   i_host_job,
    input  logic                       i_promo_job_valid,
    output logic                       o_promo_job_ready,
    input  dec_job_t                   i_promo_job,
    input  logic                       i_promo_urgent,
    // memory reads, one request source per class
    output logic         [CLASSES-1:0] o_rd_req_valid,
    output mem_req_t     [CLASSES-1:0] o_rd_req,
    input  logic         [CLASSES-1:0] i_rd_req_ready,
    input  logic                       i_rd_valid,
    input  mem_rd_info_t               i_rd_info,
    input  logic         [ DATA_W-1:0] i_rd_data,
    // destination room, one line per pulse
    input  logic         [CLASSES-1:0] i_credit,
    // output
    output logic                       o_line_valid,
    output dec_line_t                  o_line,
    output logic                       o_done_valid,
    output dec_done_t                  o_done,
    output logic                       o_err_valid,
    output err_rec_t                   o_err,
    output logic         [  STATS-1:0] o_stat,
    output logic                       o_idle
);

  localparam int PUSH_W = $clog2(RUNS + 1);
  localparam int RUN_COUNT_W = $clog2(RUN_QUEUE_DEPTH + 1);
  localparam logic [CREDIT_W-1:0] BLOCK_CREDITS = CREDIT_W'(LINES_PER_BLOCK);
  localparam int PASS_W = $clog2(URGENT_PASSES + 1);

  logic [CLASSES-1:0][CREDIT_W-1:0] credit_r;

  logic [CLASSES-1:0] job_valid;
  logic [CLASSES-1:0] job_ready;
  dec_job_t [CLASSES-1:0] job;
  logic [CLASSES-1:0] start_valid;
  dec_start_t [CLASSES-1:0] start_job;
  dec_info_t [CLASSES-1:0] start_info;
  logic [CLASSES-1:0] start_fire;
  logic [CLASSES-1:0] release_slot;
  logic [CLASSES-1:0] ram_re;
  logic [CLASSES-1:0][5:0] ram_addr;
  logic [CLASSES-1:0][DATA_W-1:0] ram_rdata;
  logic [CLASSES-1:0] beat;
  logic [CLASSES-1:0] fetch_idle;

  logic [CLASSES-1:0] parser_ready;
  logic [CLASSES-1:0] run_space;
  logic [CLASSES-1:0][PUSH_W-1:0] run_push;
  run_t [CLASSES-1:0][RUNS-1:0] runs;
  logic [CLASSES-1:0][RUN_COUNT_W-1:0] run_count;
  run_t [CLASSES-1:0][RUNS-1:0] run_heads;
  logic [CLASSES-1:0][PUSH_W-1:0] run_pop;

  logic [CLASSES-1:0] info_ready;
  /* verilator lint_off UNUSEDSIGNAL */  // the job records are used through their handshake only
  logic [CLASSES-1:0][$clog2(JOB_QUEUE_DEPTH+1)-1:0] info_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CLASSES-1:0] info_valid;
  dec_info_t [CLASSES-1:0] info;
  logic [CLASSES-1:0] info_pop;
  logic promo_urgent_r;
  logic promo_urgent;
  logic urgent_open;
  logic [PASS_W-1:0] passed_r;
  logic passed_all;

  plan_t plan;
  window_t window;
  logic [CLASSES-1:0] credit_return;
  logic [LINE_IDX_W:0] credit_count;

  assign job_valid[DEC_HOST] = i_host_job_valid;
  assign job_valid[DEC_PROMO] = i_promo_job_valid;
  assign job[DEC_HOST] = i_host_job;
  assign job[DEC_PROMO] = i_promo_job;
  assign o_host_job_ready = job_ready[DEC_HOST];
  assign o_promo_job_ready = job_ready[DEC_PROMO];

  // input slots and fetch per class
  bic_lz4_dec_fetch #(
      .INPUT_SLOTS(HOST_INPUT_SLOTS),
      .QUEUE_DEPTH(JOB_QUEUE_DEPTH),
      .SRC        (HOST_SRC),
      .PROMO      (1'b0)
  ) u_fetch_host (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_job_valid  (job_valid[DEC_HOST]),
      .o_job_ready  (job_ready[DEC_HOST]),
      .i_job        (job[DEC_HOST]),
      .i_boost      (1'b0),
      .o_req_valid  (o_rd_req_valid[DEC_HOST]),
      .o_req        (o_rd_req[DEC_HOST]),
      .i_req_ready  (i_rd_req_ready[DEC_HOST]),
      .i_rd_valid   (i_rd_valid),
      .i_rd_info    (i_rd_info),
      .i_rd_data    (i_rd_data),
      .o_start_valid(start_valid[DEC_HOST]),
      .o_start      (start_job[DEC_HOST]),
      .o_start_info (start_info[DEC_HOST]),
      .i_start_ready(start_fire[DEC_HOST]),
      .i_release    (release_slot[DEC_HOST]),
      .i_ram_re     (ram_re[DEC_HOST]),
      .i_ram_addr   (ram_addr[DEC_HOST]),
      .o_ram_rdata  (ram_rdata[DEC_HOST]),
      .o_beat       (beat[DEC_HOST]),
      .o_idle       (fetch_idle[DEC_HOST])
  );

  bic_lz4_dec_fetch #(
      .INPUT_SLOTS(PROMO_INPUT_SLOTS),
      .QUEUE_DEPTH(JOB_QUEUE_DEPTH),
      .SRC        (PROMO_SRC),
      .PROMO      (1'b1)
  ) u_fetch_promo (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_job_valid  (job_valid[DEC_PROMO]),
      .o_job_ready  (job_ready[DEC_PROMO]),
      .i_job        (job[DEC_PROMO]),
      .i_boost      (i_promo_urgent),
      .o_req_valid  (o_rd_req_valid[DEC_PROMO]),
      .o_req        (o_rd_req[DEC_PROMO]),
      .i_req_ready  (i_rd_req_ready[DEC_PROMO]),
      .i_rd_valid   (i_rd_valid),
      .i_rd_info    (i_rd_info),
      .i_rd_data    (i_rd_data),
      .o_start_valid(start_valid[DEC_PROMO]),
      .o_start      (start_job[DEC_PROMO]),
      .o_start_info (start_info[DEC_PROMO]),
      .i_start_ready(start_fire[DEC_PROMO]),
      .i_release    (release_slot[DEC_PROMO]),
      .i_ram_re     (ram_re[DEC_PROMO]),
      .i_ram_addr   (ram_addr[DEC_PROMO]),
      .o_ram_rdata  (ram_rdata[DEC_PROMO]),
      .o_beat       (beat[DEC_PROMO]),
      .o_idle       (fetch_idle[DEC_PROMO])
  );

  // one context per class: parser, run queue and job record
  for (genvar c = 0; c < CLASSES; c++) begin : g_ctx
    assign start_fire[c] = start_valid[c] && parser_ready[c] && info_ready[c] &&
        (credit_r[c] >= BLOCK_CREDITS);

    bic_lz4_dec_parse u_parse (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .o_ready    (parser_ready[c]),
        .i_start    (start_fire[c]),
        .i_job      (start_job[c]),
        .o_release  (release_slot[c]),
        .o_ram_re   (ram_re[c]),
        .o_ram_addr (ram_addr[c]),
        .i_ram_rdata(ram_rdata[c]),
        .i_space    (run_space[c]),
        .o_push     (run_push[c]),
        .o_runs     (runs[c])
    );

    bic_lz4_dec_runq #(
        .DEPTH(RUN_QUEUE_DEPTH)
    ) u_runq (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (run_push[c]),
        .i_runs (runs[c]),
        .o_space(run_space[c]),
        .o_count(run_count[c]),
        .o_heads(run_heads[c]),
        .i_pop  (run_pop[c])
    );

    bic_fifo #(
        .WIDTH($bits(dec_info_t)),
        .DEPTH(JOB_QUEUE_DEPTH)
    ) u_info (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(start_fire[c]),
        .o_ready(info_ready[c]),
        .i_data (start_info[c]),
        .o_valid(info_valid[c]),
        .i_ready(info_pop[c]),
        .o_data (info[c]),
        .o_count(info_count[c])
    );

    // line credits of the destination
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        credit_r[c] <= (c == DEC_HOST) ? CREDIT_W'(HOST_CREDITS) : CREDIT_W'(PROMO_CREDITS);
      end else begin
        credit_r[c] <= credit_r[c] - (start_fire[c] ? BLOCK_CREDITS : '0) +
            CREDIT_W'(i_credit[c]) + (credit_return[c] ? CREDIT_W'(credit_count) : '0);
      end
    end
  end

  // the raise reaches the window planner a cycle late, which keeps the input port off the
  // planner's fill chain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      promo_urgent_r <= 1'b0;
    end else begin
      promo_urgent_r <= i_promo_urgent;
    end
  end

  assign promo_urgent = info_valid[DEC_PROMO] && (info[DEC_PROMO].urgent || promo_urgent_r);

  // Host jobs preempt an urgent promotion, as they do a policy one, until URGENT_PASSES of
  // them have ended in its copy phase. From then on its blocks go first, which bounds the wait
  // of the host write behind it.
  assign urgent_open = promo_urgent_r || (info_valid[DEC_PROMO] && info[DEC_PROMO].urgent);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      passed_r <= '0;
    end else if (!urgent_open) begin
      passed_r <= '0;
    end else if (info_pop[DEC_HOST] && !passed_all) begin
      passed_r <= passed_r + 1'b1;
    end
  end

  assign passed_all = (passed_r == PASS_W'(URGENT_PASSES));

  // window planning, execution and line assembly
  bic_lz4_dec_plan #(
      .QUEUE_DEPTH(RUN_QUEUE_DEPTH)
  ) u_plan (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_count (run_count),
      .i_push  (run_push),
      .i_heads (run_heads),
      .o_pop   (run_pop),
      .i_urgent(promo_urgent && passed_all),
      .o_plan  (plan)
  );

  bic_lz4_dec_exec u_exec (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_plan  (plan),
      .o_window(window)
  );

  bic_lz4_dec_out u_out (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_window       (window),
      .i_info         (info),
      .o_info_pop     (info_pop),
      .o_credit_return(credit_return),
      .o_credit_count (credit_count),
      .o_line_valid   (o_line_valid),
      .o_line         (o_line),
      .o_done_valid   (o_done_valid),
      .o_done         (o_done),
      .o_err_valid    (o_err_valid),
      .o_err          (o_err)
  );

  // statistics
  always_comb begin
    o_stat = '0;
    o_stat[STAT_DEC_IN] = (beat != '0);
    o_stat[STAT_DEC_OUT] = o_line_valid;
    o_stat[STAT_DEC_ERR] = o_err_valid && (o_err.cause == ERR_STREAM);
  end

  assign o_idle = (fetch_idle == '1) && (parser_ready == '1) && (run_count == '0) &&
      (info_valid == '0) && !plan.valid && !window.valid;

`ifndef SYNTHESIS
  for (genvar c = 0; c < CLASSES; c++) begin : g_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_rd_req_valid[c] |-> o_rd_req[c].len < AXI_LEN_W'(SLOT_BEATS))
    else $error("bic_lz4_dec: fetch longer than an input slot");

    assert property (@(posedge i_clk) disable iff (!i_rst_n) info_pop[c] |-> info_valid[c])
    else $error("bic_lz4_dec: job end without a job");

    assert property (@(posedge i_clk) disable iff (!i_rst_n) start_fire[c] |-> info_ready[c])
    else $error("bic_lz4_dec: job record queue overflow");

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        credit_r[c] <= CREDIT_W'((c == DEC_HOST) ? HOST_CREDITS : PROMO_CREDITS))
    else $error("bic_lz4_dec: more line credits than the destination holds");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      passed_r <= PASS_W'(URGENT_PASSES))
  else $error("bic_lz4_dec: more host jobs passed an urgent promotion than allowed");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done_valid |-> !o_line_valid ||
      o_line.cls != o_done.cls || o_line.tag != o_done.tag)
  else $error("bic_lz4_dec: completion together with a line of the same job");
`endif

endmodule
