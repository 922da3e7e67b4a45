module bic_migrate_dec
  import bic_pkg::*;
  import bic_lz4_dec_pkg::*;
  import bic_migrate_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // promotion held in the port register until its last job is taken
    input  logic                    i_valid,
    input  logic       [SLOT_W-1:0] i_slot,
    input  mig_promo_t              i_promo,
    output logic                    o_ready,

    output logic              o_copy_start_valid,
    input  logic              i_copy_start_ready,
    output logic [SLOT_W-1:0] o_copy_start_slot,
    output logic [ PTR_W-1:0] o_copy_start_frame,

    output logic     o_job_valid,
    input  logic     i_job_ready,
    output dec_job_t o_job
);

  localparam int OFS_W = BLOCK_LEN_W + 2;

  logic                   started_r;
  logic [            1:0] count_r;
  logic [            1:0] block;
  logic [      OFS_W-1:0] offset;
  logic [BLOCK_LEN_W-1:0] len;
  logic                   job_fire;

  // block k of the extent starts after the lengths of blocks 0 to k-1
  assign block = i_promo.block + count_r;

  always_comb begin
    offset = '0;
    for (int b = 0; b < BLOCKS_PER_PAGE - 1; b++) begin
      if (2'(b) < block) begin
        offset = offset + OFS_W'(i_promo.len[b]);
      end
    end
  end

  assign len = i_promo.len[block];

  assign o_copy_start_valid = i_valid && !started_r;
  assign o_copy_start_slot = i_slot;
  assign o_copy_start_frame = i_promo.frame;

  assign o_job_valid = i_valid && started_r;
  assign o_job.addr = ptr_addr(i_promo.extent) + MEM_ADDR_W'(offset);
  assign o_job.len = len;
  assign o_job.raw = (len == BLOCK_LEN_W'(BLOCK_BYTES));
  assign o_job.urgent = i_promo.urgent;
  assign o_job.tag = {block, 3'b000, i_slot};

  assign job_fire = o_job_valid && i_job_ready;
  assign o_ready = job_fire && (count_r == 2'(BLOCKS_PER_PAGE - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
      count_r   <= '0;
    end else begin
      if (o_copy_start_valid && i_copy_start_ready) begin
        started_r <= 1'b1;
      end else if (o_ready) begin
        started_r <= 1'b0;
      end
      if (job_fire) begin
        count_r <= count_r + 2'd1;
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_valid |-> !started_r && count_r == '0)
  else $error("bic_migrate_dec: promotion left the port before its jobs");
`endif

endmodule
