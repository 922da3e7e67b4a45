module bic_lz4_enc_fetch
  import bic_pkg::*;
  import bic_lz4_enc_pkg::*;
#(
    parameter int JOB_DEPTH = 2
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // page jobs
    input  logic                          i_job_valid,
    output logic                          o_job_ready,
    input  enc_job_t                      i_job,
    input  mem_class_e                    i_cls,
    // memory reads
    output logic                          o_rd_req_valid,
    output mem_req_t                      o_rd_req,
    input  logic                          i_rd_req_ready,
    input  logic                          i_rd_valid,
    input  mem_rd_info_t                  i_rd_info,
    input  logic         [    DATA_W-1:0] i_rd_data,
    // block buffer writes
    output logic                          o_buf_we,
    output logic         [BUF_LINE_W-1:0] o_buf_line,
    output logic         [    DATA_W-1:0] o_buf_data,
    // slot state toward the scan and the emitter
    output logic         [ BUF_SLOTS-1:0] o_full,
    output enc_block_t   [ BUF_SLOTS-1:0] o_block,
    input  logic         [ BUF_SLOTS-1:0] i_release,
    output logic                          o_err_valid,
    output err_rec_t                      o_err,
    output logic                          o_idle
);

  localparam logic [AXI_LEN_W-1:0] BLOCK_LEN = AXI_LEN_W'(BLOCK_LINES - 1);
  localparam logic [BLOCK_IDX_W-1:0] LAST_BLOCK = BLOCK_IDX_W'(BLOCKS_PER_PAGE - 1);

  logic                                                 job_valid;
  logic                                                 job_pop;
  enc_job_t                                             job;
  logic       [$clog2(JOB_DEPTH+1)-1:0]                 job_count;

  logic                                                 fill_slot_r;
  logic       [        BLOCK_IDX_W-1:0]                 block_r;
  logic       [          BUF_SLOTS-1:0]                 busy_r;
  logic       [          BUF_SLOTS-1:0]                 full_r;
  enc_block_t [          BUF_SLOTS-1:0]                 block_info_r;
  logic       [          BUF_SLOTS-1:0][MEM_ADDR_W-1:0] addr_r;

  logic                                                 issue;
  logic                                                 beat;
  logic                                                 beat_slot;
  logic                                                 beat_zero;

  bic_fifo #(
      .WIDTH($bits(enc_job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_jobs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_job_valid),
      .o_ready(o_job_ready),
      .i_data (i_job),
      .o_valid(job_valid),
      .i_ready(job_pop),
      .o_data (job),
      .o_count(job_count)
  );

  // one 16-beat request per block, raised only into a free slot
  assign o_rd_req_valid = job_valid && !busy_r[fill_slot_r];
  assign o_rd_req.addr = job.frame + {{(MEM_ADDR_W - BLOCK_IDX_W - 10) {1'b0}}, block_r, 10'd0};
  assign o_rd_req.len = BLOCK_LEN;
  assign o_rd_req.cls = i_cls;
  assign o_rd_req.ctx = CTX_W'(fill_slot_r);
  assign issue = o_rd_req_valid && i_rd_req_ready;
  assign job_pop = issue && (block_r == LAST_BLOCK);

  // returning beats
  assign beat = i_rd_valid && (i_rd_info.src == SRC_W'(RD_SRC_ENC));
  assign beat_slot = i_rd_info.ctx[0];
  assign beat_zero = (i_rd_data == '0);
  assign o_buf_we = beat;
  assign o_buf_line = {beat_slot, i_rd_info.beat[BLOCK_LINE_W-1:0]};
  assign o_buf_data = i_rd_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_slot_r <= 1'b0;
      block_r <= '0;
      busy_r <= '0;
      full_r <= '0;
    end else begin
      if (issue) begin
        fill_slot_r <= !fill_slot_r;
        block_r <= block_r + 1'b1;
      end
      for (int s = 0; s < BUF_SLOTS; s++) begin
        if (issue && fill_slot_r == 1'(s)) begin
          busy_r[s] <= 1'b1;
        end else if (i_release[s]) begin
          busy_r[s] <= 1'b0;
        end
        if (beat && i_rd_info.last && beat_slot == 1'(s)) begin
          full_r[s] <= 1'b1;
        end else if (i_release[s]) begin
          full_r[s] <= 1'b0;
        end
      end
    end
  end

  // slot contents
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < BUF_SLOTS; s++) begin
      if (issue && fill_slot_r == 1'(s)) begin
        block_info_r[s].tag <= job.tag;
        block_info_r[s].index <= block_r;
        block_info_r[s].zero <= 1'b1;
        block_info_r[s].err <= 1'b0;
        addr_r[s] <= o_rd_req.addr;
      end else if (beat && beat_slot == 1'(s)) begin
        block_info_r[s].zero <= block_info_r[s].zero && beat_zero;
        block_info_r[s].err  <= block_info_r[s].err || i_rd_info.err;
      end
    end
  end

  assign o_full  = full_r;
  assign o_block = block_info_r;

  // first error beat of a block is reported
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_err_valid <= 1'b0;
    end else begin
      o_err_valid <= beat && i_rd_info.err && !block_info_r[beat_slot].err;
    end
  end

  always_ff @(posedge i_clk) begin
    o_err.cause <= ERR_MIG_MEM;
    o_err.addr  <= HOST_ADDR_W'(addr_r[beat_slot]);
    o_err.id    <= ERR_ID_W'(block_info_r[beat_slot].tag);
  end

  assign o_idle = (job_count == '0) && (busy_r == '0);

`ifndef SYNTHESIS
  logic [BUF_SLOTS-1:0][BLOCK_LINES-1:0] seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r <= '0;
    end else begin
      for (int s = 0; s < BUF_SLOTS; s++) begin
        if (issue && fill_slot_r == 1'(s)) begin
          seen_r[s] <= '0;
        end else if (beat && beat_slot == 1'(s)) begin
          seen_r[s][i_rd_info.beat[BLOCK_LINE_W-1:0]] <= 1'b1;
        end
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req.addr
  ))
  else $error("bic_lz4_enc_fetch: request dropped or changed while waiting");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat |-> busy_r[beat_slot] && !full_r[beat_slot])
  else $error("bic_lz4_enc_fetch: beat for a slot that is not filling");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat |-> i_rd_info.beat < AXI_LEN_W'(BLOCK_LINES))
  else $error("bic_lz4_enc_fetch: beat index beyond the block");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat |-> !seen_r[beat_slot][i_rd_info.beat[BLOCK_LINE_W-1:0]])
  else $error("bic_lz4_enc_fetch: beat delivered twice");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat && i_rd_info.last |-> (&(seen_r[beat_slot] | (BLOCK_LINES'(1) << i_rd_info.beat[BLOCK_LINE_W-1:0]))))
  else $error("bic_lz4_enc_fetch: last beat before the block is complete");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_release & ~full_r) == '0)
  else $error("bic_lz4_enc_fetch: release of a slot that is not full");
`endif

endmodule
