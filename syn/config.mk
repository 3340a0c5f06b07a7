export PLATFORM = asap7
export DESIGN_NICKNAME = fc_cdu

FC_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
comma := ,

# a layout run may take one unit as its top, with parameters given as Name=value,Name=value
FC_TOP ?= fc_cdu
FC_LINKS ?= 32
FC_PARAMS ?= NumLinks=$(FC_LINKS)

export DESIGN_NAME = $(FC_TOP)
export VERILOG_FILES = $(addprefix $(FC_ROOT)/,$(shell grep -v '^+' $(FC_ROOT)/rtl/fc_cdu.f))
export VERILOG_INCLUDE_DIRS = $(FC_ROOT)/rtl
export VERILOG_DEFINES = -DFC_ASAP7_MACROS -DSYNTHESIS
export VERILOG_TOP_PARAMS = $(subst =, ,$(subst $(comma), ,$(FC_PARAMS)))
export SDC_FILE = $(FC_ROOT)/syn/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1

FC_MACROS = fakeram7_2048x39 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(FC_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(FC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
# the 20 register files of the hold queue find no tiling at 25 percent with 5 um halos
FC_HALO_fc_coinc_hold = 2 2
# the sorter contains the hold queue and its register files, so it gets the same halos
FC_HALO_fc_coinc = 2 2
export MACRO_PLACE_HALO = $(or $(FC_HALO_$(FC_TOP)),5 5)

# Overflow left by global routing around the register file macros is handed to the detailed
# router, whose DRC count decides the run.
export GLOBAL_ROUTE_ARGS = -congestion_iterations 30 -congestion_report_iter_step 5 -verbose \
  -allow_congestion
# The register file macros ask for 50 ps of hold on their write pins at BC, and the repair that
# stops at zero slack left such a path 0.7 ps short after routing, so hold is repaired to 20 ps.
export HOLD_SLACK_MARGIN = 20

export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE :=

# the macros of these units leave the macro placer no valid tiling at 40 percent
FC_UTIL_fc_calib = 25
FC_UTIL_fc_coinc_hold = 25
# and the same core, for the same reason
FC_UTIL_fc_coinc = 25
export PLACE_DENSITY = 0.50

# A core sized by utilization around the two synchronizer flops is narrower than one flip-flop,
# and a thin core leaves no room for the power straps, so this top gets a fixed die that holds
# two strap pitches each way.
FC_DIE_fc_rst_sync = 0 0 16.2 16.2
FC_CORE_fc_rst_sync = 1.08 1.08 15.12 15.12
ifneq ($(FC_DIE_$(FC_TOP)),)
export DIE_AREA = $(FC_DIE_$(FC_TOP))
export CORE_AREA = $(FC_CORE_$(FC_TOP))
else
export CORE_UTILIZATION = $(or $(FC_UTIL_$(FC_TOP)),40)
export CORE_ASPECT_RATIO = 1
endif
