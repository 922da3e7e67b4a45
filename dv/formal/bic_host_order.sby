[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 9
cover: mode cover
cover: depth 12

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL bic_pkg.sv bic_host_pkg.sv bic_fifo.sv bic_ram_1r1w_free.sv bic_host_axi_prio.sv bic_host_axi_alloc.sv bic_host_axi_queue.sv bic_host_axi_check.sv bic_host_axi_order.sv bic_host_axi_rd.sv bic_host_axi_stream.sv bic_host_axi_wr.sv bic_host_axi.sv bic_host_order_formal.sv --top bic_host_order_formal
prep -flatten -top bic_host_order_formal
opt -full
opt_clean -purge

[files]
../../rtl/pkg/bic_pkg.sv
../../rtl/host/bic_host_pkg.sv
../../rtl/common/bic_fifo.sv
bic_ram_1r1w_free.sv
../../rtl/host/bic_host_axi_prio.sv
../../rtl/host/bic_host_axi_alloc.sv
../../rtl/host/bic_host_axi_queue.sv
../../rtl/host/bic_host_axi_check.sv
../../rtl/host/bic_host_axi_order.sv
../../rtl/host/bic_host_axi_rd.sv
../../rtl/host/bic_host_axi_stream.sv
../../rtl/host/bic_host_axi_wr.sv
../../rtl/host/bic_host_axi.sv
bic_host_order_formal.sv
