SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c

BUILD ?= build
JOBS ?= $(shell nproc)

# blocks: cdu (fc_cdu) and dig (fc_dig), both unless BLOCK names one
BLOCK ?= cdu dig
BLOCK_NAMES := cdu dig
$(if $(filter-out $(BLOCK_NAMES),$(BLOCK)),$(error BLOCK takes $(BLOCK_NAMES), not $(filter-out $(BLOCK_NAMES),$(BLOCK))))

BLOCKS := $(BLOCK)

# shipped build configurations of each block: name and parameter overrides
CONFIGS_cdu := default nohist nodelayed minimal reduced
CONFIGS_dig := dig_default dig_ch8
PARAMS_default :=
PARAMS_nohist := HistEn=0
PARAMS_nodelayed := DelayedEn=0
PARAMS_minimal := HistEn=0 DelayedEn=0
# the unit sizes of layout at reduced size
PARAMS_reduced := NumLinks=2 HistCacheLines=8 HistMaxFills=4 HistPendingDepth=8 HistInputDepth=8 \
  HistQueueDepth=2 CoincGroupMax=4 CoincHistDepth=128 CoincFovModules=4 LorSpanEntries=8
PARAMS_dig_default := Channels=64
PARAMS_dig_ch8 := Channels=8
CONFIGS := $(foreach block,$(BLOCKS),$(CONFIGS_$(block)))

# top module of the configuration in $*
top = $(if $(filter dig_%,$*),fc_dig,fc_cdu)

# SYNCASYNCNET: the assertion macros sample rst_ni in disable iff, which verilator
# reports as a synchronous use of an asynchronous reset
VERILATOR_WAIVERS := -Wno-SYNCASYNCNET

.PHONY: all lint test elab ci ci-mutants ci-test ci-coverage ci-lint ci-elab ci-formal model pileup-sweep formal coverage mutants mutants-draw synth pnr gls clean

all: lint test elab

ci:
	@mkdir -p $(BUILD)
	@rm -f $(CI_TIMES)
	@status=0; TIMEFORMAT="ci: $(TIME_FORMAT)"; \
	  { time $(MAKE) --no-print-directory -k -j 4 ci-mutants ci-coverage ci-formal ci-elab 2>&1 || status=$$?; } \
	  2>>$(CI_TIMES); \
	  cat $(CI_TIMES); \
	  exit $$status

# The stages of ci run side by side in four lanes, the longest first, and a failing stage fails ci
# once every lane has ended. The test lane builds the measured configuration of each block (the
# default of fc_cdu, ch8 of the digitizer) with coverage, so its runs give both the test verdicts
# and the coverage data. The test and mutant
# lanes run at the lowest priority, because each proof has a wall-clock limit that the builds
# beside it would otherwise use up. They still take every cycle the proofs leave.
CI_TIMES = $(BUILD)/ci_times.txt
TIME_FORMAT = %0R s wall, %0U s user, %0S s sys
stage = @mkdir -p $(BUILD); TIMEFORMAT="$(1): $(TIME_FORMAT)"; { time $(2) 2>&1; } 2>>$(CI_TIMES)

ci-mutants:
	$(call stage,mutants,nice -n 19 $(MAKE) --no-print-directory mutants)

ci-test:
	$(call stage,test,COVERAGE_OUT=$(abspath $(BUILD))/coverage nice -n 19 $(MAKE) --no-print-directory test)

ci-coverage: ci-test
	$(call stage,coverage,$(MAKE) --no-print-directory coverage COVERAGE_STAGE=--report-only)

ci-lint:
	$(call stage,lint,$(MAKE) --no-print-directory lint)

ci-elab: ci-lint
	$(call stage,elab,$(MAKE) --no-print-directory elab)

ci-formal:
	$(call stage,formal,$(MAKE) --no-print-directory formal)

lint: $(addprefix lint-,$(CONFIGS))

lint-%:
	@test -f rtl/$(top).f || { echo "lint $*: rtl/$(top).f not found"; exit 1; }
	verilator --lint-only -Wall $(VERILATOR_WAIVERS) $(wildcard rtl/$(top).vlt) -f rtl/$(top).f --top-module $(top) \
	  $(addprefix -G,$(PARAMS_$*))
	slang -q --top $(top) -f rtl/$(top).f $(addprefix -G ,$(PARAMS_$*))
	@echo "lint $*: clean"

elab: $(addprefix elab-,$(CONFIGS))

elab-%:
	@mkdir -p $(BUILD)/elab
	FILELIST=rtl/$(top).f TOP=$(top) scripts/elab.sh $* "$(PARAMS_$*)" $(BUILD)/elab

# one compiler cache in the build folder serves every Verilator build of these targets
test coverage mutants: export OBJCACHE = $(if $(shell command -v ccache),ccache)
test coverage mutants: export CCACHE_DIR = $(abspath $(BUILD))/ccache
test coverage mutants: export CCACHE_BASEDIR = $(CURDIR)
test coverage mutants: export CCACHE_SLOPPINESS = pch_defines,time_macros,include_file_mtime,include_file_ctime

test:
	scripts/run_tests.sh $(BUILD) "$(BLOCKS)"

model:
	scripts/model.sh $(BUILD)/model-check

# the digitizer's pile-up flagging measured on the reference model alone, SWEEP takes its options
pileup-sweep:
	@mkdir -p $(BUILD)/dig/sweep
	g++ -std=c++17 -O2 -Idv/dig/model -Idv/dig/tb dv/dig/model/sweep/pileup_sweep.cpp dv/dig/model/dig_model.cpp \
	  dv/dig/tb/sipm.cpp dv/dig/tb/pileup_pairs.cpp -o $(BUILD)/dig/sweep/pileup_sweep
	$(BUILD)/dig/sweep/pileup_sweep $(SWEEP)

formal:
	FORMAL_JOBS=$(JOBS) formal/run.sh $(BUILD)/formal

# COVERAGE_STAGE=--report-only reads the data that a test run with COVERAGE_OUT left
coverage:
	@status=0; $(foreach block,$(BLOCKS),\
	  scripts/coverage.sh $(COVERAGE_STAGE) --block $(block) $(BUILD)/coverage/$(block) || status=1;) \
	  exit $$status

# units of each block whose share of the mutant table is killed, proved equivalent or waived
MUTANT_UNITS_cdu ?= merge coinc hist ingress calib lor listmode csr
MUTANT_UNITS_dig ?= channel collect interp sort cascade link time csr

mutants:
	@status=0; $(foreach block,$(BLOCKS),\
	  scripts/mutants.py run --block $(block) --units "$(MUTANT_UNITS_$(block))" \
	    --build $(BUILD)/mutants/$(block) --jobs $(JOBS) || status=1;) \
	  exit $$status

# appends COUNT rows drawn from the lines of UNITS (every unit of the block when empty)
mutants-draw:
	@test "$(words $(BLOCK))" = 1 -a -n "$(COUNT)" || { echo "mutants-draw needs BLOCK=cdu or BLOCK=dig and COUNT"; exit 1; }
	scripts/mutants.py draw --block $(BLOCK) --units "$(UNITS)" --count $(COUNT)

synth:
	scripts/synth.sh $(BUILD)/synth "$(BLOCKS)"

pnr:
	scripts/pnr.sh $(BUILD)/pnr "$(BLOCKS)"

gls:
	scripts/gls.sh $(BUILD)/gls "$(BLOCKS)"

clean:
	rm -rf $(BUILD)
