# Swellendam-LPM build and test entry points
SWL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
export SWL_ROOT
BUILD_DIR := $(SWL_ROOT)/build
FILELIST := $(SWL_ROOT)/rtl/swl_lpm.f
BUILDS := BuildLarge BuildSmall BuildReduced
JOBS ?= $(shell nproc)
HALF_JOBS := $(shell echo $$(( $(JOBS) > 1 ? $(JOBS) / 2 : 1 )))

.PHONY: all lint lint-verilator lint-slang test help
all: lint elab test

help:
	@echo "make lint      Verilator -Wall and slang on the three builds"
	@echo "make elab      synthesis read-in: no latch, loop, undriven or multiply driven net"
	@echo "make test      unit and top-level tests on both builds"
	@echo "make coverage  line and branch coverage of the top-level tests"
	@echo "make coverage-gate  coverage of the last make test against the gate"
	@echo "make synth     synthesis and timing of the three builds"
	@echo "make pnr       layout of the reduced build at both ASAP7 corners"
	@echo "make test-sim  top-level tests in the second simulator"
	@echo "make mutants   mutation run over the committed mutant table"
	@echo "make formal    proofs of the common blocks, the DRR, the read tracker and the update engine"
	@echo "make model     Murphi models of the update ordering (outside CI)"
	@echo "make equivalence  the reduced build's synthesized and routed netlists against the RTL (outside CI)"
	@echo "make gls       gate-level simulation of the reduced build's netlist (outside CI)"

# Lint
lint: lint-verilator lint-slang

lint-verilator:
	@for b in 0 1 2; do \
	  echo "lint: verilator build $$b"; \
	  verilator --lint-only -Wall $(SWL_ROOT)/rtl/lint/verilator.vlt -f $(FILELIST) \
	    --top-module swl_lpm "-GBuild=2'd$$b" || exit 1; \
	done

# Defaults kept in complete unique cases guard against unknown selects, and
# enum casts that slang calls useless are needed by Verilator's enum checks.
SLANG_WAIVERS := -Wno-case-redundant-default -Wno-useless-cast -Werror

lint-slang:
	@for b in $(BUILDS); do \
	  echo "lint: slang $$b"; \
	  slang -f $(FILELIST) --top swl_lpm -G Build=$$b -Wextra $(SLANG_WAIVERS) \
	    --error-limit=20 -q || exit 1; \
	done

# Layout views
# The register file macro's M4 obstruction stops 0.1 um short of its sides,
# where its power stripes end 24 nm from the signal pins, and the router then
# draws pin wires into that gap. We cover the whole macro on M4, as the RAM
# macro's view does.
MACRO_DIR := $(BUILD_DIR)/macros
REGFILE_LEF := $(FLOW_HOME)/platforms/asap7/lef/fakeregfile_128x64.lef

$(MACRO_DIR)/fakeregfile_128x64.lef: $(REGFILE_LEF)
	@mkdir -p $(@D)
	@sed 's/^    RECT 0.1 0 8.260 33.600 ;$$/    RECT 0 0 8.360 33.600 ;/' $< > $@.new
	@test "$$(grep -c '^    RECT 0 0 8.360 33.600 ;$$' $@.new)" = 4 || \
	  { echo "macros: the register file view has no M4 obstruction to widen"; exit 1; }
	@mv -f $@.new $@

include $(SWL_ROOT)/tools/tools.mk
include $(SWL_ROOT)/dv/model/model.mk
include $(SWL_ROOT)/dv/unit/unit.mk
include $(SWL_ROOT)/dv/tb/tb.mk
include $(SWL_ROOT)/dv/mutants/mutants.mk
include $(SWL_ROOT)/dv/formal/formal.mk
include $(SWL_ROOT)/dv/murphi/murphi.mk
include $(SWL_ROOT)/dv/flow/flow.mk
include $(SWL_ROOT)/tools/sim.mk
include $(SWL_ROOT)/tools/signoff.mk

# Model self-test, unit testbenches, then the top-level tests, whose closing
# line counts every top-level check
test:
	@$(MAKE) --no-print-directory model-selftest
	@$(MAKE) --no-print-directory unit-test
	@$(MAKE) --no-print-directory tb-test

# Line and branch coverage of the run that make test just made, against the gate
.PHONY: coverage-gate
coverage-gate:
	@verilator_coverage --write $(BUILD_DIR)/harness/coverage.dat $(BUILD_DIR)/harness/*/cov/*.dat
	@$(MAKE) --no-print-directory coverage-check

# Continuous integration: the command named in the README. The two blocks'
# suites run side by side, each printing its output when it ends. A mutant
# table needs only the sources, so it starts with the checks of its suite at
# nice 19 and takes the cores that they leave idle. Its time limits count
# processor time, so waiting does not stop a mutant. The proofs keep their
# place after the tests, because their limits are in wall-clock time.
.PHONY: ci lpm-ci ci-flow
lpm-ci:
	@mkdir -p $(BUILD_DIR)
	@nice -n 19 $(MAKE) --no-print-directory mutants > $(BUILD_DIR)/mutants.log 2>&1 & mutants=$$!; \
	status=0; for step in lint elab test coverage-gate formal; do \
	  $(MAKE) --no-print-directory $$step || status=1; \
	done; wait $$mutants || status=1; cat $(BUILD_DIR)/mutants.log; exit $$status

# The flow table's suite ends well before the LPM engine's, so its builds,
# test runs and mutants take half the cores
ci-flow:
	@$(MAKE) --no-print-directory flow-ci MUTANTS_JOBS=$(HALF_JOBS)

ci:
	@$(MAKE) --no-print-directory -j2 -Otarget lpm-ci ci-flow FLOW_JOBS=$(HALF_JOBS)
