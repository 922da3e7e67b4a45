ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD := $(ROOT)/build/unit_policy
RTL := $(ROOT)/rtl/pkg/bic_pkg.sv \
	$(ROOT)/rtl/policy/bic_policy_pkg.sv \
	$(ROOT)/rtl/policy/bic_policy_cand.sv $(ROOT)/rtl/policy/bic_policy_scan.sv \
	$(ROOT)/rtl/policy/bic_policy.sv
TB := $(ROOT)/dv/unit/policy/tb_policy.sv
SEED ?= 1

VFLAGS := --binary --timing --assert -j 4 --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style --top-module tb_policy \
	--MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" --Mdir $(BUILD)/obj

.PHONY: test build lint clean

# a run that stops before its summary counts as one failure
test: build
	@cd $(BUILD) && ( ./Vtb_policy +verilator+seed+$(SEED) +verilator+rand+reset+2 \
		> run.log 2>&1 ; echo $$? > run.status ) ; \
	grep -v -E '^[0-9]+ passed, [0-9]+ failed$$' run.log | grep -v '^- ' | head -200 ; \
	line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' run.log | tail -1) ; \
	if [ -z "$$line" ] || [ "$$(cat run.status)" != 0 ]; then \
		echo "0 passed, 1 failed" ; exit 1 ; fi ; \
	echo "$$line" ; \
	echo "$$line" | grep -q ' 0 failed$$'

build: $(BUILD)/Vtb_policy

$(BUILD)/Vtb_policy: $(RTL) $(TB) $(ROOT)/dv/unit/policy/Makefile
	mkdir -p $(BUILD)
	verilator $(VFLAGS) $(RTL) $(TB) -o ../Vtb_policy > $(BUILD)/build.log 2>&1 \
		|| (tail -n 40 $(BUILD)/build.log ; exit 1)

lint:
	verilator --lint-only -Wall $(RTL) --top-module bic_policy
	verilator --lint-only -Wall -DSYNTHESIS $(RTL) --top-module bic_policy
	slang -Werror $(RTL) --top bic_policy
	slang -Werror -DSYNTHESIS $(RTL) --top bic_policy

clean:
	rm -rf $(BUILD)
