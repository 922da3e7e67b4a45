ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD := $(ROOT)/build/unit_mig_copy
RTL := $(ROOT)/rtl/pkg/bic_pkg.sv $(ROOT)/rtl/lz4dec/bic_lz4_dec_pkg.sv \
	$(ROOT)/rtl/lz4enc/bic_lz4_enc_pkg.sv $(ROOT)/rtl/common/bic_fifo.sv \
	$(ROOT)/rtl/common/bic_ram_1r1w.sv $(ROOT)/rtl/migrate/bic_mig_copy_beats.sv \
	$(ROOT)/rtl/migrate/bic_mig_copy_promo.sv $(ROOT)/rtl/migrate/bic_mig_copy_stage.sv \
	$(ROOT)/rtl/migrate/bic_mig_copy.sv
MACROS := $(sort $(wildcard $(ROOT)/dv/macros/*.v))
TB := $(ROOT)/dv/unit/mig_copy/tb_mig_copy.sv
SEED ?= 1

VFLAGS := --binary --timing --assert -j 4 --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style --top-module tb_mig_copy \
	--MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" --Mdir $(BUILD)/obj

# the decoder and compressor packages hold constants of their own units, unused here
LINT_WAIVE := -Wno-UNUSEDPARAM

.PHONY: test build lint clean

# a run that stops before its summary counts as one failure
test: build
	@cd $(BUILD) && ( ./Vtb_mig_copy +seed=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2 \
		> run.log 2>&1 ; echo $$? > run.status ) ; \
	grep -v -E '^[0-9]+ passed, [0-9]+ failed$$' run.log | grep -v '^- ' | head -200 ; \
	line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' run.log | tail -1) ; \
	if [ -z "$$line" ] || [ "$$(cat run.status)" != 0 ]; then \
		echo "0 passed, 1 failed" ; exit 1 ; fi ; \
	echo "$$line" ; \
	echo "$$line" | grep -q ' 0 failed$$'

build: $(BUILD)/Vtb_mig_copy

$(BUILD)/Vtb_mig_copy: $(RTL) $(TB) $(ROOT)/dv/unit/mig_copy/Makefile
	mkdir -p $(BUILD)
	verilator $(VFLAGS) $(RTL) $(TB) -o ../Vtb_mig_copy > $(BUILD)/build.log 2>&1 \
		|| (tail -n 40 $(BUILD)/build.log ; exit 1)

lint:
	verilator --lint-only -Wall $(LINT_WAIVE) $(RTL) --top-module bic_mig_copy
	verilator --lint-only -Wall $(LINT_WAIVE) -Wno-UNUSEDSIGNAL -DSYNTHESIS $(RTL) $(MACROS) \
		--top-module bic_mig_copy
	slang -Werror $(RTL) --top bic_mig_copy
	slang -Werror -DSYNTHESIS $(RTL) $(MACROS) --top bic_mig_copy

clean:
	rm -rf $(BUILD)
