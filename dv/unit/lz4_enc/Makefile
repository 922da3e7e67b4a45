ROOT  := $(abspath ../../..)
BUILD := $(ROOT)/build/unit_lz4_enc
CASES := $(ROOT)/dv/tests/cases
RTL   := $(ROOT)/rtl/pkg/bic_pkg.sv \
         $(ROOT)/rtl/common/bic_fifo.sv \
         $(ROOT)/rtl/common/bic_ram_1r1w.sv \
         $(ROOT)/rtl/lz4enc/bic_lz4_enc_pkg.sv \
         $(ROOT)/rtl/lz4enc/bic_lz4_enc_buf.sv \
         $(ROOT)/rtl/lz4enc/bic_lz4_enc_fetch.sv \
         $(ROOT)/rtl/lz4enc/bic_lz4_enc_hash.sv \
         $(ROOT)/rtl/lz4enc/bic_lz4_enc_match.sv \
         $(ROOT)/rtl/lz4enc/bic_lz4_enc_seqq.sv \
         $(ROOT)/rtl/lz4enc/bic_lz4_enc_emit.sv \
         $(ROOT)/rtl/lz4enc/bic_lz4_enc_stage.sv \
         $(ROOT)/rtl/lz4enc/bic_lz4_enc.sv
TB    := $(abspath tb_lz4_enc.cpp) $(CASES)/corpus_gen.c
VLT   := $(abspath tb_lz4_enc.vlt)

VFLAGS := --cc --exe --build -j 4 --assert --x-assign unique --x-initial unique \
          -Wno-fatal -Wno-lint -Wno-style --top-module bic_lz4_enc \
          -CFLAGS "-O2 -I$(CASES)" -LDFLAGS "-llz4 -lm" -Mdir $(BUILD) -o Vbic_lz4_enc

.PHONY: test build lint clean

test: build
	$(BUILD)/Vbic_lz4_enc +verilator+seed+7 +verilator+rand+reset+2 | tee $(BUILD)/run.log
	@tail -n 1 $(BUILD)/run.log | grep -q ' 0 failed' || (echo "unit lz4_enc test failed"; exit 1)

build: $(BUILD)/Vbic_lz4_enc

$(BUILD)/Vbic_lz4_enc: $(RTL) $(TB) $(VLT)
	mkdir -p $(BUILD)
	verilator $(VFLAGS) $(VLT) $(RTL) $(TB)

lint:
	verilator --lint-only -Wall --top-module bic_lz4_enc $(RTL)
	slang -Werror --top bic_lz4_enc $(RTL)

clean:
	rm -rf $(BUILD)
