BIC_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
# design file list, a path from the repository root
BIC_FILE_LIST ?= rtl/bic.f
BIC_FILE_PATH := $(BIC_ROOT)/$(BIC_FILE_LIST)
$(if $(wildcard $(BIC_FILE_PATH)),,$(error file list $(BIC_FILE_PATH) not found))
BIC_FILE_LINES := $(shell grep -v -e '^[[:space:]]*//' -e '^[[:space:]]*\#' $(BIC_FILE_PATH))

export PLATFORM = asap7
export DESIGN_NAME ?= bic_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# sources from the design file list, as paths from the repository root
# Slang reads the SystemVerilog that the default frontend cannot, and -noabc leaves the
# mapping to the flow's own abc pass with the platform's script.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export VERILOG_FILES = $(addprefix $(BIC_ROOT)/,$(filter-out +% -%,$(BIC_FILE_LINES)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(BIC_ROOT)/,$(patsubst +incdir+%,%,$(filter +incdir+%,$(BIC_FILE_LINES))))
export VERILOG_DEFINES = -D SYNTHESIS
export SDC_FILE = $(BIC_ROOT)/syn/constraint.sdc

# every macro the RAM wrappers can choose, because the flow refuses an array over 4,096 bits
BIC_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeram7_2048x39 \
  fakeram7_256x32 fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
  fakeram_256x128 fakeram_256x64 fakeram_512x8 fakeram_32x46 fakeram_64x20 fakeram_64x22 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(BIC_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(BIC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# corners, WC for synthesis and both for layout timing
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Before placement the reset port drives its loads as an ideal input, so the synthesis
# timing report gives its net the delay and leaf slew (ps, slow corner) of a buffer tree
# from the port to every flop of the whole block.
export RESET_TREE_DELAY = 900
export RESET_TREE_SLEW = 50

# floorplan and placement
# Each row of the unit table sets its own utilization. The density is the platform's.
# The macro halo of 2 um lets the small RAMs sit close, and the fake macros have no GDS.
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Hold is repaired with 30 ps to spare, because routing took up to 20 ps of BC hold slack
# from a layout repaired with 10 ps (the host fetch of the decompressor, at the write-data
# inputs of its macros).
export HOLD_SLACK_MARGIN = 30
export PRE_CTS_TCL = $(BIC_ROOT)/syn/pre_cts.tcl

# A few overflows left by global routing are passed on to the detailed router, whose
# DRC count decides the layout.
export GLOBAL_ROUTE_ARGS = -congestion_iterations 30 -congestion_report_iter_step 5 -verbose \
  -allow_congestion

# empty, so the flow skips full-adder extraction and its platform adder map
export ADDER_MAP_FILE :=

# The per-stage timing reports are skipped, because on a unit with thousands of port bits
# each one traces every path from the inputs and takes about ten minutes, five times in a
# run. Sign-off timing comes from scripts/pnr_corners.tcl, which also counts cells and area.
export SKIP_REPORT_METRICS = 1
