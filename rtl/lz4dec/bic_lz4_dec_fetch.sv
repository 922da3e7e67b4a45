module bic_lz4_dec_fetch
  import bic_pkg::*;
  import bic_lz4_dec_pkg::*;
#(
    parameter int INPUT_SLOTS = 2,
    parameter int QUEUE_DEPTH = 4,
    parameter logic [SRC_W-1:0] SRC = RD_SRC_DEC,
    parameter bit PROMO = 1'b0
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // job queue
    input  logic                         i_job_valid,
    output logic                         o_job_ready,
    input  dec_job_t                     i_job,
    input  logic                         i_boost,
    // memory read request and data
    output logic                         o_req_valid,
    output mem_req_t                     o_req,
    input  logic                         i_req_ready,
    input  logic                         i_rd_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // beats are counted, so the last flag is not needed
    input  mem_rd_info_t                 i_rd_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [   DATA_W-1:0] i_rd_data,
    // buffered job toward the parser
    output logic                         o_start_valid,
    output dec_start_t                   o_start,
    output dec_info_t                    o_start_info,
    input  logic                         i_start_ready,
    input  logic                         i_release,
    // parser read port
    input  logic                         i_ram_re,
    /* verilator lint_off UNUSEDSIGNAL */  // a one-slot buffer uses five address bits
    input  logic         [          5:0] i_ram_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         [   DATA_W-1:0] o_ram_rdata,
    output logic                         o_beat,
    output logic                         o_idle
);

  localparam int SLOT_IDX_W = (INPUT_SLOTS > 1) ? $clog2(INPUT_SLOTS) : 1;
  localparam int RAM_DEPTH = INPUT_SLOTS * SLOT_BEATS;
  localparam int RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int BEAT_CNT_W = 5;
  localparam int QUEUE_W = $bits(dec_job_t);
  localparam logic [SLOT_IDX_W-1:0] LAST_SLOT = SLOT_IDX_W'(INPUT_SLOTS - 1);

  typedef enum logic [1:0] {
    SLOT_FREE  = 2'd0,
    SLOT_FILL  = 2'd1,
    SLOT_READY = 2'd2,
    SLOT_BUSY  = 2'd3
  } slot_state_e;

  slot_state_e [INPUT_SLOTS-1:0] state_r;
  dec_job_t [INPUT_SLOTS-1:0] job_r;
  logic [INPUT_SLOTS-1:0][BEAT_CNT_W-1:0] last_beat_r;
  logic [INPUT_SLOTS-1:0][BEAT_CNT_W-1:0] count_r;
  logic [INPUT_SLOTS-1:0] err_r;
  logic [SLOT_IDX_W-1:0] alloc_ptr_r;
  logic [SLOT_IDX_W-1:0] start_ptr_r;
  logic [SLOT_IDX_W-1:0] release_ptr_r;
  logic req_valid_r;
  mem_req_t req_r;

  logic queue_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // the queue is used through its handshake only
  logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [QUEUE_W-1:0] queue_data;
  dec_job_t queue_job;
  logic alloc;
  logic beat_hit;
  logic [SLOT_IDX_W-1:0] beat_slot;
  logic start_fire;
  logic [BLOCK_LEN_W-1:0] fetch_len;
  /* verilator lint_off UNUSEDSIGNAL */  // the byte offset within the last line is not needed
  logic [BLOCK_LEN_W:0] fetch_end;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BEAT_CNT_W-1:0] fetch_last;
  logic [RAM_ADDR_W-1:0] write_addr;

  function automatic logic [SLOT_IDX_W-1:0] next_slot(input logic [SLOT_IDX_W-1:0] slot);
    return (slot == LAST_SLOT) ? '0 : slot + 1'b1;
  endfunction

  function automatic logic [5:0] slot_base(input logic [SLOT_IDX_W-1:0] slot);
    return 6'(slot) * 6'(SLOT_BEATS);
  endfunction

  // job queue
  bic_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_job_valid),
      .o_ready(o_job_ready),
      .i_data (i_job),
      .o_valid(queue_valid),
      .i_ready(alloc),
      .o_data (queue_data),
      .o_count(queue_count)
  );

  assign queue_job = queue_data;

  // beats covered by the job, from the line holding its first byte
  assign fetch_len = queue_job.raw ? BLOCK_LEN_W'(BLOCK_BYTES) : queue_job.len;
  assign fetch_end = {5'b0, queue_job.addr[5:0]} + {1'b0, fetch_len} -
      {{BLOCK_LEN_W{1'b0}}, (fetch_len != '0)};
  assign fetch_last = BEAT_CNT_W'(fetch_end[BLOCK_LEN_W:6]);

  assign alloc = queue_valid && !req_valid_r && (state_r[alloc_ptr_r] == SLOT_FREE);

  assign beat_hit = i_rd_valid && (i_rd_info.src == SRC);
  assign beat_slot = SLOT_IDX_W'(i_rd_info.ctx);
  assign write_addr = RAM_ADDR_W'(slot_base(beat_slot) + 6'(i_rd_info.beat));

  assign start_fire = o_start_valid && i_start_ready;

  // slot states
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= {INPUT_SLOTS{SLOT_FREE}};
      count_r <= '0;
      err_r <= '0;
      alloc_ptr_r <= '0;
      start_ptr_r <= '0;
      release_ptr_r <= '0;
      req_valid_r <= 1'b0;
    end else begin
      if (alloc) begin
        state_r[alloc_ptr_r] <= SLOT_FILL;
        count_r[alloc_ptr_r] <= '0;
        err_r[alloc_ptr_r] <= 1'b0;
        alloc_ptr_r <= next_slot(alloc_ptr_r);
        req_valid_r <= 1'b1;
      end else if (o_req_valid && i_req_ready) begin
        req_valid_r <= 1'b0;
      end

      if (beat_hit) begin
        count_r[beat_slot] <= count_r[beat_slot] + 1'b1;
        err_r[beat_slot]   <= err_r[beat_slot] || i_rd_info.err;
        if (count_r[beat_slot] == last_beat_r[beat_slot]) begin
          state_r[beat_slot] <= SLOT_READY;
        end
      end

      if (start_fire) begin
        state_r[start_ptr_r] <= SLOT_BUSY;
        start_ptr_r <= next_slot(start_ptr_r);
      end

      if (i_release) begin
        state_r[release_ptr_r] <= SLOT_FREE;
        release_ptr_r <= next_slot(release_ptr_r);
      end
    end
  end

  // slot job fields and the request
  always_ff @(posedge i_clk) begin
    if (alloc) begin
      job_r[alloc_ptr_r] <= queue_job;
      last_beat_r[alloc_ptr_r] <= fetch_last;
      req_r.addr <= {queue_job.addr[MEM_ADDR_W-1:6], 6'b0};
      req_r.len <= AXI_LEN_W'(fetch_last);
      req_r.cls <= (!PROMO || queue_job.urgent || i_boost) ? CLS_HOST : CLS_MIG;
      req_r.ctx <= CTX_W'(alloc_ptr_r);
    end
  end

  assign o_req_valid = req_valid_r;
  assign o_req = req_r;

  // buffered job at the head of the slot order
  assign o_start_valid = (state_r[start_ptr_r] == SLOT_READY);
  assign o_start.first = job_r[start_ptr_r].addr[5:0];
  assign o_start.len = job_r[start_ptr_r].len;
  assign o_start.raw = job_r[start_ptr_r].raw;
  assign o_start.err = err_r[start_ptr_r];
  assign o_start.base = slot_base(start_ptr_r);
  assign o_start_info.addr = job_r[start_ptr_r].addr;
  assign o_start_info.tag = job_r[start_ptr_r].tag;
  assign o_start_info.urgent = job_r[start_ptr_r].urgent;

  // input beats; the read side comes late in the cycle from the parser, so only the write side
  // is captured
  bic_ram_1r1w #(
      .WIDTH       (DATA_W),
      .DEPTH       (RAM_DEPTH),
      .FALL_CAPTURE(RAM_CAPTURE_WRITE)
  ) u_input (
      .i_clk  (i_clk),
      .i_re   (i_ram_re),
      .i_raddr(RAM_ADDR_W'(i_ram_addr)),
      .o_rdata(o_ram_rdata),
      .i_we   (beat_hit),
      .i_waddr(write_addr),
      .i_wdata(i_rd_data),
      .i_wmask('1)
  );

  assign o_beat = beat_hit;
  always_comb begin
    o_idle = !queue_valid;
    for (int s = 0; s < INPUT_SLOTS; s++) begin
      if (state_r[s] != SLOT_FREE) begin
        o_idle = 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid && !i_req_ready |=> o_req_valid && $stable(
      o_req
  ))
  else $error("bic_lz4_dec_fetch: request dropped or changed before ready");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_hit |-> 32'(beat_slot) < INPUT_SLOTS && state_r[beat_slot] == SLOT_FILL)
  else $error("bic_lz4_dec_fetch: beat for a slot that is not filling");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_hit |-> i_rd_info.beat <= AXI_LEN_W'(last_beat_r[beat_slot]))
  else $error("bic_lz4_dec_fetch: beat index beyond the request");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release |-> state_r[release_ptr_r] == SLOT_BUSY)
  else $error("bic_lz4_dec_fetch: release of a slot that is not in use");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid |-> o_req.len < AXI_LEN_W'(SLOT_BEATS))
  else $error("bic_lz4_dec_fetch: request longer than a slot");
`endif

endmodule
