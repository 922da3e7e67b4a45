ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD := $(ROOT)/build/unit_meta
SOURCES := $(ROOT)/rtl/pkg/bic_pkg.sv $(sort $(wildcard $(ROOT)/rtl/common/*.sv)) \
	$(sort $(wildcard $(ROOT)/rtl/meta/*.sv)) $(ROOT)/dv/unit/meta_cache/tb_meta_cache.sv
SEED ?= 1

.PHONY: test build clean

test: $(BUILD)/Vtb_meta_cache
	@cd $(BUILD) && ( ./Vtb_meta_cache +verilator+seed+$(SEED) +verilator+rand+reset+2 \
		> run.log 2>&1 ; echo $$? > run.status ) ; \
	grep -E "^(test|  |ERROR|%)" run.log | head -200 ; \
	line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' run.log | tail -1) ; \
	if [ -z "$$line" ] || [ "$$(cat run.status)" != 0 ]; then \
		tail -5 run.log ; echo "0 passed, 1 failed" ; exit 1 ; fi ; \
	echo "$$line" ; \
	echo "$$line" | grep -q ' 0 failed$$'

build: $(BUILD)/Vtb_meta_cache

$(BUILD)/Vtb_meta_cache: $(SOURCES)
	mkdir -p $(BUILD)
	verilator --binary --timing -j 4 --assert --x-assign unique --x-initial unique \
		-Wno-fatal -Wno-lint -Wno-style --top-module tb_meta_cache \
		-CFLAGS -O2 --Mdir $(BUILD)/obj $(SOURCES) -o ../Vtb_meta_cache > $(BUILD)/build.log 2>&1 \
		|| (tail -40 $(BUILD)/build.log ; exit 1)

clean:
	rm -rf $(BUILD)
