ROOT  := $(abspath ../../..)
BUILD := $(ROOT)/build/unit_hazard
RTL   := $(ROOT)/rtl/pkg/bic_pkg.sv $(ROOT)/rtl/host/bic_host_pkg.sv \
         $(ROOT)/rtl/common/bic_fifo.sv $(ROOT)/rtl/common/bic_ram_1r1w.sv \
         $(ROOT)/rtl/host/bic_hazard_table.sv $(ROOT)/rtl/host/bic_hazard_slots.sv \
         $(ROOT)/rtl/host/bic_host_pipe_decide.sv $(ROOT)/rtl/host/bic_host_pipe_load.sv \
         $(ROOT)/rtl/host/bic_host_pipe_log.sv \
         $(ROOT)/rtl/host/bic_host_pipe.sv
TB    := bic_hazard_tb.sv

# loops stay rolled in the model because unrolling the 128-entry table triples the C++ build
VFLAGS := --binary --timing --assert -j 4 --x-assign unique --x-initial unique \
          -Wno-fatal -Wno-lint -Wno-style --unroll-count 4 --top-module bic_hazard_tb \
          -CFLAGS -O2 -Mdir $(BUILD)

.PHONY: test build clean

# a run that stops before its summary counts as one failure
test: build
	@$(BUILD)/Vbic_hazard_tb +verilator+rand+reset+2 +verilator+quiet > $(BUILD)/run.log 2>&1; \
	status=$$?; \
	grep -v -E '^[0-9]+ passed, [0-9]+ failed$$' $(BUILD)/run.log; \
	line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(BUILD)/run.log || echo "0 passed, 1 failed"); \
	echo "$$line"; \
	[ $$status -eq 0 ] && echo "$$line" | grep -q ' 0 failed$$'

build: $(BUILD)/Vbic_hazard_tb

$(BUILD)/Vbic_hazard_tb: $(RTL) $(TB) Makefile
	mkdir -p $(BUILD)
	verilator $(VFLAGS) $(RTL) $(TB) > $(BUILD)/build.log 2>&1 || (tail -n 40 $(BUILD)/build.log; exit 1)

clean:
	rm -rf $(BUILD)
