module bic_lz4_dec_exec
  import bic_pkg::*;
  import bic_lz4_dec_pkg::*;
(
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  plan_t   i_plan,
    output window_t o_window
);

  localparam int BANKS = WIN_BYTES;
  localparam int HIST_DEPTH = CLASSES * HIST_ROWS;
  localparam int HIST_ADDR_W = $clog2(HIST_DEPTH);
  localparam int OWNER_W = $clog2(RUNS);
  localparam int WORD_ROWS = 4;
  localparam int WORD_ROW_W = $clog2(WORD_ROWS);
  localparam int WORD_DEPTH = HIST_DEPTH / WORD_ROWS;

  typedef logic [255:0][LANE_W-1:0] wrap_table_t;

  // lane index modulo a short offset, as a constant table
  function automatic wrap_table_t wrap_table_init();
    wrap_table_t table_value;
    for (int offset = 0; offset < 16; offset++) begin
      for (int index = 0; index < 16; index++) begin
        table_value[offset*16+index] = (offset == 0) ? LANE_W'(index) : LANE_W'(index % offset);
      end
    end
    return table_value;
  endfunction

  localparam wrap_table_t WRAP_TABLE = wrap_table_init();

  // stage 2 lane plan
  lane_kind_e [WIN_BYTES-1:0] kind_nxt;
  logic [WIN_BYTES-1:0][7:0] value_nxt;
  logic [WIN_BYTES-1:0][LANE_W-1:0] source_nxt;
  logic [WIN_BYTES-1:0] port_nxt;
  logic [WIN_BYTES-1:0][OWNER_W-1:0] owner_nxt;
  logic [WIN_BYTES-1:0] covered;
  logic [RUNS-1:0][WIN_BYTES-1:0][7:0] literal;
  logic [PORTS-1:0] port_used;
  logic [RUNS-1:0][OUT_POS_W-1:0] run_base;
  logic [RUNS-1:0][HIST_ROW_W-1:0] run_row;
  logic [RUNS-1:0][HIST_ROW_W-1:0] run_row_next;
  logic [RUNS-1:0] run_port;
  logic [PORTS-1:0][BANKS-1:0][HIST_ADDR_W-1:0] read_addr;

  // stage 3 registers
  logic valid_r;
  dec_class_e ctx_r;
  logic [OUT_POS_W-1:0] pos_r;
  logic [LANE_W:0] count_r;
  logic last_r;
  dec_code_e code_r;
  lane_kind_e [WIN_BYTES-1:0] kind_r;
  logic [WIN_BYTES-1:0][7:0] value_r;
  logic [WIN_BYTES-1:0][LANE_W-1:0] source_r;
  logic [WIN_BYTES-1:0] port_r;
  logic [WIN_BYTES-1:0][OWNER_W-1:0] owner_r;
  logic [CLASSES-1:0][BANKS-1:0][7:0] recent_r;
  logic [PORTS-1:0][BANKS-1:0][WORD_ROW_W-1:0] read_row_r;
  window_t window_r;

  logic [PORTS-1:0][BANKS-1:0][WORD_ROWS-1:0][7:0] hist_word;
  logic [PORTS-1:0][BANKS-1:0][7:0] hist_data;
  logic [BANKS-1:0][7:0] recent;
  logic [WIN_BYTES-1:0][7:0] direct;
  logic [RUNS-1:0][WIN_BYTES-1:0][LANE_W-1:0] copy_step;
  logic [WIN_BYTES-1:0][7:0] lanes;
  logic [BANKS-1:0] write_enable;
  logic [BANKS-1:0][HIST_ADDR_W-1:0] write_addr;
  logic [BANKS-1:0][7:0] write_data;
  logic [BANKS-1:0][WORD_ROWS-1:0][7:0] write_mask;

  // lane owners, the last run that covers each lane
  always_comb begin
    covered   = '0;
    owner_nxt = '0;
    for (int j = 0; j < WIN_BYTES; j++) begin
      for (int k = 0; k < RUNS; k++) begin
        if (i_plan.runs[k].valid && (LANE_W + 1)'(j) >= i_plan.runs[k].start &&
            (LANE_W + 1)'(j) < i_plan.runs[k].start + i_plan.runs[k].count) begin
          covered[j]   = 1'b1;
          owner_nxt[j] = OWNER_W'(k);
        end
      end
    end
  end

  // literal bytes of each run, rotated onto the lanes
  always_comb begin
    logic [LANE_W-1:0] shift;
    logic [WIN_BYTES-1:0][7:0] rotated;
    for (int k = 0; k < RUNS; k++) begin
      shift = i_plan.runs[k].skip - i_plan.runs[k].start[LANE_W-1:0];
      literal[k] = i_plan.runs[k].data;
      for (int s = 0; s < LANE_W; s++) begin
        for (int j = 0; j < WIN_BYTES; j++) begin
          rotated[j] = literal[k][LANE_W'(j+(1<<s))];
        end
        if (shift[s]) begin
          literal[k] = rotated;
        end
      end
    end
  end

  // lane sources, from the fields of the owner
  always_comb begin
    run_kind_e run_kind;
    logic [LANE_W:0] start;
    logic [OFFSET_W-1:0] offset;
    logic [LANE_W-1:0] index;
    logic [LANE_W-1:0] offset_low;
    logic [LANE_W:0] rel;
    kind_nxt   = '{default: LANE_LIT};
    value_nxt  = '0;
    source_nxt = '0;
    port_nxt   = '0;
    for (int j = 0; j < WIN_BYTES; j++) begin
      run_kind = i_plan.runs[owner_nxt[j]].kind;
      start = i_plan.runs[owner_nxt[j]].start;
      offset = i_plan.runs[owner_nxt[j]].offset;
      index = LANE_W'(j) - start[LANE_W-1:0];
      offset_low = offset[LANE_W-1:0];
      rel = start - (LANE_W + 1)'(offset_low) + (LANE_W + 1)'(WRAP_TABLE[{offset_low, index}]);
      if (covered[j]) begin
        if (run_kind == RUN_LIT) begin
          kind_nxt[j]  = LANE_LIT;
          value_nxt[j] = literal[owner_nxt[j]][j];
        end else if (offset >= OFFSET_W'(WIN_BYTES)) begin
          // long offset, the source is in history or in the last sixteen bytes
          source_nxt[j] = i_plan.pos[LANE_W-1:0] + LANE_W'(j) - offset_low;
          port_nxt[j]   = i_plan.runs[owner_nxt[j]].port;
          kind_nxt[j]   = (offset > OFFSET_W'(j + WIN_BYTES)) ? LANE_HIST : LANE_RECENT;
        end else if (!rel[LANE_W]) begin
          // short offset, the pattern repeats inside the window
          kind_nxt[j]   = LANE_INTRA;
          source_nxt[j] = rel[LANE_W-1:0];
        end else begin
          kind_nxt[j]   = LANE_RECENT;
          source_nxt[j] = i_plan.pos[LANE_W-1:0] + rel[LANE_W-1:0];
        end
      end
    end
  end

  // history read ports, each bank addressed by the match that owns it on that port
  always_comb begin
    logic [HIST_ROW_W-1:0] row;
    port_used = '0;
    read_addr = '0;
    for (int k = 0; k < RUNS; k++) begin
      run_base[k] = i_plan.pos + OUT_POS_W'(i_plan.runs[k].start) - OUT_POS_W'(i_plan.runs[k].offset);
      run_row[k] = HIST_ROW_W'(run_base[k][OUT_POS_W-1:LANE_W]);
      run_row_next[k] = HIST_ROW_W'(run_base[k][OUT_POS_W-1:LANE_W] + 7'd1);
      run_port[k] = i_plan.runs[k].valid && i_plan.runs[k].kind == RUN_MATCH && i_plan.runs[k].hist;
      if (run_port[k]) begin
        port_used[i_plan.runs[k].port] = 1'b1;
      end
    end
    for (int m = 0; m < PORTS; m++) begin
      for (int b = 0; b < BANKS; b++) begin
        for (int k = 0; k < RUNS; k++) begin
          row = (LANE_W'(b) < run_base[k][LANE_W-1:0]) ? run_row_next[k] : run_row[k];
          if (run_port[k] && i_plan.runs[k].port == 1'(m) && i_plan.runs[k].banks[b]) begin
            read_addr[m][b] = read_addr[m][b] | {i_plan.ctx, row};
          end
        end
      end
    end
  end

  // stage 3 registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_plan.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    ctx_r <= i_plan.ctx;
    pos_r <= i_plan.pos;
    count_r <= i_plan.count;
    last_r <= i_plan.last;
    code_r <= i_plan.code;
    kind_r <= kind_nxt;
    value_r <= value_nxt;
    source_r <= source_nxt;
    port_r <= port_nxt;
    owner_r <= owner_nxt;
  end

  // history banks, one copy per read port, four rows of a bank to a word
  for (genvar m = 0; m < PORTS; m++) begin : g_port
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      bic_ram_1r1w #(
          .WIDTH      (WORD_ROWS * 8),
          .DEPTH      (WORD_DEPTH),
          .FORCE_MACRO(1'b1)
      ) u_hist (
          .i_clk  (i_clk),
          .i_re   (i_plan.valid && port_used[m]),
          .i_raddr(read_addr[m][b][HIST_ADDR_W-1:WORD_ROW_W]),
          .o_rdata(hist_word[m][b]),
          .i_we   (write_enable[b]),
          .i_waddr(write_addr[b][HIST_ADDR_W-1:WORD_ROW_W]),
          .i_wdata({WORD_ROWS{write_data[b]}}),
          .i_wmask(write_mask[b])
      );

      assign hist_data[m][b] = hist_word[m][b][read_row_r[m][b]];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < PORTS; m++) begin
      for (int b = 0; b < BANKS; b++) begin
        read_row_r[m][b] <= read_addr[m][b][WORD_ROW_W-1:0];
      end
    end
  end

  // lanes with a source outside the window
  assign recent = recent_r[ctx_r];

  always_comb begin
    for (int j = 0; j < WIN_BYTES; j++) begin
      unique case (kind_r[j])
        LANE_LIT: direct[j] = value_r[j];
        LANE_HIST: direct[j] = hist_data[port_r[j]][source_r[j]];
        LANE_RECENT: direct[j] = recent[source_r[j]];
        default: direct[j] = '0;
      endcase
    end
  end

  // lane each run copies from, or the lane itself
  always_comb begin
    for (int k = 0; k < RUNS; k++) begin
      for (int j = 0; j < WIN_BYTES; j++) begin
        if (kind_r[j] == LANE_INTRA && owner_r[j] == OWNER_W'(k)) begin
          copy_step[k][j] = source_r[j];
        end else begin
          copy_step[k][j] = LANE_W'(j);
        end
      end
    end
  end

  // Runs resolve in order, so a lane may copy one that an earlier run wrote. The steps are
  // followed from the last run back to the first on lane numbers, and each lane then takes
  // one byte of the direct lanes.
  always_comb begin
    logic [LANE_W-1:0] from;
    for (int j = 0; j < WIN_BYTES; j++) begin
      from = copy_step[RUNS-1][j];
      for (int k = RUNS - 2; k >= 0; k--) begin
        from = copy_step[k][from];
      end
      lanes[j] = direct[from];
    end
  end

  // history and recent bytes
  always_comb begin
    logic [LANE_W-1:0] lane;
    logic [HIST_ROW_W-1:0] row;
    for (int b = 0; b < BANKS; b++) begin
      lane = LANE_W'(b) - pos_r[LANE_W-1:0];
      row = pos_r[LANE_W+HIST_ROW_W-1:LANE_W] + ((LANE_W'(b) < pos_r[LANE_W-1:0]) ? 6'd1 : 6'd0);
      write_enable[b] = valid_r && !last_r && ((LANE_W + 1)'(lane) < count_r);
      write_addr[b] = {ctx_r, row};
      write_data[b] = lanes[lane];
      write_mask[b] = '0;
      write_mask[b][write_addr[b][WORD_ROW_W-1:0]] = '1;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BANKS; b++) begin
      if (write_enable[b]) begin
        recent_r[ctx_r][b] <= write_data[b];
      end
    end
  end

  // window toward the line assembly
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_r.valid <= 1'b0;
    end else begin
      window_r.valid <= valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    window_r.ctx   <= ctx_r;
    window_r.pos   <= pos_r;
    window_r.count <= count_r;
    window_r.last  <= last_r;
    window_r.code  <= code_r;
    window_r.data  <= lanes;
  end

  assign o_window = window_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r |-> kind_r[0] != LANE_INTRA)
  else $error("bic_lz4_dec_exec: first lane copies inside the window");

  for (genvar j = 1; j < WIN_BYTES; j++) begin : g_lane_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r && kind_r[j] == LANE_INTRA && (LANE_W + 1)'(j) < count_r |-> source_r[j] < LANE_W'(j))
    else $error("bic_lz4_dec_exec: lane copies a lane that is not older");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r && !last_r |-> {1'b0, pos_r} + (OUT_POS_W + 1)'(count_r) <=
      (OUT_POS_W + 1)'(BLOCK_BYTES))
  else $error("bic_lz4_dec_exec: window past the end of the block");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r && last_r |-> count_r == '0)
  else $error("bic_lz4_dec_exec: job end carries bytes");

  // the banks return the old word when it is written on the same edge, so the recent
  // register must cover every byte still being written
  for (genvar j = 0; j < WIN_BYTES; j++) begin : g_history_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_plan.valid && kind_nxt[j] == LANE_HIST && write_enable[source_nxt[j]] |->
        read_addr[port_nxt[j]][source_nxt[j]] != write_addr[source_nxt[j]])
    else $error("bic_lz4_dec_exec: history read of a byte written on the same edge");
  end
`endif

endmodule
