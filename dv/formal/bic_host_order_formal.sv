module bic_host_order_formal
  import bic_pkg::*;
#(
    parameter int ID_W = 1,
    parameter int OUTSTANDING = 3
) (
    input logic            i_clk,
    input logic            i_rst_n,
    // host choices
    input logic            i_ar_want,
    input logic [ID_W-1:0] i_ar_id,
    input logic [     1:0] i_ar_key,
    input logic [     1:0] i_ar_line,
    input logic            i_ar_outside,
    input logic            i_ar_narrow,
    input logic            i_ar_fixed,
    input logic            i_r_ready,
    input logic            i_aw_want,
    input logic [ID_W-1:0] i_aw_id,
    input logic [     1:0] i_aw_key,
    input logic [     1:0] i_aw_len,
    input logic [     1:0] i_aw_line,
    input logic            i_aw_outside,
    input logic            i_aw_narrow,
    input logic            i_w_want,
    input logic            i_b_ready,
    // pipeline and memory choices
    input logic            i_iq_ready,
    input logic            i_cpl_want,
    input logic            i_cpl_write,
    input logic [     1:0] i_cpl_pick,
    input logic [     1:0] i_cpl_resp,
    input logic            i_rd_want,
    input logic [     1:0] i_rd_pick,
    input logic            i_grant_want,
    input logic [     1:0] i_grant_pick,
    input logic            i_next_want,
    input logic [     1:0] i_next_pick,
    input logic            i_wd_ready,
    input logic            i_wrsp_want,
    input logic [     1:0] i_wrsp_pick,
    input logic            i_wrsp_err
);

  localparam int KEYS = 4;
  localparam int TAG_SLOTS = 4;
  localparam int IDS = 1 << ID_W;
  localparam int QUEUE_W = $clog2(OUTSTANDING + 1);
  localparam int HOST_PAGES = 8;
  localparam logic [1:0] MODE_NONE = 2'd0;
  localparam logic [1:0] MODE_MEM = 2'd1;
  localparam logic [1:0] MODE_CPL = 2'd2;

  typedef struct packed {
    logic [ID_W-1:0] id;
    logic [1:0]      key;
    logic [1:0]      len;
    logic [1:0]      line;
    logic            outside;
    logic            narrow;
    logic            fixed;
  } host_cmd_t;

  cfg_t                           cfg;

  // host port
  logic                           arvalid;
  logic                           arready;
  logic         [HOST_ADDR_W-1:0] araddr;
  logic                           rvalid;
  logic         [       ID_W-1:0] rid;
  logic         [     DATA_W-1:0] rdata;
  logic         [ AXI_RESP_W-1:0] rresp;
  logic                           rlast;
  logic                           awvalid;
  logic                           awready;
  logic         [HOST_ADDR_W-1:0] awaddr;
  logic                           wvalid;
  logic                           wready;
  logic                           wlast;
  logic                           bvalid;
  logic         [       ID_W-1:0] bid;
  logic         [ AXI_RESP_W-1:0] bresp;

  // pipeline and memory side
  logic                           iq_valid;
  host_req_t                      iq;
  logic                           cpl_valid;
  logic         [      TAG_W-1:0] cpl_tag;
  logic                           grant_valid;
  logic         [      TAG_W-1:0] grant_tag;
  logic                           wd_valid;
  logic                           rd_valid;
  mem_rd_info_t                   rd_info;
  logic         [     DATA_W-1:0] rd_data;
  logic                           wrsp_valid;
  mem_wr_rsp_t                    wrsp;
  /* verilator lint_off UNUSEDSIGNAL */
  // data toward memory, errors and status are not part of the properties
  logic         [     DATA_W-1:0] wd_data;
  logic         [     STRB_W-1:0] wd_strb;
  logic                           idle;
  logic                           err_valid;
  err_rec_t                       err;
  logic         [      STATS-1:0] stat;
  logic         [       ID_W-1:0] id_of_tag;
  logic                           space_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // host state
  logic                           ar_hold_r;
  host_cmd_t                      ar_held_r;
  host_cmd_t                      ar_cmd;
  logic                           aw_hold_r;
  host_cmd_t                      aw_held_r;
  host_cmd_t                      aw_cmd;
  logic         [            1:0] w_len_r           [OUTSTANDING];
  logic         [    QUEUE_W-1:0] w_count_r;
  logic         [            1:0] w_beat_r;
  logic         [       KEYS-1:0] r_busy_r;
  logic         [       KEYS-1:0] w_busy_r;
  logic         [    QUEUE_W-1:0] r_outstanding;
  logic         [    QUEUE_W-1:0] w_outstanding;

  // expected order, one queue of keys per ID and direction
  logic         [            1:0] rq_r              [        IDS] [OUTSTANDING];
  logic         [    QUEUE_W-1:0] rq_count_r        [        IDS];
  logic         [            1:0] bq_r              [        IDS] [OUTSTANDING];
  logic         [    QUEUE_W-1:0] bq_count_r        [        IDS];
  logic         [            1:0] r_beat_r          [        IDS];

  // what happened to each request, by key
  logic         [       KEYS-1:0] r_reject_r;
  logic         [ AXI_RESP_W-1:0] r_reject_resp_r   [       KEYS];
  logic         [            1:0] r_mode_r          [       KEYS];
  logic         [ AXI_RESP_W-1:0] r_cpl_resp_r      [       KEYS];
  logic         [            2:0] r_arrived_r       [       KEYS];
  logic         [       KEYS-1:0] w_reject_r;
  logic         [       KEYS-1:0] w_done_r;
  logic         [ AXI_RESP_W-1:0] w_resp_r          [       KEYS];

  // pipeline side, by tag
  logic         [  TAG_SLOTS-1:0] rt_valid_r;
  logic         [            1:0] rt_key_r          [  TAG_SLOTS];
  logic         [            1:0] rt_len_r          [  TAG_SLOTS];
  logic         [            2:0] rt_sent_r         [  TAG_SLOTS];
  logic         [  TAG_SLOTS-1:0] wt_valid_r;
  logic         [  TAG_SLOTS-1:0] wt_granted_r;
  logic         [  TAG_SLOTS-1:0] wt_streamed_r;
  logic         [            1:0] wt_key_r          [  TAG_SLOTS];
  logic         [            1:0] wt_len_r          [  TAG_SLOTS];
  logic         [            1:0] gq_r              [OUTSTANDING];
  logic         [    QUEUE_W-1:0] gq_count_r;
  logic         [            1:0] wd_beat_r;

  // a younger request of an ID served before the older one
  logic                           r_younger_first_r;
  logic                           b_younger_first_r;

  // R burst in progress
  logic                           r_open_r;
  logic         [       ID_W-1:0] r_open_id_r;

  logic                           ar_take;
  logic                           aw_take;
  logic                           w_take;
  logic                           r_take;
  logic                           b_take;
  logic                           iq_take;
  logic                           wd_take;
  logic         [            1:0] wd_tag;
  logic                           wd_last;
  logic                           wd_pop;
  logic                           wd_push;
  logic         [            1:0] iq_slot;
  logic                           iq_slot_ok;
  logic                           cpl_read_ok;
  logic                           cpl_write_ok;
  logic                           rd_ok;
  logic                           grant_ok;
  logic                           wrsp_ok;
  logic         [            1:0] r_key;
  logic         [            2:0] r_beat;
  logic                           r_expected;
  logic         [            1:0] b_key;
  logic                           b_expected;
  logic         [    QUEUE_W-1:0] r_depth;
  logic         [    QUEUE_W-1:0] b_depth;

  function automatic logic [HOST_ADDR_W-1:0] cmd_addr(input logic outside, input logic [1:0] key,
                                                      input logic [1:0] line);
    logic [PAGE_W-1:0] page;
    page = PAGE_W'({outside, 1'b0, key});
    return {page, LINE_W'(line), LINE_OFS_W'(0)};
  endfunction

  function automatic logic [AXI_RESP_W-1:0] reject_resp(input logic narrow, input logic fixed,
                                                        input logic outside);
    if (narrow || fixed) begin
      return AXI_RESP_SLVERR;
    end
    return outside ? AXI_RESP_DECERR : AXI_RESP_OKAY;
  endfunction

  function automatic logic [DATA_W-1:0] token(input logic [1:0] key, input logic [2:0] beat);
    return DATA_W'({1'b1, key, beat});
  endfunction

  always_comb begin
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.host_pages = PAGE_CNT_W'(HOST_PAGES);
  end

  // host requests, held until taken, each with a key that no outstanding request of its
  // direction uses, so that a response names its request
  always_comb begin
    r_outstanding = '0;
    w_outstanding = '0;
    for (int k = 0; k < KEYS; k++) begin
      r_outstanding = r_outstanding + QUEUE_W'(r_busy_r[k]);
      w_outstanding = w_outstanding + QUEUE_W'(w_busy_r[k]);
    end
    ar_cmd.id = i_ar_id;
    ar_cmd.key = i_ar_key;
    ar_cmd.len = i_ar_key;
    ar_cmd.line = i_ar_line;
    ar_cmd.outside = i_ar_outside;
    ar_cmd.narrow = i_ar_narrow;
    ar_cmd.fixed = i_ar_fixed;
    if (ar_hold_r) begin
      ar_cmd = ar_held_r;
    end
    aw_cmd.id = i_aw_id;
    aw_cmd.key = i_aw_key;
    aw_cmd.len = i_aw_len;
    aw_cmd.line = i_aw_line;
    aw_cmd.outside = i_aw_outside;
    aw_cmd.narrow = i_aw_narrow;
    aw_cmd.fixed = 1'b0;
    if (aw_hold_r) begin
      aw_cmd = aw_held_r;
    end
  end

  assign arvalid = ar_hold_r ||
      (i_ar_want && !r_busy_r[i_ar_key] && 32'(r_outstanding) < OUTSTANDING);
  assign araddr = cmd_addr(ar_cmd.outside, ar_cmd.key, ar_cmd.line);
  assign ar_take = arvalid && arready;

  assign awvalid = aw_hold_r ||
      (i_aw_want && !w_busy_r[i_aw_key] && 32'(w_outstanding) < OUTSTANDING);
  assign awaddr = cmd_addr(aw_cmd.outside, aw_cmd.key, aw_cmd.line);
  assign aw_take = awvalid && awready;

  // write data follows the address order
  assign wvalid = i_w_want && (w_count_r != '0);
  assign wlast = (w_beat_r == w_len_r[0]);
  assign w_take = wvalid && wready;

  assign r_take = rvalid && i_r_ready;
  assign b_take = bvalid && i_b_ready;

  bic_host_axi #(
      .ID_W(ID_W)
  ) u_host_axi (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (cfg),
      .i_host_awvalid    (awvalid),
      .o_host_awready    (awready),
      .i_host_awid       (aw_cmd.id),
      .i_host_awaddr     (awaddr),
      .i_host_awlen      (AXI_LEN_W'(aw_cmd.len)),
      .i_host_awsize     (aw_cmd.narrow ? 3'd5 : AXI_SIZE_FULL),
      .i_host_awburst    (AXI_BURST_INCR),
      .i_host_wvalid     (wvalid),
      .o_host_wready     (wready),
      .i_host_wdata      ('0),
      .i_host_wstrb      ('1),
      .i_host_wlast      (wlast),
      .o_host_bvalid     (bvalid),
      .i_host_bready     (i_b_ready),
      .o_host_bid        (bid),
      .o_host_bresp      (bresp),
      .i_host_arvalid    (arvalid),
      .o_host_arready    (arready),
      .i_host_arid       (ar_cmd.id),
      .i_host_araddr     (araddr),
      .i_host_arlen      (AXI_LEN_W'(ar_cmd.len)),
      .i_host_arsize     (ar_cmd.narrow ? 3'd5 : AXI_SIZE_FULL),
      .i_host_arburst    (ar_cmd.fixed ? AXI_BURST_FIXED : AXI_BURST_INCR),
      .o_host_rvalid     (rvalid),
      .i_host_rready     (i_r_ready),
      .o_host_rid        (rid),
      .o_host_rdata      (rdata),
      .o_host_rresp      (rresp),
      .o_host_rlast      (rlast),
      .i_id_tag          ('0),
      .o_id_of_tag       (id_of_tag),
      .o_iq_valid        (iq_valid),
      .o_iq              (iq),
      .i_iq_ready        (i_iq_ready),
      .i_cpl_valid       (cpl_valid),
      .i_cpl_tag         (cpl_tag),
      .i_cpl_zero        (cpl_valid && !i_cpl_write && i_cpl_resp == AXI_RESP_OKAY),
      .i_cpl_resp        (i_cpl_resp),
      // the pipeline model serves every read from memory, so no read is cold
      .i_cold_valid      (1'b0),
      .i_cold_tag        ('0),
      .i_space_valid     (1'b0),
      .i_space_tag       ('0),
      .o_space_ready     (space_ready),
      .i_wgrant_valid    (grant_valid),
      .i_wgrant_tag      (grant_tag),
      .i_next_write_valid(i_next_want),
      .i_next_write_tag  ({1'b1, (TAG_W - 3)'(0), i_next_pick}),
      .o_wd_valid        (wd_valid),
      .o_wd_data         (wd_data),
      .o_wd_strb         (wd_strb),
      .i_wd_ready        (i_wd_ready),
      .i_rd_valid        (rd_valid),
      .i_rd_info         (rd_info),
      .i_rd_data         (rd_data),
      .i_wr_rsp_valid    (wrsp_valid),
      .i_wr_rsp          (wrsp),
      .o_idle            (idle),
      .o_err_valid       (err_valid),
      .o_err             (err),
      .o_stat            (stat)
  );

  // pipeline model: completions, memory read data, write grants and write responses
  assign iq_take = iq_valid && i_iq_ready;
  assign iq_slot = iq.tag[1:0];
  assign iq_slot_ok = (iq.tag[TAG_W-2:2] == '0);

  assign cpl_read_ok = !i_cpl_write && rt_valid_r[i_cpl_pick] && rt_sent_r[i_cpl_pick] == '0;
  assign cpl_write_ok = i_cpl_write && wt_valid_r[i_cpl_pick] && !wt_granted_r[i_cpl_pick];
  assign cpl_valid = i_cpl_want && (cpl_read_ok || cpl_write_ok) && i_cpl_resp != 2'd1;
  assign cpl_tag = {i_cpl_write, (TAG_W - 3)'(0), i_cpl_pick};

  assign rd_ok = rt_valid_r[i_rd_pick] && !(cpl_valid && !i_cpl_write && i_cpl_pick == i_rd_pick);
  assign rd_valid = i_rd_want && rd_ok;

  always_comb begin
    rd_info = '0;
    rd_info.src = SRC_W'(RD_SRC_HOST);
    rd_info.ctx = CTX_W'(i_rd_pick);
    rd_info.beat = AXI_LEN_W'(rt_sent_r[i_rd_pick]);
    rd_info.last = (rt_sent_r[i_rd_pick] == 3'(rt_len_r[i_rd_pick]));
  end

  assign rd_data = token(rt_key_r[i_rd_pick], rt_sent_r[i_rd_pick]);

  assign grant_ok = wt_valid_r[i_grant_pick] && !wt_granted_r[i_grant_pick] &&
      !(cpl_valid && i_cpl_write && i_cpl_pick == i_grant_pick);
  assign grant_valid = i_grant_want && grant_ok;
  assign grant_tag = {1'b1, (TAG_W - 3)'(0), i_grant_pick};

  // the first beat of a grant may be taken in the grant cycle, before the grant is queued
  assign wd_take = wd_valid && i_wd_ready;
  assign wd_tag = (gq_count_r != '0) ? gq_r[0] : i_grant_pick;
  assign wd_last = wd_take && (wd_beat_r == wt_len_r[wd_tag]);
  assign wd_pop = wd_last && (gq_count_r != '0);
  assign wd_push = grant_valid && !(wd_last && gq_count_r == '0);

  assign wrsp_ok = wt_streamed_r[i_wrsp_pick];
  assign wrsp_valid = i_wrsp_want && wrsp_ok;

  always_comb begin
    wrsp = '0;
    wrsp.src = SRC_W'(WR_SRC_HOST);
    wrsp.ctx = CTX_W'({1'b1, (TAG_W - 3)'(0), i_wrsp_pick});
    wrsp.err = i_wrsp_err;
  end

  // expected response of the oldest request of an ID
  always_comb begin
    r_depth = rq_count_r[rid];
    b_depth = bq_count_r[bid];
    r_key = rq_r[rid][0];
    r_beat = {1'b0, r_beat_r[rid]};
    r_expected = (rq_count_r[rid] != '0) && (rlast == (r_beat == 3'(r_key)));
    if (r_reject_r[r_key] || r_mode_r[r_key] == MODE_CPL) begin
      r_expected = r_expected && rdata == '0;
    end
    if (r_reject_r[r_key]) begin
      r_expected = r_expected && rresp == r_reject_resp_r[r_key];
    end else if (r_mode_r[r_key] == MODE_CPL) begin
      r_expected = r_expected && rresp == r_cpl_resp_r[r_key];
    end else if (r_mode_r[r_key] == MODE_MEM) begin
      r_expected = r_expected && r_beat < r_arrived_r[r_key] && rresp == AXI_RESP_OKAY;
    end else begin
      r_expected = 1'b0;
    end
    b_key = bq_r[bid][0];
    b_expected = (bq_count_r[bid] != '0) && (w_reject_r[b_key] || w_done_r[b_key]) &&
        bresp == w_resp_r[b_key];
  end

  // host side bookkeeping
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_hold_r <= 1'b0;
      aw_hold_r <= 1'b0;
      w_count_r <= '0;
      w_beat_r  <= '0;
      r_busy_r  <= '0;
      w_busy_r  <= '0;
      r_open_r  <= 1'b0;
      for (int id = 0; id < IDS; id++) begin
        rq_count_r[id] <= '0;
        bq_count_r[id] <= '0;
        r_beat_r[id]   <= '0;
      end
    end else begin
      ar_hold_r <= arvalid && !arready;
      aw_hold_r <= awvalid && !awready;

      if (w_take) begin
        w_beat_r <= wlast ? '0 : w_beat_r + 1'b1;
        if (wlast) begin
          for (int i = 0; i + 1 < OUTSTANDING; i++) begin
            w_len_r[i] <= w_len_r[i+1];
          end
        end
      end
      if (aw_take) begin
        w_len_r[32'(w_count_r)-32'(w_take&&wlast)] <= aw_cmd.len;
      end
      w_count_r <= w_count_r + QUEUE_W'(aw_take) - QUEUE_W'(w_take && wlast);

      if (ar_take) begin
        r_busy_r[ar_cmd.key] <= 1'b1;
      end
      if (r_take && rlast) begin
        r_busy_r[r_key] <= 1'b0;
      end
      if (aw_take) begin
        w_busy_r[aw_cmd.key] <= 1'b1;
      end
      if (b_take) begin
        w_busy_r[b_key] <= 1'b0;
      end

      for (int id = 0; id < IDS; id++) begin
        if (r_take && rid == ID_W'(id)) begin
          r_beat_r[id] <= rlast ? '0 : r_beat_r[id] + 1'b1;
          if (rlast) begin
            for (int i = 0; i + 1 < OUTSTANDING; i++) begin
              rq_r[id][i] <= rq_r[id][i+1];
            end
          end
        end
        if (ar_take && ar_cmd.id == ID_W'(id)) begin
          rq_r[id][32'(rq_count_r[id])-32'(r_take&&rlast&&rid==ID_W'(id))] <= ar_cmd.key;
        end
        rq_count_r[id] <= rq_count_r[id] + QUEUE_W'(ar_take && ar_cmd.id == ID_W'(id)) -
            QUEUE_W'(r_take && rlast && rid == ID_W'(id));

        if (b_take && bid == ID_W'(id)) begin
          for (int i = 0; i + 1 < OUTSTANDING; i++) begin
            bq_r[id][i] <= bq_r[id][i+1];
          end
        end
        if (aw_take && aw_cmd.id == ID_W'(id)) begin
          bq_r[id][32'(bq_count_r[id])-32'(b_take&&bid==ID_W'(id))] <= aw_cmd.key;
        end
        bq_count_r[id] <= bq_count_r[id] + QUEUE_W'(aw_take && aw_cmd.id == ID_W'(id)) -
            QUEUE_W'(b_take && bid == ID_W'(id));
      end

      if (r_take) begin
        r_open_r    <= !rlast;
        r_open_id_r <= rid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_younger_first_r <= 1'b0;
      b_younger_first_r <= 1'b0;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        if (rq_count_r[id] == 2 && r_mode_r[rq_r[id][1]] == MODE_MEM && r_mode_r[rq_r[id][0]] == MODE_NONE &&
            !r_reject_r[rq_r[id][0]]) begin
          r_younger_first_r <= 1'b1;
        end
        if (bq_count_r[id] == 2 && w_done_r[bq_r[id][1]] && !w_done_r[bq_r[id][0]] &&
            !w_reject_r[bq_r[id][0]]) begin
          b_younger_first_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!ar_hold_r) begin
      ar_held_r <= ar_cmd;
    end
    if (!aw_hold_r) begin
      aw_held_r <= aw_cmd;
    end
  end

  // outcome of every request, by key
  always_ff @(posedge i_clk) begin
    if (ar_take) begin
      r_reject_r[ar_cmd.key] <= reject_resp(
          ar_cmd.narrow, ar_cmd.fixed, ar_cmd.outside
      ) != AXI_RESP_OKAY;
      r_reject_resp_r[ar_cmd.key] <= reject_resp(ar_cmd.narrow, ar_cmd.fixed, ar_cmd.outside);
      r_mode_r[ar_cmd.key] <= MODE_NONE;
      r_arrived_r[ar_cmd.key] <= '0;
    end
    if (cpl_valid && !i_cpl_write) begin
      r_mode_r[rt_key_r[i_cpl_pick]]     <= MODE_CPL;
      r_cpl_resp_r[rt_key_r[i_cpl_pick]] <= i_cpl_resp;
    end
    if (rd_valid) begin
      r_mode_r[rt_key_r[i_rd_pick]]    <= MODE_MEM;
      r_arrived_r[rt_key_r[i_rd_pick]] <= rt_sent_r[i_rd_pick] + 1'b1;
    end
    if (aw_take) begin
      w_reject_r[aw_cmd.key] <= reject_resp(
          aw_cmd.narrow, aw_cmd.fixed, aw_cmd.outside
      ) != AXI_RESP_OKAY;
      w_done_r[aw_cmd.key] <= 1'b0;
      w_resp_r[aw_cmd.key] <= reject_resp(aw_cmd.narrow, aw_cmd.fixed, aw_cmd.outside);
    end
    if (cpl_valid && i_cpl_write) begin
      w_done_r[wt_key_r[i_cpl_pick]] <= 1'b1;
      w_resp_r[wt_key_r[i_cpl_pick]] <= i_cpl_resp;
    end
    if (wrsp_valid) begin
      w_done_r[wt_key_r[i_wrsp_pick]] <= 1'b1;
      w_resp_r[wt_key_r[i_wrsp_pick]] <= i_wrsp_err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    end
  end

  // pipeline side bookkeeping
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rt_valid_r    <= '0;
      wt_valid_r    <= '0;
      wt_granted_r  <= '0;
      wt_streamed_r <= '0;
      gq_count_r    <= '0;
      wd_beat_r     <= '0;
    end else begin
      if (cpl_valid && !i_cpl_write) begin
        rt_valid_r[i_cpl_pick] <= 1'b0;
      end
      if (rd_valid) begin
        rt_sent_r[i_rd_pick] <= rt_sent_r[i_rd_pick] + 1'b1;
        if (rd_info.last) begin
          rt_valid_r[i_rd_pick] <= 1'b0;
        end
      end
      if (cpl_valid && i_cpl_write) begin
        wt_valid_r[i_cpl_pick] <= 1'b0;
      end
      if (grant_valid) begin
        wt_granted_r[i_grant_pick] <= 1'b1;
      end
      if (wd_take) begin
        wd_beat_r <= wd_last ? '0 : wd_beat_r + 1'b1;
        if (wd_last) begin
          wt_streamed_r[wd_tag] <= 1'b1;
        end
      end
      if (wd_pop) begin
        for (int i = 0; i + 1 < OUTSTANDING; i++) begin
          gq_r[i] <= gq_r[i+1];
        end
      end
      if (wd_push) begin
        gq_r[32'(gq_count_r)-32'(wd_pop)] <= i_grant_pick;
      end
      gq_count_r <= gq_count_r + QUEUE_W'(wd_push) - QUEUE_W'(wd_pop);
      if (wrsp_valid) begin
        wt_valid_r[i_wrsp_pick]    <= 1'b0;
        wt_streamed_r[i_wrsp_pick] <= 1'b0;
        wt_granted_r[i_wrsp_pick]  <= 1'b0;
      end
      if (iq_take && !iq.write) begin
        rt_valid_r[iq_slot] <= 1'b1;
        rt_sent_r[iq_slot]  <= '0;
        rt_key_r[iq_slot]   <= iq.page[1:0];
        rt_len_r[iq_slot]   <= 2'(iq.line_hi - iq.line_lo);
      end
      if (iq_take && iq.write) begin
        wt_valid_r[iq_slot]    <= 1'b1;
        wt_granted_r[iq_slot]  <= 1'b0;
        wt_streamed_r[iq_slot] <= 1'b0;
        wt_key_r[iq_slot]      <= iq.page[1:0];
        wt_len_r[iq_slot]      <= 2'(iq.line_hi - iq.line_lo);
      end
    end
  end

`ifdef FORMAL
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
  end

  r_order :
  assert property (@(posedge i_clk) !i_rst_n || !r_take || r_expected);

  r_no_interleave :
  assert property (@(posedge i_clk) !i_rst_n || !(rvalid && r_open_r) || rid == r_open_id_r);

  b_order :
  assert property (@(posedge i_clk) !i_rst_n || !b_take || b_expected);

  model_tags :
  assert property (@(posedge i_clk) !i_rst_n || !iq_take || iq_slot_ok);

  cover_r_younger_first :
  cover property (@(posedge i_clk) i_rst_n && r_take && rlast && r_depth == 2 && r_younger_first_r);

  cover_b_younger_first :
  cover property (@(posedge i_clk) i_rst_n && b_take && b_depth == 2 && b_younger_first_r);
`else
  r_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_take |-> r_expected)
  else $error("bic_host_order_formal: R beat out of order for ID %0d", rid);

  r_no_interleave :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rvalid && r_open_r |-> rid == r_open_id_r)
  else $error("bic_host_order_formal: R bursts interleaved");

  b_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_take |-> b_expected)
  else $error("bic_host_order_formal: B out of order for ID %0d", bid);

  model_tags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) iq_take |-> iq_slot_ok)
  else $error("bic_host_order_formal: tag beyond the modelled ones");
`endif

endmodule
