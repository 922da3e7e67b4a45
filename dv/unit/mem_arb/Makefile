ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD := $(ROOT)/build/unit_mem_arb
RTL := $(ROOT)/rtl/pkg/bic_pkg.sv $(ROOT)/rtl/common/bic_rr_arb.sv $(ROOT)/rtl/mem/bic_mem_arb.sv
TB := $(ROOT)/dv/unit/mem_arb/tb_mem_arb.sv
SEED ?= 1

VFLAGS := --binary --timing --assert -j 2 --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style --top-module tb_mem_arb --Mdir $(BUILD)/obj

.PHONY: test build clean

# a run that stops before its summary counts as one failure
test: build
	@cd $(BUILD) && ( ./obj/Vtb_mem_arb +seed=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2 \
		> run.log 2>&1 ; echo $$? > run.status ) ; \
	grep -v -E '^[0-9]+ passed, [0-9]+ failed$$' run.log | head -40 ; \
	line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' run.log | tail -1) ; \
	if [ -z "$$line" ] || [ "$$(cat run.status)" != 0 ]; then \
		echo "0 passed, 1 failed" ; exit 1 ; fi ; \
	echo "$$line" ; \
	echo "$$line" | grep -q ' 0 failed$$'

build: $(BUILD)/obj/Vtb_mem_arb

$(BUILD)/obj/Vtb_mem_arb: $(RTL) $(TB) Makefile
	mkdir -p $(BUILD)
	verilator $(VFLAGS) $(RTL) $(TB) > $(BUILD)/build.log 2>&1 || (tail -n 40 $(BUILD)/build.log; exit 1)

clean:
	rm -rf $(BUILD)
