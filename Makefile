SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all

TOP ?= bic_top
FILE_LIST ?= rtl/bic.f
BUILD ?= build
MACRO_MODELS := $(sort $(wildcard dv/macros/*.v))

export TMPDIR := /tmp
export FLOW_HOME ?= /opt/orfs/flow

SYN_DIR := $(abspath $(BUILD)/syn)
FLOW_ARGS := -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYN_DIR)

.PHONY: all lint lint-verilator lint-slang test elab model synth synth-timing pnr clean

all: lint test elab

# lint both views of the design, simulation and synthesis with the macro models
lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall -f $(FILE_LIST) --top-module $(TOP)
	verilator --lint-only -Wall -DSYNTHESIS -f $(FILE_LIST) $(MACRO_MODELS) --top-module $(TOP)

lint-slang:
	slang -Werror -f $(FILE_LIST) --top $(TOP)
	slang -Werror -DSYNTHESIS -f $(FILE_LIST) $(MACRO_MODELS) --top $(TOP)

test:
	@if [ ! -f dv/Makefile ]; then echo "test: dv/Makefile is missing, no tests can run"; exit 1; fi
	$(MAKE) -C dv test

elab:
	mkdir -p $(BUILD)/elab
	ELAB_TOP=$(TOP) ELAB_FILE_LIST=$(FILE_LIST) ELAB_DIR=$(BUILD)/elab \
	  yosys -q -l $(BUILD)/elab/elab.log -c scripts/elab.tcl

model:
	@if [ ! -f dv/protocol/run.sh ]; then echo "model: dv/protocol/run.sh is missing"; exit 1; fi
	bash dv/protocol/run.sh

# synthesis at full size, then setup paths at the slow corner before placement
synth:
	mkdir -p $(SYN_DIR)
	$(MAKE) $(FLOW_ARGS) synth
	$(MAKE) synth-timing

synth-timing:
	$(MAKE) $(FLOW_ARGS) run RUN_SCRIPT=$(abspath scripts/synth_timing.tcl) RUN_LOG_NAME_STEM=synth_timing

pnr:
	mkdir -p $(SYN_DIR)
	$(MAKE) $(FLOW_ARGS)

clean:
	rm -rf $(BUILD)
