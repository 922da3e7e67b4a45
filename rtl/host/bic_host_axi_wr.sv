module bic_host_axi_wr
  import bic_pkg::*;
  import bic_host_pkg::*;
#(
    parameter int ID_W = 8
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  cfg_t                        i_cfg,
    input  logic                        i_live,
    input  logic                        i_room,
    input  logic                        i_hold_valid,
    input  logic      [     PAGE_W-1:0] i_hold_page,
    input  logic      [     PAGE_W-1:0] i_read_page,
    output logic                        o_defer_next,
    output logic                        o_last_waiting,
    output logic                        o_read_conflict,
    input  logic                        i_host_awvalid,
    output logic                        o_host_awready,
    input  logic      [       ID_W-1:0] i_host_awid,
    input  logic      [HOST_ADDR_W-1:0] i_host_awaddr,
    input  logic      [  AXI_LEN_W-1:0] i_host_awlen,
    input  logic      [ AXI_SIZE_W-1:0] i_host_awsize,
    input  logic      [AXI_BURST_W-1:0] i_host_awburst,
    input  logic                        i_host_wvalid,
    output logic                        o_host_wready,
    input  logic      [     DATA_W-1:0] i_host_wdata,
    input  logic      [     STRB_W-1:0] i_host_wstrb,
    input  logic                        i_host_wlast,
    output logic                        o_host_bvalid,
    input  logic                        i_host_bready,
    output logic      [       ID_W-1:0] o_host_bid,
    output logic      [ AXI_RESP_W-1:0] o_host_bresp,
    output logic                        o_acc_valid,
    output host_req_t                   o_acc_req,
    output logic                        o_acc_reject,
    output err_rec_t                    o_acc_err,
    input  logic                        i_cpl_valid,
    input  logic      [     WTAG_W-1:0] i_cpl_tag,
    input  logic      [ AXI_RESP_W-1:0] i_cpl_resp,
    input  logic                        i_wgrant_valid,
    input  logic      [     WTAG_W-1:0] i_wgrant_tag,
    input  logic                        i_next_write_valid,
    input  logic      [     WTAG_W-1:0] i_next_write_tag,
    output logic                        o_wd_valid,
    output logic      [     DATA_W-1:0] o_wd_data,
    output logic      [     STRB_W-1:0] o_wd_strb,
    input  logic                        i_wd_ready,
    input  logic                        i_rsp_valid,
    input  logic      [     WTAG_W-1:0] i_rsp_tag,
    input  logic                        i_rsp_err,
    input  logic      [     WTAG_W-1:0] i_id_tag,
    output logic      [       ID_W-1:0] o_id_of_tag,
    output logic                        o_idle
);

  localparam int AW_DEPTH = 4;
  localparam int AW_COUNT_W = $clog2(AW_DEPTH + 1);
  localparam int FREE_STREAM = 0;
  localparam int FREE_CPL = 1;
  localparam int FREE_REJECT = 2;
  localparam int FREES = 3;

  typedef struct packed {
    logic [ID_W-1:0]        id;
    logic [HOST_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]   len;
    logic [AXI_SIZE_W-1:0]  size;
    logic [AXI_BURST_W-1:0] burst;
  } aw_t;

  typedef struct packed {
    logic              enable;
    logic              last;
    logic [STRB_W-1:0] strb;
    logic [DATA_W-1:0] data;
  } w_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // used by assertions only, and the B pick already passes over blocked tags
  // the write buffer keeps no reserve and writes are never cold
  logic                                              buffer_empty;
  logic       [   WRITE_TAGS-1:0]                    blocked;
  logic                                              late_grant;
  logic       [    BUF_IDX_W-1:0]                    late_base;
  logic                                              cold_chain;
  /* verilator lint_on UNUSEDSIGNAL */

  // tag table
  logic       [   WRITE_TAGS-1:0]                    busy;
  logic       [   WRITE_TAGS-1:0]                    done_r;
  logic       [   WRITE_TAGS-1:0]                    owns_r;
  buf_block_t                                        block_r          [WRITE_TAGS];
  logic       [         ID_W-1:0]                    tag_id           [WRITE_TAGS];
  logic       [   AXI_RESP_W-1:0]                    resp_r           [WRITE_TAGS];

  // address queue and the write at its head
  aw_t                                               aw_in;
  logic                                              aw_ready;
  logic                                              aw_push;
  logic       [   AW_COUNT_W-1:0]                    aw_count;
  logic                                              head_valid;
  aw_t                                               head;
  logic                                              shape_bad;
  logic                                              reject;
  logic       [   AXI_RESP_W-1:0]                    reject_resp;
  logic       [       LINE_W-1:0]                    start;
  logic       [BLOCK_CLASS_W-1:0]                    size_class;

  // data intake
  w_t                                                w_in;
  logic                                              w_ready_r;
  logic                                              w_port_take;
  logic                                              w_hold_valid_r;
  logic                                              w_hold_valid_nxt;
  w_t                                                w_hold_r;
  logic                                              head_valid_nxt;
  logic                                              w_valid;
  logic                                              w_ready;
  w_t                                                w_beat;
  logic       [    AXI_LEN_W-1:0]                    beat_r;
  logic                                              head_owns_r;
  logic       [    BUF_IDX_W-1:0]                    head_base_r;
  logic                                              head_last;
  logic                                              need_block;
  logic                                              block_ready;
  logic       [    BUF_IDX_W-1:0]                    block_base;
  logic       [    BUF_IDX_W-1:0]                    base_cur;
  logic                                              tag_avail;
  logic       [       WTAG_W-1:0]                    new_tag;
  logic                                              beat_take;
  logic                                              alloc_take;
  logic                                              store;
  logic                                              accept;
  logic                                              hold_conflict;
  logic                                              defer_start;
  logic                                              defer_r;
  cfg_t                                              check_cfg;
  logic       [    BUF_IDX_W-1:0]                    store_slot;

  // data out toward memory
  logic       [   WRITE_TAGS-1:0]                    granted_r;
  logic                                              ram_read;
  logic       [    BUF_IDX_W-1:0]                    ram_raddr;
  logic       [STRB_W+DATA_W-1:0]                    ram_rdata;
  logic                                              stream_done;
  logic       [       WTAG_W-1:0]                    stream_tag;
  logic       [    BUF_IDX_W-1:0]                    stream_base;
  logic       [BLOCK_CLASS_W-1:0]                    stream_class;
  logic                                              stream_busy;

  // responses
  logic       [   WRITE_TAGS-1:0]                    b_ready_vec;
  logic                                              b_bypass;
  logic                                              b_valid;
  logic       [       WTAG_W-1:0]                    b_tag;
  logic                                              b_load;
  logic                                              bvalid_r;
  logic       [         ID_W-1:0]                    bid_r;
  logic       [   AXI_RESP_W-1:0]                    bresp_r;

  logic       [        FREES-1:0]                    free_valid;
  logic       [        FREES-1:0][    BUF_IDX_W-1:0] free_base;
  logic       [        FREES-1:0][BLOCK_CLASS_W-1:0] free_class;

  // address queue
  assign aw_in.id    = i_host_awid;
  assign aw_in.addr  = i_host_awaddr;
  assign aw_in.len   = i_host_awlen;
  assign aw_in.size  = i_host_awsize;
  assign aw_in.burst = i_host_awburst;
  assign o_host_awready = aw_ready;

  bic_fifo #(
      .WIDTH($bits(aw_t)),
      .DEPTH(AW_DEPTH)
  ) u_aw (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_host_awvalid),
      .o_ready(aw_ready),
      .i_data (aw_in),
      .o_valid(head_valid),
      .i_ready(accept),
      .o_data (head),
      .o_count(aw_count)
  );

  // the checks use the head, so enable and fatal apply at acceptance; a deferred write was
  // judged enabled at its last beat, and a held beat keeps ENABLE as sampled at its handshake
  always_comb begin
    check_cfg = i_cfg;
    check_cfg.enable = w_beat.enable || defer_r;
  end

  bic_host_axi_check u_check (
      .i_cfg      (check_cfg),
      .i_tag      ({1'b1, new_tag}),
      .i_id       (ERR_ID_W'(head.id)),
      .i_addr     (head.addr),
      .i_len      (head.len),
      .i_size     (head.size),
      .i_burst    (head.burst),
      .o_shape_bad(shape_bad),
      .o_reject   (reject),
      .o_resp     (reject_resp),
      .o_start    (start),
      .o_class    (size_class),
      .o_req      (o_acc_req),
      .o_err      (o_acc_err)
  );

  bic_host_axi_alloc #(
      .FREES(FREES)
  ) u_alloc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_request   (1'b0),
      .i_class     (size_class),
      .o_ready     (block_ready),
      .o_base      (block_base),
      .i_alloc     (alloc_take),
      .i_late_valid(1'b0),
      .i_late_class('0),
      .o_late_grant(late_grant),
      .o_late_base (late_base),
      .i_free_valid(free_valid),
      .i_free_base (free_base),
      .i_free_class(free_class),
      .o_empty     (buffer_empty)
  );

  // W ready and hold register
  // WREADY is a flop, raised only when an AW will be at the queue head and no write is deferred.
  // A beat the head cannot take at once waits in the hold register, and a beat it can take
  // bypasses it, so a write is normally accepted in the cycle of its last W handshake. A last
  // beat that waits is reported, so that a later read of its page is held back until it is
  // taken. A write to be rejected holds back every later read, to keep the error log in order.
  assign w_in.enable = i_cfg.enable;
  assign w_in.last = i_host_wlast;
  assign w_in.strb = i_host_wstrb;
  assign w_in.data = i_host_wdata;

  assign o_host_wready = w_ready_r;
  assign w_port_take = i_host_wvalid && w_ready_r;
  assign w_valid = w_hold_valid_r || w_port_take;
  assign w_beat = w_hold_valid_r ? w_hold_r : w_in;
  assign w_hold_valid_nxt = w_valid && !beat_take;

  assign aw_push = i_host_awvalid && aw_ready;
  assign head_valid_nxt = aw_push || (aw_count > AW_COUNT_W'(accept));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_hold_valid_r <= 1'b0;
      w_ready_r      <= 1'b0;
    end else begin
      w_hold_valid_r <= w_hold_valid_nxt;
      w_ready_r      <= !w_hold_valid_nxt && head_valid_nxt && !o_defer_next;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_port_take && !beat_take) begin
      w_hold_r <= w_in;
    end
  end

  // data beats, buffered unless the burst shape is bad; enable and fatal are sampled on the
  // last beat only, so a write that straddles a change of ENABLE keeps all of its data
  assign head_last = (beat_r == head.len);
  assign need_block = !head_owns_r && !shape_bad && !(head_last && reject);
  assign w_ready = i_live && head_valid && !defer_r && (!need_block || block_ready) &&
      (!head_last || (tag_avail && i_room));
  assign beat_take = w_valid && w_ready;
  assign alloc_take = beat_take && need_block;
  assign store = beat_take && (head_owns_r || need_block) && !(head_last && reject);

  // A read held at the AR port was accepted first. A write to its page takes its last beat
  // but is accepted only after the read has left the hold, to keep acceptance order.
  assign hold_conflict = i_hold_valid && (i_hold_page == o_acc_req.page);
  assign defer_start = beat_take && head_last && hold_conflict && !reject;
  assign accept = (beat_take && head_last && !defer_start) ||
      (defer_r && !hold_conflict && tag_avail && i_room);
  assign o_defer_next = defer_start || (defer_r && !accept);
  assign o_last_waiting = head_last && (w_hold_valid_r || w_port_take) && !beat_take;
  assign o_read_conflict = (i_read_page == o_acc_req.page) || reject;
  assign base_cur = head_owns_r ? head_base_r : block_base;
  assign store_slot = base_cur | BUF_IDX_W'((start + beat_r[LINE_W-1:0]) & class_mask(size_class));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r      <= '0;
      head_owns_r <= 1'b0;
      defer_r     <= 1'b0;
    end else if (defer_start) begin
      head_owns_r <= 1'b1;
      defer_r     <= 1'b1;
    end else if (beat_take) begin
      beat_r <= head_last ? '0 : beat_r + 1'b1;
      head_owns_r <= !head_last && (head_owns_r || alloc_take);
    end else if (accept) begin
      beat_r      <= '0;
      head_owns_r <= 1'b0;
      defer_r     <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (alloc_take) begin
      head_base_r <= block_base;
    end
  end

  bic_ram_1r1w #(
      .WIDTH(STRB_W + DATA_W),
      .DEPTH(WBUF_BEATS)
  ) u_buffer (
      .i_clk  (i_clk),
      .i_re   (ram_read),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata),
      .i_we   (store),
      .i_waddr(store_slot),
      .i_wdata({w_beat.strb, w_beat.data}),
      .i_wmask('1)
  );

  // acceptance
  assign o_acc_valid  = accept;
  assign o_acc_reject = reject;

  // buffer blocks return after streaming, on an error completion, or on a late rejection
  always_comb begin
    free_valid[FREE_STREAM] = stream_done;
    free_base[FREE_STREAM]  = stream_base;
    free_class[FREE_STREAM] = stream_class;
    free_valid[FREE_CPL]    = i_cpl_valid && owns_r[i_cpl_tag];
    free_base[FREE_CPL]     = block_r[i_cpl_tag].base;
    free_class[FREE_CPL]    = block_r[i_cpl_tag].size_class;
    free_valid[FREE_REJECT] = accept && reject && head_owns_r;
    free_base[FREE_REJECT]  = head_base_r;
    free_class[FREE_REJECT] = size_class;
  end

  // write data toward the memory port
  bic_host_axi_stream u_stream (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_block       (block_r),
      .i_owns        (owns_r),
      .i_granted     (granted_r),
      .i_wgrant_valid(i_wgrant_valid),
      .i_wgrant_tag  (i_wgrant_tag),
      .i_next_valid  (i_next_write_valid),
      .i_next_tag    (i_next_write_tag),
      .o_ram_read    (ram_read),
      .o_ram_raddr   (ram_raddr),
      .i_ram_rdata   (ram_rdata),
      .o_done_valid  (stream_done),
      .o_done_tag    (stream_tag),
      .o_done_base   (stream_base),
      .o_done_class  (stream_class),
      .o_wd_valid    (o_wd_valid),
      .o_wd_data     (o_wd_data),
      .o_wd_strb     (o_wd_strb),
      .i_wd_ready    (i_wd_ready),
      .o_busy        (stream_busy)
  );

  // tag order per ID, and write responses among tags that are done
  // a memory response of a tag that is first of its ID competes in the cycle it arrives
  always_comb begin
    b_ready_vec = done_r;
    if (i_rsp_valid) begin
      b_ready_vec[i_rsp_tag] = 1'b1;
    end
  end

  bic_host_axi_order #(
      .TAGS(WRITE_TAGS),
      .ID_W(ID_W)
  ) u_order (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_tag_avail  (tag_avail),
      .o_new_tag    (new_tag),
      .i_accept     (accept),
      .i_accept_id  (head.id),
      .i_ready      (b_ready_vec),
      .o_pick_valid (b_valid),
      .o_pick_tag   (b_tag),
      .i_advance    (b_load),
      .i_advance_tag(b_tag),
      .i_start      (b_load),
      .i_start_tag  (b_tag),
      .i_release    (b_load),
      .i_release_tag(b_tag),
      .i_cold       (1'b0),
      .i_cold_tag   ('0),
      .o_cold_chain (cold_chain),
      .o_tag_id     (tag_id),
      .o_busy       (busy),
      .o_blocked    (blocked)
  );

  assign b_load   = b_valid && (!bvalid_r || i_host_bready);
  assign b_bypass = i_rsp_valid && (b_tag == i_rsp_tag);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bvalid_r <= 1'b0;
    end else begin
      if (b_load) begin
        bvalid_r <= 1'b1;
      end else if (i_host_bready) begin
        bvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_load) begin
      bid_r <= tag_id[b_tag];
      if (i_cfg.fatal) begin
        bresp_r <= AXI_RESP_SLVERR;
      end else if (b_bypass) begin
        bresp_r <= i_rsp_err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end else begin
        bresp_r <= resp_r[b_tag];
      end
    end
  end

  assign o_host_bvalid = bvalid_r;
  assign o_host_bid    = bid_r;
  assign o_host_bresp  = bresp_r;

  // tag flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r    <= '0;
      owns_r    <= '0;
      granted_r <= '0;
    end else begin
      if (i_cpl_valid) begin
        done_r[i_cpl_tag] <= 1'b1;
        owns_r[i_cpl_tag] <= 1'b0;
      end
      if (i_rsp_valid) begin
        done_r[i_rsp_tag] <= 1'b1;
      end
      if (stream_done) begin
        owns_r[stream_tag] <= 1'b0;
      end
      if (i_wgrant_valid) begin
        granted_r[i_wgrant_tag] <= 1'b1;
      end
      if (accept) begin
        done_r[new_tag]    <= reject;
        owns_r[new_tag]    <= !reject;
        granted_r[new_tag] <= 1'b0;
      end
    end
  end

  // tag fields
  always_ff @(posedge i_clk) begin
    if (i_cpl_valid) begin
      resp_r[i_cpl_tag] <= i_cpl_resp;
    end
    if (i_rsp_valid) begin
      resp_r[i_rsp_tag] <= i_rsp_err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    end
    if (accept) begin
      block_r[new_tag].base       <= base_cur;
      block_r[new_tag].size_class <= size_class;
      block_r[new_tag].len        <= head.len[LINE_W-1:0];
      resp_r[new_tag]             <= reject_resp;
    end
  end

  assign o_id_of_tag = tag_id[i_id_tag];
  assign o_idle = (busy == '0) && !defer_r && !bvalid_r && !stream_busy;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) buffer_empty |->
      (busy & owns_r) == '0 && !head_owns_r)
  else $error("bic_host_axi_wr: buffered write without a buffer block");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_host_bvalid && !i_host_bready |=>
      o_host_bvalid && $stable(
      {o_host_bid, o_host_bresp}
  ))
  else $error("bic_host_axi_wr: B changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) defer_r |-> head_valid && head_last &&
      head_owns_r && !beat_take)
  else $error("bic_host_axi_wr: deferred write lost its head");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_take |-> w_beat.last == head_last)
  else $error("bic_host_axi_wr: WLAST does not match AWLEN");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wgrant_valid |->
      busy[i_wgrant_tag] && owns_r[i_wgrant_tag] && !granted_r[i_wgrant_tag] &&
      !done_r[i_wgrant_tag])
  else $error("bic_host_axi_wr: grant for a tag without buffered data");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsp_valid |->
      busy[i_rsp_tag] && granted_r[i_rsp_tag] && !owns_r[i_rsp_tag] && !done_r[i_rsp_tag])
  else $error("bic_host_axi_wr: memory response for a tag not streamed");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cpl_valid |->
      busy[i_cpl_tag] && !granted_r[i_cpl_tag] && !done_r[i_cpl_tag])
  else $error("bic_host_axi_wr: completion of a tag not waiting for one");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_host_wready |-> head_valid &&
      !w_hold_valid_r)
  else $error("bic_host_axi_wr: W ready without a write to take it");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(aw_count) <= AW_DEPTH)
  else $error("bic_host_axi_wr: queue count beyond depth");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsp_valid && i_cpl_valid |->
      i_rsp_tag != i_cpl_tag)
  else $error("bic_host_axi_wr: two completions of one tag");
`endif

endmodule
