module bic_meta_check
  import bic_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */  // pool bounds only, and hotness is never checked
    input  cfg_t        i_cfg,
    input  meta_entry_t i_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        o_bad
);

  localparam int SUM_W = BLOCK_LEN_W + 2;
  localparam int LIMIT_W = PTR_W + 1;
  localparam logic [BLOCK_LEN_W-1:0] RAW_LEN = BLOCK_LEN_W'(BLOCK_BYTES);
  localparam logic [LIMIT_W-1:0] FRAME_UNITS = LIMIT_W'(UNITS_PER_FRAME);

  function automatic logic [SUM_W-1:0] class_bytes(input size_class_e size_class);
    case (size_class)
      CLASS_512: return SUM_W'(512);
      CLASS_1K:  return SUM_W'(1024);
      CLASS_1K5: return SUM_W'(1536);
      CLASS_2K:  return SUM_W'(2048);
      default:   return SUM_W'(3072);
    endcase
  endfunction

  logic              reserved_set;
  logic              class_over;
  logic              mig_bad;
  logic              any_len;
  logic              len_bad;
  logic [ SUM_W-1:0] len_sum;
  logic              frame_ok;
  logic              extent_ok;
  logic [POOL_W-1:0] extent_pool;
  logic [ PTR_W-1:0] frame_base;
  logic [   PTR_W:0] frame_limit;
  logic [ PTR_W-1:0] extent_base;
  logic [   PTR_W:0] extent_limit;
  logic [       2:0] frame_offset;
  logic [ PTR_W-1:0] extent_units;
  logic              zero_bad;
  logic              hot_bad;
  logic              cold_bad;

  // fields common to every tier
  assign reserved_set = (i_entry.rsvd_hi != '0) || (i_entry.rsvd_mid != '0) || i_entry.rsvd_lo;
  assign class_over = i_entry.size_class > CLASS_3K;
  assign mig_bad = (i_entry.mig != MIG_NONE) && (i_entry.mig != MIG_INCOMPRESSIBLE);

  // block lengths
  always_comb begin
    any_len = 1'b0;
    len_bad = 1'b0;
    len_sum = '0;
    for (int b = 0; b < BLOCKS_PER_PAGE; b++) begin
      any_len = any_len || (i_entry.len[b] != '0);
      len_bad = len_bad || (i_entry.len[b] == '0) || (i_entry.len[b] > RAW_LEN);
      len_sum = len_sum + SUM_W'(i_entry.len[b]);
    end
  end

  // frame pool bounds
  assign frame_base = i_cfg.pool[POOL_FRAME].base;
  assign frame_limit = i_cfg.pool[POOL_FRAME].limit;
  assign frame_offset = i_entry.loc[2:0] - frame_base[2:0];
  assign frame_ok = (i_entry.loc >= frame_base) &&
      ({1'b0, i_entry.loc} + FRAME_UNITS <= frame_limit) && (frame_offset == 3'd0);

  // extent pool of the size class
  assign extent_pool = POOL_W'(i_entry.size_class) + POOL_W'(1);
  assign extent_base = class_over ? i_cfg.pool[POOL_E3K].base : i_cfg.pool[extent_pool].base;
  assign extent_limit = class_over ? i_cfg.pool[POOL_E3K].limit : i_cfg.pool[extent_pool].limit;
  assign extent_units = PTR_W'(pool_units(extent_pool));
  assign extent_ok = (i_entry.loc >= extent_base) &&
      ({1'b0, i_entry.loc} + {1'b0, extent_units} <= extent_limit);

  // tier rules
  assign zero_bad = (i_entry.loc != '0) || (i_entry.size_class != CLASS_512) || any_len ||
      (i_entry.mig != MIG_NONE);
  assign hot_bad = !frame_ok || any_len || (i_entry.size_class != CLASS_512);
  assign cold_bad = !extent_ok || len_bad || (len_sum > class_bytes(i_entry.size_class)) ||
      (i_entry.mig != MIG_NONE);

  always_comb begin
    o_bad = reserved_set || class_over || mig_bad;
    case (i_entry.tier)
      TIER_ZERO: o_bad = o_bad || zero_bad;
      TIER_HOT:  o_bad = o_bad || hot_bad;
      TIER_COLD: o_bad = o_bad || cold_bad;
      default:   o_bad = 1'b1;
    endcase
  end

endmodule
