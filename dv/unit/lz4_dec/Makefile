ROOT  := $(abspath ../../..)
BUILD := $(ROOT)/build/unit_lz4_dec
CASES := $(ROOT)/dv/tests/cases
RTL   := $(ROOT)/rtl/pkg/bic_pkg.sv \
         $(ROOT)/rtl/common/bic_fifo.sv \
         $(ROOT)/rtl/common/bic_ram_1r1w.sv \
         $(ROOT)/rtl/lz4dec/bic_lz4_dec_pkg.sv \
         $(ROOT)/rtl/lz4dec/bic_lz4_dec_fetch.sv \
         $(ROOT)/rtl/lz4dec/bic_lz4_dec_parse.sv \
         $(ROOT)/rtl/lz4dec/bic_lz4_dec_runq.sv \
         $(ROOT)/rtl/lz4dec/bic_lz4_dec_plan.sv \
         $(ROOT)/rtl/lz4dec/bic_lz4_dec_exec.sv \
         $(ROOT)/rtl/lz4dec/bic_lz4_dec_out.sv \
         $(ROOT)/rtl/lz4dec/bic_lz4_dec.sv
TB    := $(abspath tb_lz4_dec.cpp) $(CASES)/corpus_gen.c

# the RAM wrappers run on the macro models, so the macro path of the wrappers is simulated
MACROS := $(wildcard $(ROOT)/dv/macros/fakeregfile_*.v)

VFLAGS := --cc --exe --build -j 4 --assert --x-assign unique --x-initial unique +define+BIC_RAM_MACROS \
          -Wno-fatal -Wno-lint -Wno-style --top-module bic_lz4_dec \
          -CFLAGS "-O2 -I$(CASES)" -LDFLAGS "-llz4 -lm" -Mdir $(BUILD) -o Vbic_lz4_dec

.PHONY: test build clean

test: build
	$(BUILD)/Vbic_lz4_dec +verilator+seed+7 +verilator+rand+reset+2 | tee $(BUILD)/run.log
	@tail -n 1 $(BUILD)/run.log | grep -q ' 0 failed' || (echo "unit lz4_dec test failed"; exit 1)

build: $(BUILD)/Vbic_lz4_dec

$(BUILD)/Vbic_lz4_dec: $(RTL) $(MACROS) $(TB)
	mkdir -p $(BUILD)
	verilator $(VFLAGS) $(RTL) $(MACROS) $(TB)

clean:
	rm -rf $(BUILD)
