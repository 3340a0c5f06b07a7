export PLATFORM = asap7
export DESIGN_NICKNAME = fc_dig

FC_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
comma := ,

# a layout run may take one unit as its top, with parameters given as Name=value,Name=value
FC_TOP ?= fc_dig
FC_CHANNELS ?= 64
FC_PARAMS ?= Channels=$(FC_CHANNELS)

export DESIGN_NAME = $(FC_TOP)
export VERILOG_FILES = $(addprefix $(FC_ROOT)/,$(shell grep -v '^+' $(FC_ROOT)/rtl/fc_dig.f))
export VERILOG_INCLUDE_DIRS = $(FC_ROOT)/rtl
export VERILOG_DEFINES = -DFC_ASAP7_MACROS -DSYNTHESIS
export VERILOG_TOP_PARAMS = $(subst =, ,$(subst $(comma), ,$(FC_PARAMS)))
export SDC_FILE = $(FC_ROOT)/syn/dig/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
# every module keeps its hierarchy, so the synthesis report can give the cells of each unit
export SYNTH_MINIMUM_KEEP_SIZE = 0

# the counter rows of 32 and 64 channels exceed 4,096 bits and sit in register files
FC_MACROS = fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(FC_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(FC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export HOLD_SLACK_MARGIN = 20

export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE :=

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.50
export CORE_ASPECT_RATIO = 1
