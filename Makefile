SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c

BUILD ?= build
JOBS ?= $(shell nproc)
FILELIST := rtl/fc_cdu.f
RTL_FILES := $(shell grep -v '^+' $(FILELIST))

# shipped build configurations: name and parameter overrides
CONFIGS := default nohist nodelayed minimal
PARAMS_default :=
PARAMS_nohist := HistEn=0
PARAMS_nodelayed := DelayedEn=0
PARAMS_minimal := HistEn=0 DelayedEn=0

# SYNCASYNCNET: the assertion macros sample rst_ni in disable iff, which verilator
# reports as a synchronous use of an asynchronous reset
VERILATOR_WAIVERS := -Wno-SYNCASYNCNET

.PHONY: all lint test elab ci model formal coverage mutants mutants-draw synth pnr gls clean

all: lint test elab

ci: lint test elab formal coverage mutants

lint: $(addprefix lint-,$(CONFIGS))

lint-%:
	verilator --lint-only -Wall $(VERILATOR_WAIVERS) -f $(FILELIST) --top-module fc_cdu \
	  $(addprefix -G,$(PARAMS_$*))
	slang -q --top fc_cdu -f $(FILELIST) $(addprefix -G ,$(PARAMS_$*))
	@echo "lint $*: clean"

elab: $(addprefix elab-,$(CONFIGS))

elab-%:
	@mkdir -p $(BUILD)/elab
	scripts/elab.sh $* "$(PARAMS_$*)" $(BUILD)/elab

# one compiler cache in the build folder serves every Verilator build of these targets
test coverage mutants: export OBJCACHE = $(if $(shell command -v ccache),ccache)
test coverage mutants: export CCACHE_DIR = $(abspath $(BUILD))/ccache
test coverage mutants: export CCACHE_BASEDIR = $(CURDIR)
test coverage mutants: export CCACHE_SLOPPINESS = pch_defines,time_macros,include_file_mtime,include_file_ctime

test:
	scripts/run_tests.sh $(BUILD)

model:
	scripts/model.sh $(BUILD)/model-check

formal:
	formal/run.sh $(BUILD)/formal

coverage:
	scripts/coverage.sh $(BUILD)/coverage

# units whose share of the mutant table is killed, proved equivalent or waived
MUTANT_UNITS ?= merge coinc hist ingress calib lor listmode csr

mutants:
	scripts/mutants.py run --units "$(MUTANT_UNITS)" --build $(BUILD)/mutants --jobs $(JOBS) --build-jobs 1

mutants-draw:
	scripts/mutants.py draw

synth:
	scripts/synth.sh $(BUILD)/synth

pnr:
	scripts/pnr.sh $(BUILD)/pnr

gls:
	scripts/gls.sh $(BUILD)/gls

clean:
	rm -rf $(BUILD)
