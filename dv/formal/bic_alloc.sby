[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 16
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL bic_pkg.sv bic_rr_arb.sv bic_alloc_pool.sv bic_alloc.sv bic_alloc_formal.sv --top bic_alloc_formal
prep -flatten -top bic_alloc_formal
opt -full
opt_clean -purge

[files]
../../rtl/pkg/bic_pkg.sv
../../rtl/common/bic_rr_arb.sv
../../rtl/alloc/bic_alloc_pool.sv
../../rtl/alloc/bic_alloc.sv
bic_alloc_formal.sv
