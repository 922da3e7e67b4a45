module bic_host_axi_rd
  import bic_pkg::*;
  import bic_host_pkg::*;
#(
    parameter int ID_W = 8
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  cfg_t                           i_cfg,
    input  logic                           i_live,
    input  logic                           i_room,
    input  logic                           i_host_arvalid,
    output logic                           o_host_arready,
    input  logic         [       ID_W-1:0] i_host_arid,
    input  logic         [HOST_ADDR_W-1:0] i_host_araddr,
    input  logic         [  AXI_LEN_W-1:0] i_host_arlen,
    input  logic         [ AXI_SIZE_W-1:0] i_host_arsize,
    input  logic         [AXI_BURST_W-1:0] i_host_arburst,
    output logic                           o_host_rvalid,
    input  logic                           i_host_rready,
    output logic         [       ID_W-1:0] o_host_rid,
    output logic         [     DATA_W-1:0] o_host_rdata,
    output logic         [ AXI_RESP_W-1:0] o_host_rresp,
    output logic                           o_host_rlast,
    output logic                           o_acc_valid,
    output host_req_t                      o_acc_req,
    output logic                           o_acc_reject,
    output err_rec_t                       o_acc_err,
    input  logic                           i_cpl_valid,
    input  logic         [     RTAG_W-1:0] i_cpl_tag,
    input  logic         [ AXI_RESP_W-1:0] i_cpl_resp,
    input  logic                           i_cold_valid,
    input  logic         [     RTAG_W-1:0] i_cold_tag,
    input  logic                           i_space_valid,
    input  logic         [     RTAG_W-1:0] i_space_tag,
    output logic                           o_space_ready,
    input  logic                           i_rd_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the source is decoded by the parent and the last flag is implied by the length
    input  mem_rd_info_t                   i_rd_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [     DATA_W-1:0] i_rd_data,
    input  logic         [     RTAG_W-1:0] i_id_tag,
    output logic         [       ID_W-1:0] o_id_of_tag,
    output logic                           o_idle
);

  localparam int OUT_DEPTH = 3;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef struct packed {
    logic [BUF_IDX_W-1:0]     base;
    logic [BLOCK_CLASS_W-1:0] size_class;
    logic [LINE_W-1:0]        start;
    logic [AXI_LEN_W-1:0]     len;
    logic                     owns;
  } tag_info_t;

  typedef struct packed {
    logic [RTAG_W-1:0]     tag;
    logic [ID_W-1:0]       id;
    tag_info_t             info;
    logic                  nodata;
    logic [AXI_RESP_W-1:0] resp;
  } burst_t;

  typedef struct packed {
    logic [DATA_W-1:0]     data;
    logic [ID_W-1:0]       id;
    logic [AXI_RESP_W-1:0] resp;
    logic                  last;
  } beat_t;

  // tag table
  logic      [    READ_TAGS-1:0] busy;
  logic      [    READ_TAGS-1:0] blocked;
  logic      [    READ_TAGS-1:0] nodata_r;
  logic      [    READ_TAGS-1:0] arrived_r;
  logic      [    READ_TAGS-1:0] started_r;
  tag_info_t                     info_r        [READ_TAGS];
  logic      [         ID_W-1:0] tag_id        [READ_TAGS];
  logic      [   AXI_RESP_W-1:0] resp_r        [READ_TAGS];

  // acceptance
  /* verilator lint_off UNUSEDSIGNAL */
  // used by assertions only
  logic                          shape_bad;
  logic                          buffer_empty;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          reject;
  logic      [   AXI_RESP_W-1:0] reject_resp;
  logic      [       LINE_W-1:0] start;
  logic      [BLOCK_CLASS_W-1:0] size_class;
  logic                          tag_avail;
  logic      [       RTAG_W-1:0] new_tag;
  logic                          block_ready;
  logic      [    BUF_IDX_W-1:0] block_base;
  logic                          accept;
  logic                          alloc_take;
  logic                          cold_chain;
  logic                          give_back;
  logic                          late_valid;
  logic                          late_grant;
  logic      [    BUF_IDX_W-1:0] late_base;

  // response engine
  logic                          act_valid_r;
  burst_t                        act_r;
  logic      [    AXI_LEN_W-1:0] act_pos_r;
  logic                          sel_valid_r;
  burst_t                        sel_r;
  burst_t                        held;
  logic      [    AXI_LEN_W-1:0] held_pos;
  logic                          held_live;
  logic      [       LINE_W-1:0] held_beat;
  logic      [    BUF_IDX_W-1:0] held_slot;
  logic                          held_in_ram;
  logic                          held_hit;
  logic      [       RTAG_W-1:0] rd_tag;
  logic                          rd_cold;
  logic                          rd_write;
  logic                          cold_end;
  burst_t                        arrival;
  logic                          arrival_first;
  logic                          take_sel;
  logic                          start_bypass;
  logic                          issue_gen;
  logic                          issue_ram;
  logic                          issue_bypass;
  logic                          issue;
  burst_t                        cur;
  logic                          last;
  logic                          done;
  logic      [    READ_TAGS-1:0] ready_vec;
  logic                          pick_valid;
  logic      [       RTAG_W-1:0] pick_tag;

  // read buffer
  logic      [   RBUF_BEATS-1:0] slot_valid_r;
  logic      [   RBUF_BEATS-1:0] slot_err_r;
  logic      [    BUF_IDX_W-1:0] write_slot;
  logic      [   RBUF_BEATS-1:0] clear_mask;
  logic      [   RBUF_BEATS-1:0] set_mask;
  logic      [       DATA_W-1:0] ram_rdata;
  logic      [       DATA_W-1:0] rd_data;

  // output queue
  logic                          land_r;
  logic      [         ID_W-1:0] land_id_r;
  logic      [   AXI_RESP_W-1:0] land_resp_r;
  logic                          land_last_r;
  logic                          out_push;
  beat_t                         out_beat;
  logic                          out_ready;
  logic                          out_valid;
  beat_t                         out_head;
  logic      [  OUT_COUNT_W-1:0] out_count;
  logic                          can_push;
  logic                          can_read;

  function automatic burst_t tag_burst(input logic [RTAG_W-1:0] tag);
    tag_burst.tag    = tag;
    tag_burst.id     = tag_id[tag];
    tag_burst.info   = info_r[tag];
    tag_burst.nodata = nodata_r[tag];
    tag_burst.resp   = resp_r[tag];
  endfunction

  // request checks
  bic_host_axi_check u_check (
      .i_cfg      (i_cfg),
      .i_tag      ({1'b0, new_tag}),
      .i_id       (ERR_ID_W'(i_host_arid)),
      .i_addr     (i_host_araddr),
      .i_len      (i_host_arlen),
      .i_size     (i_host_arsize),
      .i_burst    (i_host_arburst),
      .o_shape_bad(shape_bad),
      .o_reject   (reject),
      .o_resp     (reject_resp),
      .o_start    (start),
      .o_class    (size_class),
      .o_req      (o_acc_req),
      .o_err      (o_acc_err)
  );

  // A cold read that only cold reads of its ID are ahead of gives its block back, and takes
  // one again when the cold unit starts it, from the reserve if nothing else is free.
  assign give_back = i_cold_valid && cold_chain &&
      32'(info_r[i_cold_tag].size_class) <= RESERVE_CLASS;
  assign late_valid = i_space_valid && !info_r[i_space_tag].owns;
  assign o_space_ready = info_r[i_space_tag].owns || late_grant;

  bic_host_axi_alloc #(
      .FREES  (2),
      .RESERVE(1'b1)
  ) u_alloc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_request   (i_host_arvalid && !reject),
      .i_class     (size_class),
      .o_ready     (block_ready),
      .o_base      (block_base),
      .i_alloc     (alloc_take),
      .i_late_valid(late_valid),
      .i_late_class(info_r[i_space_tag].size_class),
      .o_late_grant(late_grant),
      .o_late_base (late_base),
      .i_free_valid({give_back, done && cur.info.owns}),
      .i_free_base ({info_r[i_cold_tag].base, cur.info.base}),
      .i_free_class({info_r[i_cold_tag].size_class, cur.info.size_class}),
      .o_empty     (buffer_empty)
  );

  // acceptance
  assign o_host_arready = i_live && tag_avail && i_room && (reject || block_ready);
  assign accept = i_host_arvalid && o_host_arready;
  assign alloc_take = accept && !reject;

  assign o_acc_valid = accept;
  assign o_acc_reject = reject;

  // broadcast beat from memory
  assign rd_tag = i_rd_info.ctx[RTAG_W-1:0];
  assign arrival = tag_burst(rd_tag);
  assign arrival_first = i_rd_valid && !rd_cold &&
      (i_rd_info.beat == AXI_LEN_W'(arrival.info.start));

  // a cold read starts only once its end marker has passed every line into the buffer
  assign rd_cold = i_rd_info.ctx[COLD_CTX_BIT];
  assign cold_end = i_rd_valid && rd_cold && i_rd_info.last;
  assign rd_write = i_rd_valid && !cold_end;
  assign write_slot = arrival.info.base | BUF_IDX_W'(i_rd_info.beat[LINE_W-1:0]);

  // burst in progress, else the selected one
  assign held_live = act_valid_r || sel_valid_r;
  assign held = act_valid_r ? act_r : sel_r;
  assign held_pos = act_valid_r ? act_pos_r : '0;
  assign held_beat = (held.info.start + held_pos[LINE_W-1:0]) & class_mask(held.info.size_class);
  assign held_slot = held.info.base | BUF_IDX_W'(held_beat);
  assign held_in_ram = slot_valid_r[held_slot];
  assign held_hit = i_rd_valid && !rd_cold && (rd_tag == held.tag) &&
      (i_rd_info.beat == AXI_LEN_W'(held_beat));

  assign can_push = !land_r && out_ready;
  assign can_read = (32'(out_count) + 32'(land_r)) < OUT_DEPTH;

  // a hot burst may start on the cycle its first beat is broadcast
  assign take_sel = !act_valid_r && sel_valid_r;
  assign start_bypass = !held_live && arrival_first && busy[rd_tag] && !blocked[rd_tag] &&
      !started_r[rd_tag] && !nodata_r[rd_tag] && can_push;

  assign issue_gen = held_live && held.nodata && can_push;
  assign issue_ram = held_live && !held.nodata && held_in_ram && can_read;
  assign issue_bypass = start_bypass ||
      (held_live && !held.nodata && !held_in_ram && held_hit && can_push);
  assign issue = issue_gen || issue_ram || issue_bypass;

  assign cur = start_bypass ? arrival : held;
  assign last = (held_pos == cur.info.len);
  assign done = issue && last;

  // tag order per ID, and the next burst among tags whose first beat can go
  always_comb begin
    ready_vec = ~started_r & (nodata_r | arrived_r);
    if (take_sel) begin
      ready_vec[sel_r.tag] = 1'b0;
    end
  end

  bic_host_axi_order #(
      .TAGS(READ_TAGS),
      .ID_W(ID_W)
  ) u_order (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_tag_avail  (tag_avail),
      .o_new_tag    (new_tag),
      .i_accept     (accept),
      .i_accept_id  (i_host_arid),
      .i_ready      (ready_vec),
      .o_pick_valid (pick_valid),
      .o_pick_tag   (pick_tag),
      .i_advance    (take_sel),
      .i_advance_tag(sel_r.tag),
      .i_start      (take_sel || start_bypass),
      .i_start_tag  (cur.tag),
      .i_release    (done),
      .i_release_tag(cur.tag),
      .i_cold       (i_cold_valid),
      .i_cold_tag   (i_cold_tag),
      .o_cold_chain (cold_chain),
      .o_tag_id     (tag_id),
      .o_busy       (busy),
      .o_blocked    (blocked)
  );

  // engine state
  // sel_r loads only a picked tag. An idle pick names a tag that may never have been
  // accepted, and its unwritten fields reach done and the buffer frees in the netlist.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_valid_r <= 1'b0;
      act_pos_r   <= '0;
      sel_valid_r <= 1'b0;
      sel_r       <= '0;
    end else begin
      if (!act_valid_r && (take_sel || start_bypass)) begin
        act_valid_r <= !done;
        act_pos_r   <= issue ? AXI_LEN_W'(1) : '0;
      end else if (act_valid_r && issue) begin
        act_valid_r <= !last;
        act_pos_r   <= act_pos_r + 1'b1;
      end
      sel_valid_r <= pick_valid;
      if (pick_valid) begin
        sel_r <= tag_burst(pick_tag);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!act_valid_r) begin
      act_r <= cur;
    end
  end

  // tag flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nodata_r  <= '0;
      arrived_r <= '0;
      started_r <= '0;
    end else begin
      if (i_cpl_valid) begin
        nodata_r[i_cpl_tag] <= 1'b1;
      end
      if (arrival_first || (cold_end && !i_rd_info.err)) begin
        arrived_r[rd_tag] <= 1'b1;
      end
      if (cold_end && i_rd_info.err) begin
        nodata_r[rd_tag] <= 1'b1;
      end
      if (take_sel || start_bypass) begin
        started_r[cur.tag] <= 1'b1;
      end
      if (accept) begin
        nodata_r[new_tag]  <= reject;
        arrived_r[new_tag] <= 1'b0;
        started_r[new_tag] <= 1'b0;
      end
    end
  end

  // tag fields
  always_ff @(posedge i_clk) begin
    if (i_cpl_valid) begin
      resp_r[i_cpl_tag] <= i_cpl_resp;
    end
    if (cold_end && i_rd_info.err) begin
      resp_r[rd_tag] <= AXI_RESP_SLVERR;
    end
    if (give_back) begin
      info_r[i_cold_tag].owns <= 1'b0;
    end
    if (late_grant) begin
      info_r[i_space_tag].base <= late_base;
      info_r[i_space_tag].owns <= 1'b1;
    end
    if (accept) begin
      info_r[new_tag].base       <= reject ? '0 : block_base;
      info_r[new_tag].size_class <= size_class;
      info_r[new_tag].start      <= start;
      info_r[new_tag].len        <= i_host_arlen;
      info_r[new_tag].owns       <= !reject;
      resp_r[new_tag]            <= reject_resp;
    end
  end

  // read buffer, every slot of a block is cleared when its burst ends
  // a last beat that leaves through the bypass is written and cleared in one cycle
  assign clear_mask = (done && cur.info.owns) ? block_mask(cur.info.base, cur.info.size_class) : '0;

  always_comb begin
    set_mask = '0;
    set_mask[write_slot] = rd_write;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
    end else begin
      slot_valid_r <= (slot_valid_r | set_mask) & ~clear_mask;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_write) begin
      slot_err_r[write_slot] <= i_rd_info.err;
    end
  end

  // a beat with an error response carries zero data
  assign rd_data = i_rd_info.err ? '0 : i_rd_data;

  bic_ram_1r1w #(
      .WIDTH       (DATA_W),
      .DEPTH       (RBUF_BEATS),
      .FALL_CAPTURE(RAM_CAPTURE_WRITE)
  ) u_buffer (
      .i_clk  (i_clk),
      .i_re   (issue_ram),
      .i_raddr(held_slot),
      .o_rdata(ram_rdata),
      .i_we   (rd_write),
      .i_waddr(write_slot),
      .i_wdata(rd_data),
      .i_wmask('1)
  );

  // beat read from the buffer lands a cycle later
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      land_r <= 1'b0;
    end else begin
      land_r <= issue_ram;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_ram) begin
      land_id_r   <= held.id;
      land_resp_r <= slot_err_r[held_slot] ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      land_last_r <= last;
    end
  end

  // output queue, its head drives R
  always_comb begin
    out_beat.data = '0;
    out_beat.id   = cur.id;
    out_beat.resp = cur.resp;
    out_beat.last = last;
    if (land_r) begin
      out_beat.data = ram_rdata;
      out_beat.id   = land_id_r;
      out_beat.resp = land_resp_r;
      out_beat.last = land_last_r;
    end else if (issue_bypass) begin
      out_beat.data = rd_data;
      out_beat.resp = i_rd_info.err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    end

    // in the fatal state every beat queued from now on is an error
    if (i_cfg.fatal) begin
      out_beat.data = '0;
      out_beat.resp = AXI_RESP_SLVERR;
    end
  end

  assign out_push = land_r || issue_bypass || issue_gen;

  bic_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(out_push),
      .o_ready(out_ready),
      .i_data (out_beat),
      .o_valid(out_valid),
      .i_ready(i_host_rready),
      .o_data (out_head),
      .o_count(out_count)
  );

  assign o_id_of_tag = tag_id[i_id_tag];
  assign o_host_rvalid = out_valid;
  assign o_host_rid    = out_head.id;
  assign o_host_rdata  = out_head.data;
  assign o_host_rresp  = out_head.resp;
  // the queue storage has no reset, so last is held low while no beat is valid
  assign o_host_rlast  = out_valid && out_head.last;

  assign o_idle = (busy == '0) && !land_r && !out_valid;

`ifndef SYNTHESIS
  logic in_burst_r;
  logic [ID_W-1:0] burst_id_r;
  logic push_open_r;
  logic [RTAG_W-1:0] push_tag_r;
  logic ram_hole;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_burst_r  <= 1'b0;
      push_open_r <= 1'b0;
    end else begin
      if (o_host_rvalid && i_host_rready) begin
        in_burst_r <= !o_host_rlast;
        burst_id_r <= o_host_rid;
      end
      if (issue) begin
        push_open_r <= !last;
        push_tag_r  <= cur.tag;
      end
    end
  end

  assign ram_hole = buffer_empty && (slot_valid_r != '0);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) shape_bad |-> reject)
  else $error("bic_host_axi_rd: bad burst shape not rejected");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue && push_open_r |->
      cur.tag == push_tag_r)
  else $error("bic_host_axi_rd: bursts interleaved");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_host_rvalid && in_burst_r |-> o_host_rid == burst_id_r)
  else $error("bic_host_axi_rd: R interleaved");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_host_rvalid && !i_host_rready |=>
      o_host_rvalid && $stable(
      {o_host_rid, o_host_rdata, o_host_rresp, o_host_rlast}
  ))
  else $error("bic_host_axi_rd: R changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_host_rvalid && o_host_rresp != AXI_RESP_OKAY |-> o_host_rdata == '0)
  else $error("bic_host_axi_rd: error beat with nonzero data");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_push |-> out_ready)
  else $error("bic_host_axi_rd: output queue overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |->
      busy[rd_tag] && arrival.info.owns && !nodata_r[rd_tag] && !(rd_cold && arrived_r[rd_tag]) &&
      i_rd_info.ctx[COLD_CTX_BIT-1:RTAG_W] == '0 && i_rd_info.src == SRC_W'(RD_SRC_HOST) &&
      i_rd_info.beat <= AXI_LEN_W'(class_mask(
      arrival.info.size_class
  )) && i_rd_info.beat <= arrival.info.len && (cold_end || !slot_valid_r[write_slot]))
  else $error("bic_host_axi_rd: read data outside its tag's block");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid && !rd_cold |->
      i_rd_info.last == (i_rd_info.beat == arrival.info.len))
  else $error("bic_host_axi_rd: last beat flag out of step with the burst length");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid && rd_cold && !cold_end |->
      !i_rd_info.err)
  else $error("bic_host_axi_rd: decoded line with an error flag");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_host_rvalid |-> !o_host_rlast)
  else $error("bic_host_axi_rd: last flag without a beat");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cpl_valid |->
      busy[i_cpl_tag] && !nodata_r[i_cpl_tag] && !arrived_r[i_cpl_tag])
  else $error("bic_host_axi_rd: completion of a tag not waiting for one");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_valid |-> busy[pick_tag])
  else $error("bic_host_axi_rd: burst picked for a tag that is not in use");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !ram_hole)
  else $error("bic_host_axi_rd: buffer slot valid outside any block");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cold_valid |->
      busy[i_cold_tag] && info_r[i_cold_tag].owns && !arrived_r[i_cold_tag] && !nodata_r[i_cold_tag])
  else $error("bic_host_axi_rd: cold decision for a tag without its block");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) give_back |-> (block_mask(
      info_r[i_cold_tag].base, info_r[i_cold_tag].size_class
  ) & slot_valid_r) == '0)
  else $error("bic_host_axi_rd: block given back with data in it");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_space_valid |->
      busy[i_space_tag] && !arrived_r[i_space_tag] && !started_r[i_space_tag])
  else $error("bic_host_axi_rd: buffer space asked for a tag that is not a waiting cold read");
`endif

endmodule
