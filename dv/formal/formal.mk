# Formal proofs, their properties in simulation, and the coverage gate
SWL_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
export SWL_ROOT

FORMAL_DIR := $(SWL_ROOT)/dv/formal
FORMAL_OUT := $(SWL_ROOT)/build/formal
FORMAL_JOBS ?= 2
# A proof's wall-clock limit. CI runs the mutant tables beside the proofs, so
# the limit leaves room for a loaded machine; a proof that reaches it fails.
FORMAL_TIMEOUT ?= 1800

# Each proof is FILE:TASK, with TASK empty for a file without tasks. ABC can
# hang without a terminal when TMPDIR is a long path, so the proofs use /tmp.
# The bounded update proof is the longest, so it starts first.
FORMAL_PROOFS := update:order free_list: fifo:depth3 fifo:depth4 rr_arb:n4 rr_arb:n5 drr:beats1 \
  drr:beats2 read_tracker:beats1 read_tracker:beats2 read_tracker:reach update:reach
FORMAL_NAME = $(if $(word 2,$(subst :, ,$(1))),$(subst :,_,$(1)),$(subst :,,$(1)))
FORMAL_STAMPS := $(foreach p,$(FORMAL_PROOFS),$(FORMAL_OUT)/$(call FORMAL_NAME,$(p)).status)

.PHONY: formal formal-proofs formal-sim coverage-check

# Every proof runs, then the summary fails on any status but PASS, and the
# same properties run in both simulators. The second simulator's target is
# named by the tool make file, so without it make formal fails.
formal:
	@mkdir -p $(FORMAL_OUT)
	@rm -f $(FORMAL_STAMPS)
	-@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) -f $(FORMAL_DIR)/formal.mk formal-proofs
	@$(FORMAL_DIR)/formal_summary.sh $(FORMAL_STAMPS)
	@$(MAKE) --no-print-directory -f $(FORMAL_DIR)/formal.mk formal-sim
	@$(if $(FORMAL_SIM_SECOND),$(MAKE) --no-print-directory -f $(SWL_ROOT)/Makefile \
	  $(FORMAL_SIM_SECOND),echo "formal: no target for the second simulator"; exit 1)

formal-proofs: $(FORMAL_STAMPS)

define FORMAL_RULE
$(FORMAL_OUT)/$(call FORMAL_NAME,$(1)).status:
	@echo "formal: $(call FORMAL_NAME,$(1))"
	@cd $(FORMAL_DIR)/proofs && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_OUT)/$(call FORMAL_NAME,$(1)) \
	  $(word 1,$(subst :, ,$(1))).sby $(word 2,$(subst :, ,$(1))) \
	  > $(FORMAL_OUT)/$(call FORMAL_NAME,$(1)).log 2>&1; \
	  echo $$$$? > $$@
endef
$(foreach p,$(FORMAL_PROOFS),$(eval $(call FORMAL_RULE,$(p))))

# The proven properties as concurrent assertions, on random traffic
FORMAL_SIM_OUT := $(FORMAL_OUT)/sim
FORMAL_SIM_SEED ?= 11

formal-sim:
	@mkdir -p $(FORMAL_SIM_OUT)
	@echo "formal-sim: building"
	@verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --timescale 1ns/1ps --x-assign unique --x-initial unique -j 2 \
	  -I$(SWL_ROOT)/dv/unit -f $(SWL_ROOT)/rtl/swl_lpm.f -f $(FORMAL_DIR)/props/props.f \
	  $(FORMAL_DIR)/sim/tb_swl_props.sv --top-module tb_swl_props \
	  --Mdir $(FORMAL_SIM_OUT)/obj -o Vtb > $(FORMAL_SIM_OUT)/build.log 2>&1 || \
	  { tail -n 30 $(FORMAL_SIM_OUT)/build.log; exit 1; }
	@$(FORMAL_SIM_OUT)/obj/Vtb +seed=$(FORMAL_SIM_SEED) > $(FORMAL_SIM_OUT)/run.log 2>&1 || \
	  { tail -n 20 $(FORMAL_SIM_OUT)/run.log; exit 1; }
	@grep -E "^formal_props: " $(FORMAL_SIM_OUT)/run.log

# Reads the data that make coverage leaves in build/harness
coverage-check:
	@python3 $(FORMAL_DIR)/coverage_check.py --data $(SWL_ROOT)/build/harness/coverage.dat \
	  --exclusions $(FORMAL_DIR)/coverage_exclusions.txt --rtl $(SWL_ROOT)/rtl \
	  --out $(FORMAL_OUT)/coverage
