rtl/pkg/bic_pkg.sv
rtl/common/bic_fifo.sv
rtl/common/bic_ram_1p.sv
rtl/common/bic_ram_1r1w.sv
rtl/common/bic_rr_arb.sv
rtl/common/bic_skid.sv
rtl/lz4enc/bic_lz4_enc_pkg.sv
rtl/lz4enc/bic_lz4_enc.sv
rtl/lz4enc/bic_lz4_enc_buf.sv
rtl/lz4enc/bic_lz4_enc_emit.sv
rtl/lz4enc/bic_lz4_enc_fetch.sv
rtl/lz4enc/bic_lz4_enc_hash.sv
rtl/lz4enc/bic_lz4_enc_match.sv
rtl/lz4enc/bic_lz4_enc_seqq.sv
rtl/lz4enc/bic_lz4_enc_stage.sv
