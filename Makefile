SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all

TOP ?= bic_top
FILE_LIST ?= rtl/bic.f
BUILD ?= build
MACRO_MODELS := $(sort $(wildcard dv/macros/*.v))

export TMPDIR := /tmp
# FLOW_HOME, the flow folder of OpenROAD-flow-scripts, comes from the environment
export FLOW_HOME

# Verilator's C++ goes through ccache, so a planted-fault copy, which differs from the test
# build in one line, compiles only the files that line reaches
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
endif

SYN_DIR := $(abspath $(BUILD)/syn)
FLOW_ARGS := -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYN_DIR)

.PHONY: all lint lint-verilator lint-slang test elab size mutants coverage model formal formal-sim synth synth-timing flow-home gl pnr clean

all: lint test elab mutants coverage formal

# every shipped build: the block, and the units built and tested alone
BUILDS := rtl/bic.f:bic_top rtl/lz4dec.f:bic_lz4_dec rtl/lz4enc.f:bic_lz4_enc \
  rtl/policy.f:bic_policy

# lint both views of each build, simulation and synthesis with the macro models; the
# synthesis view waives UNUSEDSIGNAL because signals read only by assertions are unused
# once the assertions are compiled out, and the simulation view still checks them
lint: lint-verilator lint-slang

lint-verilator:
	for build in $(BUILDS); do \
	  list=$${build%%:*}; top=$${build##*:}; \
	  verilator --lint-only -Wall -f $$list --top-module $$top; \
	  verilator --lint-only -Wall -Wno-UNUSEDSIGNAL -DSYNTHESIS -f $$list $(MACRO_MODELS) \
	    --top-module $$top; \
	done

lint-slang:
	for build in $(BUILDS); do \
	  list=$${build%%:*}; top=$${build##*:}; \
	  slang -Werror -f $$list --top $$top; \
	  slang -Werror -DSYNTHESIS -f $$list $(MACRO_MODELS) --top $$top; \
	done

test:
	@if [ ! -f dv/Makefile ]; then echo "test: dv/Makefile is missing, no tests can run"; exit 1; fi
	$(MAKE) -C dv test

# every build, then no combinational path from an input to an output of the block
elab:
	for build in $(BUILDS); do \
	  list=$${build%%:*}; top=$${build##*:}; \
	  mkdir -p $(BUILD)/elab/$$top; \
	  ELAB_TOP=$$top ELAB_FILE_LIST=$$list ELAB_DIR=$(BUILD)/elab/$$top \
	    yosys -q -l $(BUILD)/elab/$$top/elab.log -c scripts/elab.tcl; \
	done
	ELAB_TOP=$(TOP) ELAB_DIR=$(BUILD)/elab/$(TOP) yosys -q -c scripts/io_paths.tcl

# generic gates, flop bits and macros per unit of the block, without technology mapping
size:
	mkdir -p $(BUILD)/size
	SIZE_DIR=$(BUILD)/size yosys -q -l $(BUILD)/size/size.log -c scripts/unit_size.tcl

# planted faults of the units listed in dv/mutants/enabled_units.txt
mutants:
	bash scripts/mutants.sh run

# line and branch coverage of rtl/ over the top-level test list, in a build of its own
COV_BUILD := $(abspath $(BUILD))/cov
COV_JOBS ?= 8

coverage:
	rm -rf $(COV_BUILD)/dv/logs
	$(MAKE) -C dv build COVERAGE=1 BUILD_ROOT=$(COV_BUILD)
	$(MAKE) -C dv -k -j$(COV_JOBS) run-tests COVERAGE=1 BUILD_ROOT=$(COV_BUILD) || true
	bash scripts/coverage.sh $(COV_BUILD)/dv/logs

# bounded SymbiYosys proofs and the same properties as concurrent assertions in Verilator
FORMAL_JOBS ?= 4

formal:
	$(MAKE) -C dv/formal -j$(FORMAL_JOBS) formal

formal-sim:
	$(MAKE) -C dv/formal formal-sim

model:
	@if [ ! -f dv/protocol/run.sh ]; then echo "model: dv/protocol/run.sh is missing"; exit 1; fi
	bash dv/protocol/run.sh

# synthesis at full size, then setup paths at the slow corner before placement
synth: flow-home
	mkdir -p $(SYN_DIR)
	$(MAKE) $(FLOW_ARGS) synth
	$(MAKE) synth-timing

synth-timing: flow-home
	$(MAKE) $(FLOW_ARGS) run RUN_SCRIPT=$(abspath scripts/synth_timing.tcl) RUN_LOG_NAME_STEM=synth_timing

# the synthesized netlist in Icarus, twice: from every flop and RAM bit unknown through
# reset, with the library's cell models, and then with flops that start at random values
# through reset and host traffic checked against the reference model and liblz4
GL_NETLIST ?= $(SYN_DIR)/results/asap7/$(TOP)/base/1_2_yosys.v
GL_CELLS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_TIMEOUT ?= 7200
# a waveform for tracing an X, for example GL_DUMP_SCOPE=u_top.u_host
# GL_ARGS="+gl_dump=build/gl/x.fst +gl_dump_from=880 +gl_dump_to=920 -fst"
GL_DUMP_SCOPE ?=
GL_ARGS ?=
GL_DIR := $(BUILD)/gl
GL_MODEL := dv/model/bic_model.c dv/model/bic_cold.c dv/model/bic_dram.c dv/model/bic_line_map.c \
  dv/tests/cases/corpus_gen.c
GL_LIBRARY := $(wildcard $(GL_CELLS)/*RVT*.v) $(GL_CELLS)/empty.v
GL_TWO_STATE := $(foreach file,$(GL_LIBRARY),$(if $(findstring _SEQ_,$(file)),,$(file))) dv/gl/bic_gl_dff.v

# compile and run one image: name, cell models, run arguments
define gl_run
	start=$$(date +%s); \
	iverilog -g2012 $(if $(GL_DUMP_SCOPE),-DGL_DUMP_SCOPE=$(GL_DUMP_SCOPE)) -o $(GL_DIR)/$(1).vvp -s bic_gl_tb \
	  dv/gl/bic_gl_tb.sv $(GL_NETLIST) $(2) $(MACRO_MODELS) > $(GL_DIR)/$(1).compile.log 2>&1 || \
	  { tail -20 $(GL_DIR)/$(1).compile.log; exit 1; }; \
	echo "gl $(1): $$(iverilog -V 2>&1 | head -1), compiled in $$(( $$(date +%s) - start )) s"
	start=$$(date +%s); status=0; \
	timeout $(GL_TIMEOUT) stdbuf -oL vvp -n $(GL_DIR)/$(1).vvp $(3) $(GL_ARGS) | \
	  tee $(GL_DIR)/$(1).log || status=$$?; \
	echo "gl $(1): $$(vvp -V 2>&1 | head -1), $$(( $$(date +%s) - start )) s wall, exit status $$status" | \
	  tee -a $(GL_DIR)/$(1).log
	grep -q "^GL PASS" $(GL_DIR)/$(1).log
endef

gl: flow-home
	@if [ ! -f $(GL_NETLIST) ]; then echo "gl: no netlist at $(GL_NETLIST), run make synth first"; exit 1; fi
	mkdir -p $(GL_DIR)/files
	$(CC) -O2 -std=gnu11 -Wall -Wextra -I$$(verilator --getenv VERILATOR_ROOT)/include/vltstd -Idv/model \
	  -Idv/tests/cases -o $(GL_DIR)/bic_gl_gen dv/gl/bic_gl_gen.c $(GL_MODEL) -llz4 -lm
	$(GL_DIR)/bic_gl_gen $(GL_DIR)/files
	$(call gl_run,reset,$(GL_LIBRARY),+gl_reset_only)
	$(call gl_run,traffic,$(GL_TWO_STATE),+gl_dir=$(GL_DIR)/files)

# Layout goes unit by unit, because the block is far past the 40,000 cells at which the
# stock flow takes a block whole. Each row of syn/pnr_units.txt names a layout, the module it
# is made of, its core utilization and the parameters it is built with, and a unit past
# 40,000 cells is laid out by its sub-units.
PNR_TABLE := syn/pnr_units.txt
PNR_UNITS ?= $(shell awk '!/^\#/ && NF { print $$1 }' $(PNR_TABLE))
PNR_DIR := $(abspath $(BUILD)/pnr)

# Layouts run PNR_JOBS at a time, each with the flow's own thread count (NUM_CORES, every
# core by default). The detailed router of a layout past PNR_ALONE_CELLS cells took 9 to
# 17 GB, so at most PNR_ROUTE_SLOTS such layouts route at once.
PNR_JOBS ?= 3
PNR_ALONE_CELLS ?= 20000
PNR_ROUTE_SLOTS ?= 1
PNR_ROWS := $(addprefix pnr-row-,$(PNR_UNITS))

.PHONY: $(PNR_ROWS)

# every unit is laid out even when one fails, then the report fails on any miss
pnr: flow-home
	status=0; \
	$(MAKE) -k -j$(PNR_JOBS) $(PNR_ROWS) || status=1; \
	bash scripts/pnr_report.sh $(PNR_DIR) $(PNR_UNITS) || status=1; \
	exit $$status

$(PNR_ROWS): pnr-row-%: flow-home
	bash scripts/pnr_row.sh $* $(PNR_TABLE) $(PNR_DIR) $(abspath syn/config.mk) \
	  $(abspath scripts/pnr_corners.tcl) $(PNR_ALONE_CELLS) $(PNR_ROUTE_SLOTS)

flow-home:
	@if [ ! -d "$(FLOW_HOME)/platforms/asap7" ]; then \
	  echo "FLOW_HOME does not name the flow folder of OpenROAD-flow-scripts"; exit 1; fi

clean:
	rm -rf $(BUILD)
