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

.PHONY: all lint test elab ci ci-mutants ci-test ci-coverage ci-lint ci-elab ci-formal model formal coverage mutants mutants-draw synth pnr gls clean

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
# once every lane has ended. The test lane builds the default configuration with coverage, so its
# runs give both the test verdicts and the coverage data. The test and mutant lanes run at the
# lowest priority, because each proof has a wall-clock limit that the builds beside it would
# otherwise use up. They still take every cycle the proofs leave.
CI_TIMES = $(BUILD)/ci_times.txt
TIME_FORMAT = %0R s wall, %0U s user, %0S s sys
stage = @mkdir -p $(BUILD); TIMEFORMAT="$(1): $(TIME_FORMAT)"; { time $(2) 2>&1; } 2>>$(CI_TIMES)

ci-mutants:
	$(call stage,mutants,nice -n 19 $(MAKE) --no-print-directory mutants)

ci-test:
	$(call stage,test,COVERAGE_OUT=$(abspath $(BUILD))/coverage nice -n 19 $(MAKE) --no-print-directory test)

ci-coverage: ci-test
	$(call stage,coverage,scripts/coverage.sh --report-only $(BUILD)/coverage)

ci-lint:
	$(call stage,lint,$(MAKE) --no-print-directory lint)

ci-elab: ci-lint
	$(call stage,elab,$(MAKE) --no-print-directory elab)

ci-formal:
	$(call stage,formal,$(MAKE) --no-print-directory formal)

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

# top-level rows build at this link count where their test passes there unmodified, and a row that
# survives it runs again at the full size
MUTANT_LINKS ?= 4

mutants:
	scripts/mutants.py run --units "$(MUTANT_UNITS)" --build $(BUILD)/mutants --jobs $(JOBS) --build-jobs 1 \
	  --links $(MUTANT_LINKS)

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
