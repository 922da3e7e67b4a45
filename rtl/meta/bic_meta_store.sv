module bic_meta_store
  import bic_pkg::*;
#(
    parameter int SETS = META_SETS,
    parameter int INDEX_W = $clog2(SETS),
    parameter int FIELD_W = HOT_W + EPOCH_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init,

    // stage 1: tags and hotness fields
    input  logic                  i_s1_read,
    input  logic                  i_s1_fill,
    input  logic                  i_fill_live,
    input  logic [   INDEX_W-1:0] i_s1_set,
    input  logic [     WAY_W-1:0] i_fill_way,
    input  logic                  i_fill_bad,
    input  logic [META_TAG_W-1:0] i_fill_tag,
    output logic [META_TAG_W-1:0] o_tag      [META_WAYS],
    output logic [ META_WAYS-1:0] o_bad,

    // stage 2: entries, hotness fields and set state
    input  logic [  INDEX_W-1:0]              i_s2_set,
    input  logic                              i_s2_read,
    input  logic [META_WAYS-1:0]              i_entry_write,
    input  logic [  ENTRY_W-1:0]              i_entry_wdata,
    output logic [  ENTRY_W-1:0]              o_entry        [META_WAYS],
    output logic [META_WAYS-1:0][FIELD_W-1:0] o_hot_row,
    input  logic                              i_hot_write,
    input  logic [META_WAYS-1:0][FIELD_W-1:0] i_hot_row,
    output logic [META_WAYS-1:0]              o_valid,
    output logic [META_WAYS-1:0]              o_dirty,
    output logic [META_WAYS-1:0]              o_pin,
    output logic [META_WAYS-1:0]              o_pin_host,
    input  logic                              i_row_write,
    input  logic [META_WAYS-1:0]              i_next_valid,
    input  logic [META_WAYS-1:0]              i_next_dirty,
    input  logic [META_WAYS-1:0]              i_next_pin,
    input  logic [META_WAYS-1:0]              i_next_pin_host,

    // stage 3 pin
    input logic               i_pin_apply,
    input logic [INDEX_W-1:0] i_pin_set,
    input logic [  WAY_W-1:0] i_pin_way,
    input logic               i_pin_host,

    input  logic [  INDEX_W-1:0] i_flush_set,
    output logic [META_WAYS-1:0] o_flush_dirty
);

  localparam int TAG_WORD_W = META_TAG_W + 1;

  logic [META_WAYS-1:0] valid_r   [SETS];
  logic [META_WAYS-1:0] dirty_r   [SETS];
  logic [META_WAYS-1:0] pin_r     [SETS];
  logic [META_WAYS-1:0] pin_host_r[SETS];

  // tag RAMs with the bad flag of the entry, written only by a fill
  for (genvar w = 0; w < META_WAYS; w++) begin : g_tag
    logic                  enable;
    logic                  write;
    logic [TAG_WORD_W-1:0] word;
    assign write  = i_s1_fill && i_fill_live && (i_fill_way == WAY_W'(w));
    assign enable = i_s1_read || write;

    bic_ram_1p #(
        .WIDTH       (TAG_WORD_W),
        .DEPTH       (SETS),
        .FALL_CAPTURE(RAM_CAPTURE_ALL)
    ) u_tag (
        .i_clk  (i_clk),
        .i_en   (enable),
        .i_we   (write),
        .i_addr (i_s1_set),
        .i_wdata({i_fill_bad, i_fill_tag}),
        .o_rdata(word)
    );

    assign o_tag[w] = word[META_TAG_W-1:0];
    assign o_bad[w] = word[META_TAG_W];
  end

  bic_meta_hot #(
      .SETS   (SETS),
      .FIELD_W(FIELD_W)
  ) u_hot (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_rd_valid(i_s1_read || i_s1_fill),
      .i_rd_set  (i_s1_set),
      .i_set     (i_s2_set),
      .o_row     (o_hot_row),
      .i_wr_valid(i_hot_write),
      .i_wr_set  (i_s2_set),
      .i_wr_row  (i_hot_row)
  );

  // entry RAMs, read in every way, written by a fill or a migration commit
  for (genvar w = 0; w < META_WAYS; w++) begin : g_entry
    logic enable;
    assign enable = i_s2_read || i_entry_write[w];

    bic_ram_1p #(
        .WIDTH       (ENTRY_W),
        .DEPTH       (SETS),
        .FALL_CAPTURE(RAM_CAPTURE_ALL)
    ) u_entry (
        .i_clk  (i_clk),
        .i_en   (enable),
        .i_we   (i_entry_write[w]),
        .i_addr (i_s2_set),
        .i_wdata(i_entry_wdata),
        .o_rdata(o_entry[w])
    );
  end

  // set state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      for (int s = 0; s < SETS; s++) begin
        valid_r[s] <= '0;
        dirty_r[s] <= '0;
        pin_r[s] <= '0;
        pin_host_r[s] <= '0;
      end
    end else begin
      if (i_row_write) begin
        valid_r[i_s2_set] <= i_next_valid;
        dirty_r[i_s2_set] <= i_next_dirty;
        pin_r[i_s2_set] <= i_next_pin;
        pin_host_r[i_s2_set] <= i_next_pin_host;
      end
      if (i_pin_apply) begin
        pin_r[i_pin_set][i_pin_way] <= 1'b1;
        pin_host_r[i_pin_set][i_pin_way] <= i_pin_host;
      end
    end
  end

  assign o_valid = valid_r[i_s2_set];
  assign o_dirty = dirty_r[i_s2_set];
  assign o_pin = pin_r[i_s2_set];
  assign o_pin_host = pin_host_r[i_s2_set];
  assign o_flush_dirty = valid_r[i_flush_set] & dirty_r[i_flush_set];

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_write |-> (i_next_pin & ~o_pin) == '0)
  else $error("bic_meta_cache: pin set outside stage 3");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_write |-> $countones(
      o_pin
  ) <= HOST_PIN_MAX && $countones(
      o_pin & ~o_pin_host
  ) <= POLICY_PIN_MAX)
  else $error("bic_meta_cache: pin limits exceeded");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pin_apply |-> !pin_r[i_pin_set][i_pin_way])
  else $error("bic_meta_cache: stage 3 pin of a way that is already pinned");
`endif

endmodule
