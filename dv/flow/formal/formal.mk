# Flow table proofs and their properties in simulation
FLOW_FORMAL_DIR := $(SWL_ROOT)/dv/flow/formal
FLOW_FORMAL_OUT := $(SWL_ROOT)/build/flow/formal
FLOW_FORMAL_JOBS ?= 2

# A proof that has not ended after 30 minutes fails, since the mutant tables
# run beside the proofs in CI
FLOW_FORMAL_TIMEOUT ?= 1800

# Each proof or cover is FILE:TASK, longest first. ABC can hang without a terminal when
# TMPDIR is a long path, so the proofs use /tmp.
FLOW_FORMAL_PROOFS := marks:prove completion:bmc cmd:bmc completion:order admission:order admission:slots \
  admission:quota completion:credits completion:fill
FLOW_FORMAL_STAMPS := $(foreach p,$(FLOW_FORMAL_PROOFS),$(FLOW_FORMAL_OUT)/$(subst :,_,$(p)).status)

.PHONY: flow-formal flow-formal-proofs flow-formal-sim

# Every proof runs, then the summary fails on any status but PASS, and the
# same properties run in both simulators. The second simulator's target is
# named by the tool make file, so without it make flow-formal fails.
flow-formal:
	@mkdir -p $(FLOW_FORMAL_OUT)
	@rm -f $(FLOW_FORMAL_STAMPS)
	-@$(MAKE) --no-print-directory -k -j$(FLOW_FORMAL_JOBS) -f $(FLOW_FORMAL_DIR)/formal.mk \
	  SWL_ROOT=$(SWL_ROOT) flow-formal-proofs
	@$(SWL_ROOT)/dv/formal/formal_summary.sh $(FLOW_FORMAL_STAMPS)
	@$(MAKE) --no-print-directory -f $(FLOW_FORMAL_DIR)/formal.mk SWL_ROOT=$(SWL_ROOT) flow-formal-sim
	@$(if $(FLOW_FORMAL_SIM_SECOND),$(MAKE) --no-print-directory -f $(SWL_ROOT)/Makefile \
	  $(FLOW_FORMAL_SIM_SECOND),echo "flow-formal: no target for the second simulator"; exit 1)

flow-formal-proofs: $(FLOW_FORMAL_STAMPS)

define FLOW_FORMAL_RULE
$(FLOW_FORMAL_OUT)/$(subst :,_,$(1)).status:
	@echo "flow-formal: $(subst :,_,$(1))"
	@cd $(FLOW_FORMAL_DIR)/proofs && TMPDIR=/tmp timeout $(FLOW_FORMAL_TIMEOUT) sby -f -d $(FLOW_FORMAL_OUT)/$(subst :,_,$(1)) \
	  $(word 1,$(subst :, ,$(1))).sby $(word 2,$(subst :, ,$(1))) \
	  > $(FLOW_FORMAL_OUT)/$(subst :,_,$(1)).log 2>&1; \
	  echo $$$$? > $$@
endef
$(foreach p,$(FLOW_FORMAL_PROOFS),$(eval $(call FLOW_FORMAL_RULE,$(p))))

# The proven properties as concurrent assertions, on random traffic
FLOW_FORMAL_SIM_OUT := $(FLOW_FORMAL_OUT)/sim
FLOW_FORMAL_SIM_SEED ?= 11

flow-formal-sim:
	@mkdir -p $(FLOW_FORMAL_SIM_OUT)
	@echo "flow-formal-sim: building"
	@verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --timescale 1ns/1ps --x-assign unique --x-initial unique -j 2 \
	  -I$(SWL_ROOT)/dv/unit -f $(SWL_ROOT)/rtl/swl_flow.f -f $(FLOW_FORMAL_DIR)/props/props.f \
	  $(FLOW_FORMAL_DIR)/sim/tb_swl_flow_props.sv --top-module tb_swl_flow_props \
	  --Mdir $(FLOW_FORMAL_SIM_OUT)/obj -o Vtb > $(FLOW_FORMAL_SIM_OUT)/build.log 2>&1 || \
	  { tail -n 30 $(FLOW_FORMAL_SIM_OUT)/build.log; exit 1; }
	@$(FLOW_FORMAL_SIM_OUT)/obj/Vtb +seed=$(FLOW_FORMAL_SIM_SEED) > $(FLOW_FORMAL_SIM_OUT)/run.log 2>&1 || \
	  { tail -n 20 $(FLOW_FORMAL_SIM_OUT)/run.log; exit 1; }
	@grep -E "^flow_formal_props: " $(FLOW_FORMAL_SIM_OUT)/run.log

# Planted proof faults: each is applied to a copy of the tree and its proof
# must fail
.PHONY: flow-formal-faults
flow-formal-faults:
	@python3 $(FLOW_FORMAL_DIR)/faults.py --jobs $(FLOW_FORMAL_JOBS)
