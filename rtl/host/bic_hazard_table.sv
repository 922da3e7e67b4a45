module bic_hazard_table
  import bic_pkg::*;
#(
    parameter int ENTRIES = TAGS,
    parameter int INDEX_W = $clog2(ENTRIES),
    parameter int PARK_PORTS = 2,
    parameter int DONE_PORTS = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // entry write as an op enters stage 1
    input  logic                  i_load_valid,
    input  logic                  i_load_replay,
    input  host_req_t             i_load_req,
    output logic      [SEQ_W-1:0] o_load_seq,
    output logic                  o_load_stop,

    // stage 1 compare
    input  logic               i_cmp_valid,
    input  logic [INDEX_W-1:0] i_cmp_tag,
    input  logic               i_cmp_write,
    input  logic [ PAGE_W-1:0] i_cmp_page,
    input  logic [ LINE_W-1:0] i_cmp_line_lo,
    input  logic [ LINE_W-1:0] i_cmp_line_hi,
    input  logic [  SEQ_W-1:0] i_cmp_seq,
    output logic [ENTRIES-1:0] o_cmp_conflict,
    output logic [ENTRIES-1:0] o_cmp_page_eq,

    // stage 2 choice among the registered conflicts
    input  logic [ENTRIES-1:0] i_s2_conflict,
    output logic               o_s2_conflict_any,
    output logic [INDEX_W-1:0] o_s2_conflict_tag,

    // parking, one port per deciding stage
    input logic [PARK_PORTS-1:0]              i_park_valid,
    input logic [PARK_PORTS-1:0][INDEX_W-1:0] i_park_tag,
    input logic [PARK_PORTS-1:0][        1:0] i_park_kind,
    input logic [PARK_PORTS-1:0][INDEX_W-1:0] i_park_index,

    // access done
    input logic [DONE_PORTS-1:0]              i_done_valid,
    input logic [DONE_PORTS-1:0][INDEX_W-1:0] i_done_tag,

    // wake events
    input logic                    i_fill_valid,
    input logic       [MSHR_W-1:0] i_fill_mshr,
    input logic                    i_fill_err,
    input logic                    i_release_valid,
    input logic       [SLOT_W-1:0] i_release_slot,
    input logic                    i_release_ok,
    input err_cause_e              i_release_cause,
    input logic                    i_retry_wake,

    // replay pick
    output logic                     o_replay_valid,
    output logic       [INDEX_W-1:0] o_replay_tag,
    output logic       [ PAGE_W-1:0] o_replay_page,
    output logic       [ LINE_W-1:0] o_replay_line_lo,
    output logic       [ LINE_W-1:0] o_replay_line_hi,
    output logic       [  SEQ_W-1:0] o_replay_seq,
    output logic                     o_replay_err,
    output err_cause_e               o_replay_cause,
    input  logic                     i_replay_take,

    // request fields by tag, read a cycle after the tag and kept until it is loaded again
    input  logic               i_look_valid,
    input  logic [INDEX_W-1:0] i_look_tag,
    output logic [ PAGE_W-1:0] o_look_page,
    output logic [ LINE_W-1:0] o_look_line_lo,

    // entry state
    output logic [ENTRIES-1:0] o_busy,
    output logic [ENTRIES-1:0] o_issued,
    output logic [ENTRIES-1:0] o_unissue
);

  localparam int GROUP = 8;
  localparam int GROUPS = ENTRIES / GROUP;
  localparam int GROUP_W = $clog2(GROUP);
  localparam int GROUPS_W = $clog2(GROUPS);
  localparam int RETRY_HISTORY = 3;
  localparam int AGE_W = 4;
  localparam logic [AGE_W-1:0] AGE_LIMIT = AGE_W'((1 << (AGE_W - 1)) - 1);

  typedef enum logic [1:0] {
    ENTRY_FREE   = 2'd0,
    ENTRY_ISSUED = 2'd1,
    ENTRY_PARKED = 2'd2,
    ENTRY_READY  = 2'd3
  } entry_state_e;

  typedef struct packed {
    logic [PAGE_W-1:0] page;
    logic [LINE_W-1:0] line_lo;
    logic [LINE_W-1:0] line_hi;
  } fields_t;

  typedef enum logic [1:0] {
    PARK_TAG   = 2'd0,
    PARK_MSHR  = 2'd1,
    PARK_SLOT  = 2'd2,
    PARK_RETRY = 2'd3
  } park_kind_e;

  entry_state_e state_r[ENTRIES];
  logic pick_valid_r;
  logic [INDEX_W-1:0] pick_tag_r;
  logic [PAGE_W-1:0] page_r[ENTRIES];
  logic [LINE_W-1:0] line_lo_r[ENTRIES];
  logic [LINE_W-1:0] line_hi_r[ENTRIES];
  logic [SEQ_W-1:0] seq_r[ENTRIES];
  park_kind_e kind_r[ENTRIES];
  logic [INDEX_W-1:0] index_r[ENTRIES];
  logic [ENTRIES-1:0] err_r;
  err_cause_e cause_r[ENTRIES];
  logic [SEQ_W-1:0] seq_next_r;
  logic [RETRY_HISTORY-1:0] retry_history_r;
  logic retry_recent;
  logic [ENTRIES-1:0] done_vector;
  logic [ENTRIES-1:0] load_vector;
  logic [ENTRIES-1:0] take_vector;
  logic [PARK_PORTS-1:0][ENTRIES-1:0] park_vector;
  logic [PARK_PORTS-1:0] park_fires;
  logic [PARK_PORTS-1:0] park_fail;
  err_cause_e [PARK_PORTS-1:0] park_cause;
  logic wake_fail_fill;
  logic wake_fail_slot;
  logic [ENTRIES-1:0] aged;
  logic load_stop_r;

  // a earlier than b in acceptance order; at most half the sequence space is live
  function automatic logic older(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] diff;
    diff = b - a;
    return !diff[SEQ_W-1];
  endfunction

  assign o_load_seq = seq_next_r;

  // decoded commands
  always_comb begin
    done_vector = '0;
    load_vector = '0;
    take_vector = '0;
    park_vector = '0;
    for (int p = 0; p < DONE_PORTS; p++) begin
      if (i_done_valid[p]) begin
        done_vector[i_done_tag[p]] = 1'b1;
      end
    end
    if (i_load_valid && !i_load_replay) begin
      load_vector[i_load_req.tag] = 1'b1;
    end
    if (i_replay_take) begin
      take_vector[pick_tag_r] = 1'b1;
    end
    for (int p = 0; p < PARK_PORTS; p++) begin
      if (i_park_valid[p]) begin
        park_vector[p][i_park_tag[p]] = 1'b1;
      end
    end
  end

  // retry wake-ups shortly before a park still count
  assign retry_recent = i_retry_wake || i_release_valid || (|retry_history_r);

  // an event in the cycle of the park wakes the request at once
  always_comb begin
    for (int p = 0; p < PARK_PORTS; p++) begin
      case (park_kind_e'(i_park_kind[p]))
        PARK_TAG: begin
          park_fires[p] = 1'b0;
          for (int d = 0; d < DONE_PORTS; d++) begin
            park_fires[p] = park_fires[p] | (i_done_valid[d] && i_done_tag[d] == i_park_index[p]);
          end
        end
        PARK_MSHR: park_fires[p] = i_fill_valid && i_fill_mshr == i_park_index[p][MSHR_W-1:0];
        PARK_SLOT: park_fires[p] = i_release_valid && i_release_slot == i_park_index[p][SLOT_W-1:0];
        default: park_fires[p] = retry_recent;
      endcase
      park_fail[p]  = 1'b0;
      park_cause[p] = ERR_NONE;
      if (park_fires[p] && i_park_kind[p] == PARK_MSHR && i_fill_err) begin
        park_fail[p]  = 1'b1;
        park_cause[p] = ERR_META_FILL;
      end else if (park_fires[p] && i_park_kind[p] == PARK_SLOT && !i_release_ok) begin
        park_fail[p]  = 1'b1;
        park_cause[p] = i_release_cause;
      end
    end
  end

  assign wake_fail_fill = i_fill_err;
  assign wake_fail_slot = !i_release_ok;

  // stage 1 compare
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      logic overlap;
      logic direction;
      overlap = line_lo_r[e] <= i_cmp_line_hi && i_cmp_line_lo <= line_hi_r[e];
      direction = (e >= ENTRIES / 2) || i_cmp_write;
      o_cmp_page_eq[e] = state_r[e] != ENTRY_FREE && page_r[e] == i_cmp_page;
      o_cmp_conflict[e] = i_cmp_valid && o_cmp_page_eq[e] && overlap && direction &&
          older(seq_r[e], i_cmp_seq) && i_cmp_tag != INDEX_W'(e);
    end
  end

  // stage 2 park target; one that finishes in this cycle wakes the request through the park
  always_comb begin
    logic [ENTRIES-1:0] live_conflict;
    live_conflict = i_s2_conflict & o_busy;
    o_s2_conflict_any = |live_conflict;
    o_s2_conflict_tag = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (live_conflict[e]) begin
        o_s2_conflict_tag = INDEX_W'(e);
      end
    end
  end

  // entries
  generate
    for (genvar e = 0; e < ENTRIES; e++) begin : gen_entry
      logic wake;
      logic park;
      logic [PARK_PORTS-1:0] park_port;
      entry_state_e state_nxt;

      always_comb begin
        case (kind_r[e])
          PARK_TAG: begin
            wake = 1'b0;
            for (int d = 0; d < DONE_PORTS; d++) begin
              wake = wake | (i_done_valid[d] && i_done_tag[d] == index_r[e]);
            end
          end
          PARK_MSHR: wake = i_fill_valid && i_fill_mshr == index_r[e][MSHR_W-1:0];
          PARK_SLOT: wake = i_release_valid && i_release_slot == index_r[e][SLOT_W-1:0];
          default:   wake = i_retry_wake || i_release_valid;
        endcase
        for (int p = 0; p < PARK_PORTS; p++) begin
          park_port[p] = park_vector[p][e];
        end
        park = |park_port;

        state_nxt = state_r[e];
        if (load_vector[e] || take_vector[e]) begin
          state_nxt = ENTRY_ISSUED;
        end else if (done_vector[e]) begin
          state_nxt = ENTRY_FREE;
        end else if (park) begin
          state_nxt = (park_port[0] ? park_fires[0] : park_fires[PARK_PORTS-1]) ?
              ENTRY_READY : ENTRY_PARKED;
        end else if (state_r[e] == ENTRY_PARKED && wake) begin
          state_nxt = ENTRY_READY;
        end
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          state_r[e] <= ENTRY_FREE;
        end else begin
          state_r[e] <= state_nxt;
        end
      end

      always_ff @(posedge i_clk) begin
        if (load_vector[e]) begin
          page_r[e]    <= i_load_req.page;
          line_lo_r[e] <= i_load_req.line_lo;
          line_hi_r[e] <= i_load_req.line_hi;
          seq_r[e]     <= seq_next_r;
        end
      end

      // a load leaves the error fields alone, because only a park makes the entry ready
      always_ff @(posedge i_clk) begin
        if (park) begin
          kind_r[e]  <= park_kind_e'(park_port[0] ? i_park_kind[0] : i_park_kind[PARK_PORTS-1]);
          index_r[e] <= park_port[0] ? i_park_index[0] : i_park_index[PARK_PORTS-1];
          err_r[e]   <= park_port[0] ? park_fail[0] : park_fail[PARK_PORTS-1];
          cause_r[e] <= park_port[0] ? park_cause[0] : park_cause[PARK_PORTS-1];
        end else if (state_r[e] == ENTRY_PARKED && wake) begin
          if (kind_r[e] == PARK_MSHR && wake_fail_fill) begin
            err_r[e]   <= 1'b1;
            cause_r[e] <= ERR_META_FILL;
          end else if (kind_r[e] == PARK_SLOT && wake_fail_slot) begin
            err_r[e]   <= 1'b1;
            cause_r[e] <= i_release_cause;
          end
        end
      end

      assign o_busy[e] = state_r[e] != ENTRY_FREE;
      assign o_issued[e] = state_r[e] == ENTRY_ISSUED;
      assign o_unissue[e] = state_r[e] == ENTRY_ISSUED && state_nxt != ENTRY_ISSUED;
    end
  endgenerate

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_next_r <= '0;
      retry_history_r <= '0;
    end else begin
      retry_history_r <= {retry_history_r[RETRY_HISTORY-2:0], i_retry_wake || i_release_valid};
      if (i_load_valid && !i_load_replay) begin
        seq_next_r <= seq_next_r + 1'b1;
      end
    end
  end

  // age limit
  // A request can wait on a fill or a migration for any number of later loads. Loads stop
  // before a live entry falls half the sequence space behind, because older() would then
  // take it for a younger one and the compare would miss it. Only the top AGE_W bits are
  // subtracted, so the stop comes 24,577 to 28,672 loads behind, and one more load can
  // follow in the cycle of the registered stop.
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      aged[e] = state_r[e] != ENTRY_FREE &&
          AGE_W'(seq_next_r[SEQ_W-1-:AGE_W] - seq_r[e][SEQ_W-1-:AGE_W]) >= AGE_LIMIT;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_stop_r <= 1'b0;
    end else begin
      load_stop_r <= |aged;
    end
  end

  assign o_load_stop = load_stop_r;

  // replay pick, first stage: oldest ready entry of each group of eight
  logic [ENTRIES-1:0] eligible;
  logic [GROUPS-1:0] group_valid_r;
  logic [GROUPS-1:0][GROUP_W-1:0] group_index_r;
  logic [GROUPS-1:0][SEQ_W-1:0] group_seq_r;
  logic [GROUPS-1:0] group_valid_nxt;
  logic [GROUPS-1:0][GROUP_W-1:0] group_index_nxt;
  logic [GROUPS-1:0][SEQ_W-1:0] group_seq_nxt;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      eligible[e] = state_r[e] == ENTRY_READY && !(pick_valid_r && pick_tag_r == INDEX_W'(e));
    end
  end

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      logic [GROUP-1:0] level_valid;
      logic [GROUP-1:0][GROUP_W-1:0] level_index;
      logic [GROUP-1:0][SEQ_W-1:0] level_seq;
      for (int i = 0; i < GROUP; i++) begin
        level_valid[i] = eligible[g*GROUP+i];
        level_index[i] = GROUP_W'(i);
        level_seq[i]   = seq_r[g*GROUP+i];
      end
      for (int width = GROUP / 2; width >= 1; width = width / 2) begin
        for (int i = 0; i < width; i++) begin
          logic right;
          right = level_valid[2*i+1] &&
              (!level_valid[2*i] || !older(level_seq[2*i], level_seq[2*i+1]));
          level_valid[i] = level_valid[2*i] || level_valid[2*i+1];
          level_index[i] = right ? level_index[2*i+1] : level_index[2*i];
          level_seq[i] = right ? level_seq[2*i+1] : level_seq[2*i];
        end
      end
      group_valid_nxt[g] = level_valid[0];
      group_index_nxt[g] = level_index[0];
      group_seq_nxt[g]   = level_seq[0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_valid_r <= '0;
    end else begin
      group_valid_r <= group_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    group_index_r <= group_index_nxt;
    group_seq_r   <= group_seq_nxt;
  end

  // second stage: oldest group winner that is still eligible
  logic final_valid;
  logic [INDEX_W-1:0] final_tag;
  logic [SEQ_W-1:0] final_seq;
  logic [SEQ_W-1:0] pick_seq_r;

  always_comb begin
    logic [GROUPS-1:0] level_valid;
    logic [GROUPS-1:0][INDEX_W-1:0] level_tag;
    logic [GROUPS-1:0][SEQ_W-1:0] level_seq;
    for (int g = 0; g < GROUPS; g++) begin
      level_tag[g]   = {GROUPS_W'(g), group_index_r[g]};
      level_valid[g] = group_valid_r[g] && eligible[level_tag[g]];
      level_seq[g]   = group_seq_r[g];
    end
    for (int width = GROUPS / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        logic right;
        right = level_valid[2*i+1] &&
            (!level_valid[2*i] || !older(level_seq[2*i], level_seq[2*i+1]));
        level_valid[i] = level_valid[2*i] || level_valid[2*i+1];
        level_tag[i] = right ? level_tag[2*i+1] : level_tag[2*i];
        level_seq[i] = right ? level_seq[2*i+1] : level_seq[2*i];
      end
    end
    final_valid = level_valid[0];
    final_tag   = level_tag[0];
    final_seq   = level_seq[0];
  end

  logic pick_load;

  assign pick_load = !pick_valid_r || i_replay_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
      pick_tag_r   <= '0;
    end else if (pick_load) begin
      pick_valid_r <= final_valid;
      pick_tag_r   <= final_tag;
    end
  end

  // the sequence number travels with the pick, to avoid a 128-way read of seq_r
  always_ff @(posedge i_clk) begin
    if (pick_load) begin
      pick_seq_r <= final_seq;
    end
  end

  // field copies
  // The compared fields stay in flops, and two RAM copies serve the reads by tag: one is
  // read with the pick, the other for the error log. A ready or parked entry is never
  // loaded, so the copy read with the pick holds its fields until the replay is taken.
  fields_t load_fields;
  fields_t replay_fields;
  /* verilator lint_off UNUSEDSIGNAL */  // the error log reads no line_hi
  fields_t look_fields;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    load_fields.page    = i_load_req.page;
    load_fields.line_lo = i_load_req.line_lo;
    load_fields.line_hi = i_load_req.line_hi;
  end

  bic_ram_1r1w #(
      .WIDTH($bits(fields_t)),
      .DEPTH(ENTRIES)
  ) u_replay_fields (
      .i_clk  (i_clk),
      .i_re   (pick_load),
      .i_raddr(final_tag),
      .o_rdata(replay_fields),
      .i_we   (i_load_valid && !i_load_replay),
      .i_waddr(i_load_req.tag),
      .i_wdata(load_fields),
      .i_wmask('1)
  );

  bic_ram_1r1w #(
      .WIDTH($bits(fields_t)),
      .DEPTH(ENTRIES)
  ) u_look_fields (
      .i_clk  (i_clk),
      .i_re   (i_look_valid),
      .i_raddr(i_look_tag),
      .o_rdata(look_fields),
      .i_we   (i_load_valid && !i_load_replay),
      .i_waddr(i_load_req.tag),
      .i_wdata(load_fields),
      .i_wmask('1)
  );

  assign o_look_page      = look_fields.page;
  assign o_look_line_lo   = look_fields.line_lo;

  assign o_replay_valid   = pick_valid_r;
  assign o_replay_tag     = pick_tag_r;
  assign o_replay_page    = replay_fields.page;
  assign o_replay_line_lo = replay_fields.line_lo;
  assign o_replay_line_hi = replay_fields.line_hi;
  assign o_replay_seq     = pick_seq_r;
  assign o_replay_err     = err_r[pick_tag_r];
  assign o_replay_cause   = cause_r[pick_tag_r];

`ifndef SYNTHESIS
  logic [INDEX_W:0] live_count;
  always_comb begin
    live_count = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      live_count = live_count + (INDEX_W + 1)'(o_busy[e]);
    end
  end

  // a parked entry waits on a live, older tag
  logic [ENTRIES-1:0] parked_on_free;
  logic [ENTRIES-1:0] parked_on_younger;
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      parked_on_free[e] = state_r[e] == ENTRY_PARKED && kind_r[e] == PARK_TAG &&
          (state_r[index_r[e]] == ENTRY_FREE || index_r[e] == INDEX_W'(e));
      parked_on_younger[e] = state_r[e] == ENTRY_PARKED && kind_r[e] == PARK_TAG &&
          !older(seq_r[index_r[e]], seq_r[e]);
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) parked_on_free == '0)
  else $error("bic_hazard_table: request parked on a free tag");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) parked_on_younger == '0)
  else $error("bic_hazard_table: request parked on a younger tag");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_valid && !i_load_replay |-> state_r[i_load_req.tag] == ENTRY_FREE)
  else $error("bic_hazard_table: load of a busy tag");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_valid && !i_load_replay |-> i_load_req.write == i_load_req.tag[TAG_W-1])
  else $error("bic_hazard_table: direction does not match the tag");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_valid && i_load_replay |-> i_replay_take)
  else $error("bic_hazard_table: replay load without the pick");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_valid_r |-> state_r[pick_tag_r] == ENTRY_READY)
  else $error("bic_hazard_table: replay pick is not ready");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_valid_r |-> pick_seq_r == seq_r[pick_tag_r])
  else $error("bic_hazard_table: replay pick carries the wrong sequence number");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_valid_r |-> o_replay_page == page_r[pick_tag_r] &&
      o_replay_line_lo == line_lo_r[pick_tag_r] && o_replay_line_hi == line_hi_r[pick_tag_r])
  else $error("bic_hazard_table: replay fields differ from the entry");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_replay_take |-> pick_valid_r)
  else $error("bic_hazard_table: take without a pick");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_park_valid[0] && i_park_valid[PARK_PORTS-1] |->
      i_park_tag[0] != i_park_tag[PARK_PORTS-1])
  else $error("bic_hazard_table: one tag parked twice");

  generate
    for (genvar p = 0; p < PARK_PORTS; p++) begin : gen_park_check
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_park_valid[p] |-> state_r[i_park_tag[p]] == ENTRY_ISSUED)
      else $error("bic_hazard_table: park of a tag that is not issued");
    end
    for (genvar p = 0; p < DONE_PORTS; p++) begin : gen_done_check
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_done_valid[p] |-> state_r[i_done_tag[p]] == ENTRY_ISSUED)
      else $error("bic_hazard_table: access done of a tag that is not issued");
    end
  endgenerate

  assert property (@(posedge i_clk) disable iff (!i_rst_n) live_count <= (INDEX_W + 1)'(ENTRIES))
  else $error("bic_hazard_table: live count beyond the tag space");

  // every live entry stays within half the sequence space of the next load
  localparam logic [SEQ_W-1:0] SEQ_HALF = SEQ_W'(1 << (SEQ_W - 1));
  logic [ENTRIES-1:0] lapped;
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      lapped[e] = state_r[e] != ENTRY_FREE && SEQ_W'(seq_next_r - seq_r[e]) >= SEQ_HALF;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) lapped == '0)
  else $error("bic_hazard_table: live entry lapped by the sequence count");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_stop_r |-> !(i_load_valid && !i_load_replay))
  else $error("bic_hazard_table: load during the age stop");
`endif

endmodule
