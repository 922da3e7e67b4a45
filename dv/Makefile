ROOT := $(abspath ..)
BUILD_ROOT ?= $(ROOT)/build
override BUILD_ROOT := $(abspath $(BUILD_ROOT))
# RAM_MACROS=1 puts the RAM wrappers on the macro models of dv/macros, in a build of its own
RAM_MACROS ?= 0
ifeq ($(RAM_MACROS),1)
override BUILD := $(BUILD_ROOT)/dv_macros
else
override BUILD := $(BUILD_ROOT)/dv
endif
OBJ := $(BUILD)/obj
LOGS := $(BUILD)/logs
SIM := $(OBJ)/Vbic_tb_top
MODEL_LIB := $(BUILD)/libbic_model.a

VERILATOR ?= verilator
CC ?= gcc
JOBS ?= 8
TEST_TIMEOUT ?= 240

# the design file list, relative to the repository root
DESIGN_F ?= rtl/bic.f

TB_SRC := dv/tb/bic_tb.vlt dv/tb/bic_tb_if.sv dv/tb/bic_tb_pkg.sv dv/tb/bic_tb_top.sv
TB_DEPS := $(wildcard tb/*.sv tb/*.svh tb/*.vlt)
MODEL_SRC := $(wildcard model/*.c) tests/cases/corpus_gen.c
MODEL_OBJ := $(patsubst %.c,$(BUILD)/model/%.o,$(notdir $(MODEL_SRC)))
SVDPI_DIR := $(shell $(VERILATOR) --getenv VERILATOR_ROOT 2>/dev/null)/include/vltstd

VFLAGS := --binary --timing --assert -j 4 \
	--x-assign unique --x-initial unique \
	--top-module bic_tb_top -Idv/tb \
	-Mdir $(OBJ) -o Vbic_tb_top \
	--MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

ifeq ($(RAM_MACROS),1)
VFLAGS += +define+BIC_RAM_MACROS $(sort $(wildcard $(ROOT)/dv/macros/*.v))
endif

# the coverage build, with one data file per test next to its log
COVERAGE ?= 0
ifeq ($(COVERAGE),1)
VFLAGS += --coverage-line --coverage-user
COVERAGE_ARG = +verilator+coverage+file+$(LOGS)/$*.dat
# a coverage build simulates several times slower, so it gets a longer wall-clock limit
TEST_TIMEOUT = 900
else
# Every generated file is its own compile unit, so a planted-fault copy of the tree recompiles
# through ccache only the files that its line reaches. The test build itself compiles about a
# third longer for it.
VFLAGS += --output-groups 0
endif

# test list lines hold a name and a seed, and each run logs to name.seed.log
TESTLIST := tests/testlist.txt
KNOWN := tests/known_issues.txt
TEST_IDS := $(shell awk 'NF && $$1 !~ /^\#/ {print $$1 "." $$2}' $(TESTLIST))
TEST_LOGS := $(addprefix $(LOGS)/,$(addsuffix .log,$(TEST_IDS)))
UNITS := meta_cache hazard lz4_dec lz4_enc policy mig_copy mem_arb
UNIT_LOGS := $(patsubst %,$(BUILD)/unit_%.log,$(UNITS))

.PHONY: all build test run run-tests units clean FORCE

all: build

build: $(SIM)

MODEL_CFLAGS := -O2 -std=c11 -Wall -Wextra -fPIC -I$(SVDPI_DIR) -Itests/cases

$(BUILD)/model/%.o: model/%.c $(wildcard model/*.h) tests/cases/corpus_gen.h
	@mkdir -p $(dir $@)
	$(CC) $(MODEL_CFLAGS) -c $< -o $@

$(BUILD)/model/corpus_gen.o: tests/cases/corpus_gen.c tests/cases/corpus_gen.h
	@mkdir -p $(dir $@)
	$(CC) $(MODEL_CFLAGS) -c $< -o $@

$(MODEL_LIB): $(MODEL_OBJ)
	rm -f $@
	ar rcs $@ $^

# rebuild when the file list in use changes
$(BUILD)/design_list.txt: FORCE
	@mkdir -p $(BUILD)
	@echo "$(DESIGN_F)" | cmp -s - $@ || echo "$(DESIGN_F)" > $@

FORCE:

$(SIM): $(BUILD)/design_list.txt $(MODEL_LIB) $(TB_DEPS) $(shell grep -E '\.s?vh?$$' ../$(DESIGN_F) 2>/dev/null | sed 's|^|../|') ../$(DESIGN_F)
	@mkdir -p $(BUILD)
	@# verilator's own make does not see a changed model library, so the old binary is removed to force the link
	@rm -f $@
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) -f $(DESIGN_F) $(TB_SRC) -LDFLAGS "$(MODEL_LIB) -llz4 -lm" > $(BUILD)/build.log 2>&1 || \
		{ rm -f $(SIM); tail -40 $(BUILD)/build.log; exit 1; }

$(LOGS)/%.log: | $(SIM)
	@mkdir -p $(LOGS)
	@name=$(basename $*); seed=$(patsubst .%,%,$(suffix $*)); \
	if [ -x $(SIM) ]; then \
		timeout $(TEST_TIMEOUT) $(SIM) +test=$$name +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
			$(COVERAGE_ARG) > $@.tmp 2>&1; \
		echo "exit status $$?" >> $@.tmp; \
	else echo "simulator was not built" > $@.tmp; fi; \
	mv $@.tmp $@; \
	if grep -q "^RESULT PASS $$name $$seed" $@ && grep -q "^exit status 0" $@; then echo "PASS $$name $$seed"; \
	else echo "FAIL $$name $$seed ($@)"; fi; \
	grep "^MEASURE" $@ || true

run-tests: $(TEST_LOGS)

# one test on one seed, for example make run TEST=hot_random SEED=2; the status is 0 only on RESULT PASS
TEST ?=
SEED ?= 1
run: $(SIM)
	@if [ -z "$(TEST)" ]; then echo "run: give TEST=name (and SEED=n)"; exit 1; fi
	@mkdir -p $(LOGS)
	@log=$(LOGS)/$(TEST).$(SEED).log; \
	timeout $(TEST_TIMEOUT) $(SIM) +test=$(TEST) +seed=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2 \
		$(PLUSARGS) > $$log 2>&1; status=$$?; \
	echo "exit status $$status" >> $$log; \
	grep -E "^(ERROR|RESULT|MEASURE)" $$log | head -40; \
	if grep -q "^RESULT PASS $(TEST) $(SEED)$$" $$log && [ $$status -eq 0 ]; then echo "PASS $(TEST) $(SEED)"; \
	else echo "FAIL $(TEST) $(SEED) ($$log)"; exit 1; fi

$(BUILD)/unit_%.log:
	@mkdir -p $(BUILD)
	@if [ -f unit/$*/Makefile ]; then \
		$(MAKE) --no-print-directory -C unit/$* test BUILD=$(BUILD_ROOT)/unit_$* > $@.tmp 2>&1; \
		echo "exit status $$?" >> $@.tmp; \
	else echo "unit testbench unit/$* is missing" > $@.tmp; fi; \
	mv $@.tmp $@; \
	tail -3 $@ | sed "s|^|unit $*: |"

units: $(UNIT_LOGS)

# every test runs; tests named in the known-issues list (name, or name.seed for one seed) are reported but do not
# fail the target
test:
	@rm -rf $(LOGS) $(UNIT_LOGS)
	@$(MAKE) --no-print-directory -k -j$(JOBS) run-tests units || true
	@passed=0; failed=0; unexpected=0; \
	for id in $(TEST_IDS); do \
		name=$${id%.*}; seed=$${id##*.}; log=$(LOGS)/$$id.log; \
		if [ -f $$log ] && grep -q "^RESULT PASS $$name $$seed" $$log && grep -q "^exit status 0" $$log; then \
			passed=$$((passed + 1)); \
			if grep -qE "^$$name(\.$$seed)?[[:space:]]" $(KNOWN) 2>/dev/null; then echo "note: known issue $$name $$seed now passes"; fi; \
		else \
			failed=$$((failed + 1)); \
			if grep -qE "^$$name(\.$$seed)?[[:space:]]" $(KNOWN) 2>/dev/null; then echo "known issue: $$name $$seed failed"; \
			else echo "failed: $$name $$seed"; unexpected=$$((unexpected + 1)); fi; \
		fi; \
	done; \
	echo "measurements:"; cat $(LOGS)/*.log 2>/dev/null | grep "^MEASURE" | sed 's/^MEASURE /  /'; \
	for unit in $(UNITS); do \
		log=$(BUILD)/unit_$$unit.log; \
		counts=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log 2>/dev/null | tail -1); \
		unit_passed=0; unit_failed=0; \
		if [ -n "$$counts" ]; then \
			unit_passed=$$(echo $$counts | cut -d' ' -f1); unit_failed=$$(echo $$counts | cut -d' ' -f3); \
		fi; \
		if ! grep -q "^exit status 0" $$log && [ $$unit_failed -eq 0 ]; then unit_failed=1; fi; \
		passed=$$((passed + unit_passed)); \
		if [ $$unit_failed -gt 0 ]; then echo "failed: unit $$unit ($$log)"; fi; \
		failed=$$((failed + unit_failed)); unexpected=$$((unexpected + unit_failed)); \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$unexpected -eq 0 ]

clean:
	rm -rf $(BUILD)
