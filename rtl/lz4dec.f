rtl/pkg/bic_pkg.sv
rtl/common/bic_fifo.sv
rtl/common/bic_ram_1p.sv
rtl/common/bic_ram_1r1w.sv
rtl/common/bic_rr_arb.sv
rtl/common/bic_skid.sv
rtl/lz4dec/bic_lz4_dec_pkg.sv
rtl/lz4dec/bic_lz4_dec.sv
rtl/lz4dec/bic_lz4_dec_exec.sv
rtl/lz4dec/bic_lz4_dec_fetch.sv
rtl/lz4dec/bic_lz4_dec_out.sv
rtl/lz4dec/bic_lz4_dec_parse.sv
rtl/lz4dec/bic_lz4_dec_plan.sv
rtl/lz4dec/bic_lz4_dec_runq.sv
