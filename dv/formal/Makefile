SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c

ROOT := $(abspath ../..)
BUILD := $(ROOT)/build/formal
RTL := $(ROOT)/rtl

PROOFS := bic_alloc bic_host_order
TASKS := prove cover
PROOF_TIMEOUT ?= 1800
SEEDS ?= 1 2 3

ALLOC_SRC := $(RTL)/pkg/bic_pkg.sv $(RTL)/common/bic_rr_arb.sv $(RTL)/alloc/bic_alloc_pool.sv \
	$(RTL)/alloc/bic_alloc.sv bic_alloc_formal.sv bic_alloc_formal_tb.sv
HOST_SRC := $(RTL)/pkg/bic_pkg.sv $(RTL)/host/bic_host_pkg.sv $(RTL)/common/bic_fifo.sv \
	$(RTL)/common/bic_ram_1r1w.sv $(RTL)/host/bic_host_axi_prio.sv $(RTL)/host/bic_host_axi_alloc.sv \
	$(RTL)/host/bic_host_axi_queue.sv $(RTL)/host/bic_host_axi_check.sv $(RTL)/host/bic_host_axi_order.sv \
	$(RTL)/host/bic_host_axi_rd.sv $(RTL)/host/bic_host_axi_stream.sv \
	$(RTL)/host/bic_host_axi_wr.sv $(RTL)/host/bic_host_axi.sv \
	bic_host_order_formal.sv bic_host_order_formal_tb.sv

VFLAGS := --binary --timing --assert -j 4 --x-assign unique --x-initial unique -Wall \
	--MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

SIMS := $(BUILD)/sim_alloc/Vbic_alloc_formal_tb $(BUILD)/sim_host/Vbic_host_order_formal_tb

.PHONY: formal proofs formal-sim clean FORCE

formal: proofs formal-sim

RUNS := $(foreach proof,$(PROOFS),$(foreach task,$(TASKS),$(proof).$(task)))

# every task must end in PASS; a failed, undecided or timed-out run fails the target. The
# tasks use one core each and can run side by side (make -j).
proofs: $(RUNS:%=$(BUILD)/%.result)
	@cat $^ > $(BUILD)/summary.txt
	@cat $(BUILD)/summary.txt
	@! grep -q '^[a-z_]* *[a-z]* *FAIL ' $(BUILD)/summary.txt

$(BUILD)/%.result: FORCE
	@mkdir -p $(BUILD)
	@proof=$(basename $*); task=$(patsubst .%,%,$(suffix $*)); dir=$(BUILD)/$${proof}_$${task}; \
	start=$$(date +%s); \
	if timeout $(PROOF_TIMEOUT) sby -f $$proof.sby -d $$dir $$task > $$dir.log 2>&1; then \
		result=PASS; \
	else \
		result=FAIL; \
	fi; \
	end=$$(date +%s); \
	{ printf '%-16s %-6s %-5s %6d s\n' $$proof $$task $$result $$((end - start)); \
	grep -E 'summary: .*(failed|reached|unreached|assert)' $$dir.log | sed 's/^.*summary: /    /' || true; } > $@

FORCE:

$(BUILD)/sim_alloc/Vbic_alloc_formal_tb: $(ALLOC_SRC)
	@mkdir -p $(dir $@)
	verilator $(VFLAGS) --top-module bic_alloc_formal_tb -Mdir $(dir $@) $(ALLOC_SRC) \
		> $(BUILD)/sim_alloc.build.log 2>&1 || { tail -n 40 $(BUILD)/sim_alloc.build.log; exit 1; }

# the harness builds only the AXI half of the host port, so the park kinds of the host
# package, used by the request pipeline, are unused here
$(BUILD)/sim_host/Vbic_host_order_formal_tb: $(HOST_SRC)
	@mkdir -p $(dir $@)
	verilator $(VFLAGS) -Wno-UNUSEDPARAM --top-module bic_host_order_formal_tb -Mdir $(dir $@) $(HOST_SRC) \
		> $(BUILD)/sim_host.build.log 2>&1 || { tail -n 40 $(BUILD)/sim_host.build.log; exit 1; }

# the same properties as concurrent assertions under random stimulus
formal-sim: $(SIMS)
	@status=0; \
	for sim in $(SIMS); do \
		name=$$(basename $$sim); \
		for seed in $(SEEDS); do \
			log=$(BUILD)/$$name.$$seed.log; \
			if $$sim +seed=$$seed > $$log 2>&1 && grep -q '^PASS' $$log; then \
				echo "PASS $$name seed $$seed"; \
			else \
				echo "FAIL $$name seed $$seed ($$log)"; status=1; \
			fi; \
		done; \
	done; \
	exit $$status

clean:
	rm -rf $(BUILD)
