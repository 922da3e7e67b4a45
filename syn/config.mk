BIC_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
BIC_FILE_LIST ?= $(BIC_ROOT)/rtl/bic.f
BIC_FILE_LINES := $(shell grep -v -e '^[[:space:]]*//' -e '^[[:space:]]*\#' $(BIC_FILE_LIST))

export PLATFORM = asap7
export DESIGN_NAME ?= bic_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# sources from the design file list, as paths from the repository root
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export VERILOG_FILES = $(addprefix $(BIC_ROOT)/,$(filter-out +% -%,$(BIC_FILE_LINES)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(BIC_ROOT)/,$(patsubst +incdir+%,%,$(filter +incdir+%,$(BIC_FILE_LINES))))
export VERILOG_DEFINES = -D SYNTHESIS
export SDC_FILE = $(BIC_ROOT)/syn/constraint.sdc

# every macro the RAM wrappers can choose
BIC_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeram7_2048x39 \
  fakeram7_256x32 fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
  fakeram_256x128 fakeram_256x64 fakeram_512x8 fakeram_32x46 fakeram_64x20 fakeram_64x22 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(BIC_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(BIC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# empty, so the flow skips full-adder extraction and its platform adder map
export ADDER_MAP_FILE :=
