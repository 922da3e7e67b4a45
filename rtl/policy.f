rtl/pkg/bic_pkg.sv
rtl/common/bic_fifo.sv
rtl/common/bic_ram_1p.sv
rtl/common/bic_ram_1r1w.sv
rtl/common/bic_rr_arb.sv
rtl/common/bic_skid.sv
rtl/policy/bic_policy_pkg.sv
rtl/policy/bic_policy_cand.sv
rtl/policy/bic_policy_scan.sv
rtl/policy/bic_policy.sv
