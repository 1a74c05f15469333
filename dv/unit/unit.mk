# Unit testbenches: Verilator builds of both builds, runs on fixed seeds
SWL_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
FILELIST ?= $(SWL_ROOT)/rtl/swl_lpm.f

UNIT_DIR := $(SWL_ROOT)/dv/unit
UNIT_OUT := $(SWL_ROOT)/build/unit
UNIT_BENCHES := prio_select probe_sched update regs_stats ram
UNIT_BUILDS := large small
UNIT_NUMBER_large := 0
UNIT_NUMBER_small := 1
UNIT_SEED ?= 7
UNIT_JOBS ?= $(shell nproc)
# Benches built side by side; each build's own compile takes UNIT_JOBS
UNIT_PARALLEL ?= 4

# The RAM wrapper is built as synthesis sees it, on the macro model
UNIT_EXTRA_ram := +define+SYNTHESIS $(SWL_ROOT)/dv/gls/fakeregfile_128x64.sv

# Submodules of a unit that are not in the file list yet are found in the
# units folder as libraries.
UNIT_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -I$(UNIT_DIR) \
  --timescale 1ns/1ps --x-assign unique --x-initial unique -y $(SWL_ROOT)/rtl/units

UNIT_BINS := $(foreach b,$(UNIT_BENCHES),$(foreach m,$(UNIT_BUILDS),$(UNIT_OUT)/$(b)/$(m)/Vtb))

define UNIT_BENCH_RULES
$(UNIT_OUT)/$(1)/$(2)/Vtb: $(UNIT_DIR)/$(1)/tb_swl_$(1).sv $(UNIT_DIR)/tb_common.svh $(FILELIST) \
  $(wildcard $(SWL_ROOT)/rtl/common/*.sv $(SWL_ROOT)/rtl/common/*.svh) \
  $(wildcard $(SWL_ROOT)/rtl/units/swl_$(1)*.sv) $(filter %.sv,$(UNIT_EXTRA_$(1)))
	@rm -f $$@
	@mkdir -p $$(@D)
	@grep -E '^\+incdir|/rtl/common/|/rtl/units/swl_$(1)\.sv' $(FILELIST) > $$(@D)/files.f
	@echo "unit: building $(1) $(2)"
	@verilator $(UNIT_VFLAGS) -j $(UNIT_JOBS) -f $$(@D)/files.f $(UNIT_EXTRA_$(1)) $$< \
	  --top-module tb_swl_$(1) -GBuild=$(UNIT_NUMBER_$(2)) --Mdir $$(@D)/obj -o Vtb \
	  > $$(@D)/build.log 2>&1 || { tail -n 30 $$(@D)/build.log; exit 1; }
	@cp $$(@D)/obj/Vtb $$@
endef

$(foreach b,$(UNIT_BENCHES),$(foreach m,$(UNIT_BUILDS),$(eval $(call UNIT_BENCH_RULES,$(b),$(m)))))

# A testbench that does not build is reported by the run script as failed
.PHONY: unit-build unit-test
unit-build:
	-@$(MAKE) -k -s -j$(UNIT_PARALLEL) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(UNIT_BINS)

# Runs are NAME:BUILD:BENCH[:PLUSARGS], plusargs separated by commas. The long
# round_ready backpressure of priority select runs on its own.
UNIT_RUNS := $(foreach m,$(UNIT_BUILDS),prio_select:$(m):prio_select \
  prio_select_backpressure:$(m):prio_select:+phase=backpressure \
  probe_sched:$(m):probe_sched \
  update_directed:$(m):update:+phase=checker+basic+checks+free_length+errors \
  update_meet:$(m):update:+phase=spare_reuse+same_bucket+slow_head+tenant_pass \
  update_random:$(m):update:+phase=random+dense \
  update_random_errors:$(m):update:+phase=random_errors \
  update_reset:$(m):update:+phase=reset \
  regs_stats:$(m):regs_stats \
  ram:$(m):ram)

unit-test: unit-build
	@$(UNIT_DIR)/run_unit.sh $(UNIT_OUT) $(UNIT_SEED) $(UNIT_RUNS)

