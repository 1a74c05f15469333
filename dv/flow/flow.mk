# Flow table: lint, unit testbenches, top-level tests and mutants
SWL_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

FLOW_DIR := $(SWL_ROOT)/dv/flow
FLOW_OUT := $(SWL_ROOT)/build/flow
FLOW_FILELIST := $(SWL_ROOT)/rtl/swl_flow.f
FLOW_SOURCES := $(FLOW_FILELIST) $(wildcard $(SWL_ROOT)/rtl/flow/*.sv $(SWL_ROOT)/rtl/common/*.sv \
  $(SWL_ROOT)/rtl/common/*.svh)
FLOW_BUILDS := large small
FLOW_NUMBER_large := 0
FLOW_NUMBER_small := 1
FLOW_NUMBER_reduced := 2
FLOW_JOBS ?= $(shell nproc)
FLOW_SEED ?= 7

.PHONY: flow-lint flow-lint-verilator flow-lint-slang
flow-lint: flow-lint-verilator flow-lint-slang

flow-lint-verilator:
	@for b in 0 1 2; do \
	  echo "flow-lint: verilator build $$b"; \
	  verilator --lint-only -Wall $(SWL_ROOT)/rtl/lint/verilator.vlt -f $(FLOW_FILELIST) \
	    --top-module swl_flow "-GBuild=2'd$$b" || exit 1; \
	done

flow-lint-slang:
	@for b in FlowLarge FlowSmall FlowReduced; do \
	  echo "flow-lint: slang $$b"; \
	  slang -f $(FLOW_FILELIST) --top swl_flow -G Build=$$b -Wextra $(SLANG_WAIVERS) \
	    --error-limit=20 -q || exit 1; \
	done

# Unit testbenches: dv/flow/unit/NAME/tb_swl_flow_NAME.sv, built against the
# whole file list. Each bench folder lists its runs in runs.txt, one
# "run-name plusargs" per line, plusargs separated by commas.
FLOW_UNIT_BENCHES := $(notdir $(patsubst %/,%,$(dir $(wildcard $(FLOW_DIR)/unit/*/tb_swl_flow_*.sv))))
FLOW_UNIT_OUT := $(FLOW_OUT)/unit
FLOW_UNIT_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -I$(SWL_ROOT)/dv/unit \
  --timescale 1ns/1ps --x-assign unique --x-initial unique

define FLOW_UNIT_RULES
$(FLOW_UNIT_OUT)/$(1)/$(2)/Vtb: $(wildcard $(FLOW_DIR)/unit/$(1)/*.sv $(FLOW_DIR)/unit/$(1)/*.svh) $(FLOW_SOURCES)
	@rm -f $$@
	@mkdir -p $$(@D)
	@echo "flow-unit: building $(1) $(2)"
	@verilator $(FLOW_UNIT_VFLAGS) -j $(FLOW_JOBS) -f $(FLOW_FILELIST) -I$(FLOW_DIR)/unit/$(1) \
	  $(FLOW_DIR)/unit/$(1)/tb_swl_flow_$(1).sv --top-module tb_swl_flow_$(1) -GBuild=$(FLOW_NUMBER_$(2)) \
	  --Mdir $$(@D)/obj -o Vtb > $$(@D)/build.log 2>&1 || { tail -n 30 $$(@D)/build.log; exit 1; }
	@cp $$(@D)/obj/Vtb $$@
endef

$(foreach u,$(FLOW_UNIT_BENCHES),$(foreach b,$(FLOW_BUILDS),$(eval $(call FLOW_UNIT_RULES,$(u),$(b)))))

FLOW_UNIT_BINS := $(foreach u,$(FLOW_UNIT_BENCHES),$(foreach b,$(FLOW_BUILDS),$(FLOW_UNIT_OUT)/$(u)/$(b)/Vtb))
FLOW_UNIT_RUNS = $(foreach u,$(FLOW_UNIT_BENCHES),$(foreach b,$(FLOW_BUILDS),\
  $(shell sed -n 's/^\([a-z0-9_]*\) *\(.*\)$$/\1:$(b):$(u):\2/p' $(FLOW_DIR)/unit/$(u)/runs.txt | tr -d ' ')))

.PHONY: flow-unit-build flow-unit-test
flow-unit-build:
	-@$(MAKE) -k -s -j4 --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(FLOW_UNIT_BINS)

flow-unit-test: flow-unit-build
	@KNOWN_FAILURES=$(FLOW_DIR)/unit/known_failures.txt \
	  $(SWL_ROOT)/dv/unit/run_unit.sh $(FLOW_UNIT_OUT) $(FLOW_SEED) $(FLOW_UNIT_RUNS)

-include $(FLOW_DIR)/tb/tb.mk
-include $(FLOW_DIR)/formal/formal.mk

# Mutants of the flow table's own table, in a work folder of their own
FLOW_MUTANTS_DIR := $(FLOW_DIR)/mutants
.PHONY: flow-mutants flow-mutants-draw
flow-mutants-draw:
	@test -n "$(SEED)" || { echo "flow-mutants-draw: give the seed, as in SEED=1234"; exit 1; }
	@python3 $(MUTANTS_DIR)/draw.py --seed $(SEED) --count 30 --out $(FLOW_MUTANTS_DIR)/mutants.tsv \
	  --sources 'rtl/flow/*.sv' $(if $(filter 1,$(APPEND)),--append)

flow-mutants:
	@python3 $(MUTANTS_DIR)/run.py --table $(FLOW_MUTANTS_DIR)/mutants.tsv \
	  --waivers $(FLOW_MUTANTS_DIR)/waivers.tsv --known $(FLOW_MUTANTS_DIR)/known.tsv \
	  --out $(SWL_ROOT)/build/flow/mutants $(if $(MUTANTS_JOBS),-j $(MUTANTS_JOBS)) $(MUTANTS)

# Model self-test, unit testbenches, then the top-level tests
.PHONY: flow-test flow-ci
flow-test:
	@$(MAKE) --no-print-directory flow-model-test
	@$(MAKE) --no-print-directory flow-unit-test
	@$(MAKE) --no-print-directory flow-tb-test

flow-ci:
	@mkdir -p $(FLOW_OUT)
	@nice -n 19 $(MAKE) --no-print-directory flow-mutants > $(FLOW_OUT)/mutants.log 2>&1 & mutants=$$!; \
	status=0; for step in flow-lint flow-elab flow-test flow-coverage-gate flow-formal; do \
	  $(MAKE) --no-print-directory $$step || status=1; \
	done; wait $$mutants || status=1; cat $(FLOW_OUT)/mutants.log; exit $$status
