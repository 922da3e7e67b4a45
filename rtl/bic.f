rtl/pkg/bic_pkg.sv
rtl/lz4dec/bic_lz4_dec_pkg.sv
rtl/lz4enc/bic_lz4_enc_pkg.sv
rtl/host/bic_host_pkg.sv
rtl/common/bic_fifo.sv
rtl/common/bic_skid.sv
rtl/common/bic_rr_arb.sv
rtl/common/bic_ram_1p.sv
rtl/common/bic_ram_1r1w.sv
rtl/host/bic_host_axi_prio.sv
rtl/host/bic_host_axi_alloc.sv
rtl/host/bic_host_axi_queue.sv
rtl/host/bic_host_axi_check.sv
rtl/host/bic_host_axi_order.sv
rtl/host/bic_host_axi_rd.sv
rtl/host/bic_host_axi_stream.sv
rtl/host/bic_host_axi_wr.sv
rtl/host/bic_host_axi.sv
rtl/host/bic_hazard_slots.sv
rtl/host/bic_hazard_table.sv
rtl/host/bic_host_pipe_decide.sv
rtl/host/bic_host_pipe_load.sv
rtl/host/bic_host_pipe_log.sv
rtl/host/bic_host_pipe.sv
rtl/host/bic_host_cold.sv
rtl/host/bic_host_port.sv
rtl/meta/bic_meta_check.sv
rtl/meta/bic_meta_hot.sv
rtl/meta/bic_meta_mshr.sv
rtl/meta/bic_meta_wb.sv
rtl/meta/bic_meta_fill.sv
rtl/meta/bic_meta_flush.sv
rtl/meta/bic_meta_store.sv
rtl/meta/bic_meta_decide.sv
rtl/meta/bic_meta_cache.sv
rtl/mem/bic_mem_arb.sv
rtl/mem/bic_mem_ids.sv
rtl/mem/bic_mem_cap.sv
rtl/mem/bic_mem_split.sv
rtl/mem/bic_mem_rd.sv
rtl/mem/bic_mem_wr.sv
rtl/mem/bic_mem_port.sv
rtl/alloc/bic_alloc_pool.sv
rtl/alloc/bic_alloc.sv
rtl/policy/bic_policy_pkg.sv
rtl/policy/bic_policy_cand.sv
rtl/policy/bic_policy_scan.sv
rtl/policy/bic_policy.sv
rtl/lz4enc/bic_lz4_enc_buf.sv
rtl/lz4enc/bic_lz4_enc_emit.sv
rtl/lz4enc/bic_lz4_enc_fetch.sv
rtl/lz4enc/bic_lz4_enc_hash.sv
rtl/lz4enc/bic_lz4_enc_match.sv
rtl/lz4enc/bic_lz4_enc_seqq.sv
rtl/lz4enc/bic_lz4_enc_stage.sv
rtl/lz4enc/bic_lz4_enc.sv
rtl/migrate/bic_mig_copy_beats.sv
rtl/migrate/bic_mig_copy_promo.sv
rtl/migrate/bic_mig_copy_stage.sv
rtl/migrate/bic_mig_copy.sv
rtl/migrate/bic_migrate_pkg.sv
rtl/migrate/bic_migrate_port.sv
rtl/migrate/bic_migrate_dec.sv
rtl/migrate/bic_migrate_request.sv
rtl/migrate/bic_migrate_slot.sv
rtl/migrate/bic_migrate_ports.sv
rtl/migrate/bic_migrate.sv
rtl/lz4dec/bic_lz4_dec_fetch.sv
rtl/lz4dec/bic_lz4_dec_parse.sv
rtl/lz4dec/bic_lz4_dec_runq.sv
rtl/lz4dec/bic_lz4_dec_plan.sv
rtl/lz4dec/bic_lz4_dec_exec.sv
rtl/lz4dec/bic_lz4_dec_out.sv
rtl/lz4dec/bic_lz4_dec.sv
rtl/csr/bic_csr_init.sv
rtl/csr/bic_csr_cmd.sv
rtl/csr/bic_csr_log.sv
rtl/csr/bic_csr.sv
rtl/top/bic_tier.sv
rtl/top/bic_top.sv
