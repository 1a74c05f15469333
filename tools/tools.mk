# Commands of the commercial tools, included by the top Makefile.
# gatesyn: elaboration lint and synthesis. laypnr, poppy and eqcheck: see README.rst.

GATESYN ?= gatesyn

# Elaboration: refuse latches, combinational loops, undriven and multiply
# driven nets. The memory macros are port views only.
.PHONY: elab
elab:
	@mkdir -p $(BUILD_DIR)/elab
	@for b in 0 1 2; do \
	  echo "elab: build $$b"; \
	  $(GATESYN) lint --top swl_lpm --rules chip --no-latches --check-all \
	    --ours $(SWL_ROOT)/syn/macro_stubs.v --empty-blackboxes \
	    -G Build=$$b -f $(FILELIST) > $(BUILD_DIR)/elab/$$b.log 2>&1; \
	  rc=$$?; grep -E "^(Warning|ERROR|Error)" $(BUILD_DIR)/elab/$$b.log; \
	  if [ $$rc -ne 0 ]; then echo "elab: $$b failed (exit $$rc)"; exit 1; fi; \
	  echo "elab: $$b clean"; \
	done

# Synthesis and timing at the ASAP7 slow corner. The reduced build keeps its
# inner stages for eqcheck.
SYNTH_DIR := $(BUILD_DIR)/synth
SYNTH_BUILDS := large small reduced
SYNTH_NUMBER_large := 0
SYNTH_NUMBER_small := 1
SYNTH_NUMBER_reduced := 2
SYNTH_STAGES_reduced := stages
SYNTH_DEPS := $(SWL_ROOT)/tools/synth.tcl $(SWL_ROOT)/syn/swl_lpm.sdc $(FILELIST) \
  $(wildcard $(SWL_ROOT)/rtl/*/*.sv $(SWL_ROOT)/rtl/*/*.svh)

$(SYNTH_DIR)/%/swl_lpm.v: $(SYNTH_DEPS)
	@mkdir -p $(@D)
	@echo "synth: building $*"
	@$(GATESYN) $(SWL_ROOT)/tools/synth.tcl $(SYNTH_NUMBER_$*) $(@D) $(SYNTH_STAGES_$*) \
	  > $(@D)/synth.log 2>&1 || { tail -n 20 $(@D)/synth.log; rm -f $@; exit 1; }

# Three lines a build: gatesyn's own timing with its layout estimate (FLOW-040),
# the latest path behind it, and the slack of report_checks, which takes ideal
# clocks and wires by fan-out before any buffering.
.PHONY: synth synth-summary
synth: $(foreach b,$(SYNTH_BUILDS),$(SYNTH_DIR)/$(b)/swl_lpm.v)
	@$(MAKE) --no-print-directory synth-summary
	@$(MAKE) --no-print-directory flow-synth

synth-summary:
	@$(call SYNTH_SUMMARY,synth,$(SYNTH_BUILDS),$(SYNTH_DIR))

# Arguments: label, builds, folder holding one subfolder per build
define SYNTH_SUMMARY
for b in $(2); do \
  dir=$(3)/$$b; \
  note=$$(grep -o "FLOW-040\] .*" $$dir/synth.log | sed 's/^FLOW-040\] //'); \
  path=$$(grep -m1 "^Path from" $$dir/estimate.txt); \
  worst=$$(sed -n 's/^worst slack //p' $$dir/worst_slack.txt); \
  if [ -z "$$note" ] || [ -z "$$path" ] || [ -z "$$worst" ]; then \
    echo "$(1): $$b has no timing figures in $$dir"; exit 1; \
  fi; \
  echo "$(1) $$b: estimate of the layout (FLOW-040): $$note"; \
  echo "$(1) $$b: latest path by the estimate: $$path"; \
  echo "$(1) $$b: unbuffered worst slack (ideal clocks, wires by fan-out): $$worst ps"; \
done
endef

# Layout of one build: the stock flow with laypnr as its OpenROAD, from the
# netlist above. PNR_BUILD picks the build, the reduced one unless given.
# Results, reports and logs go under build/pnr (build/pnr-BUILD for another
# build), and each run starts afresh, since the flow cannot tell a new netlist
# by its date. PNR_CORES may be raised to 4 when the machine has cores to spare.
LAYPNR ?= $(shell command -v laypnr)
PNR_CORES ?= 2
PNR_BUILD ?= reduced
PNR_SUFFIX := $(if $(filter reduced,$(PNR_BUILD)),,-$(PNR_BUILD))
PNR_DIR := $(BUILD_DIR)/pnr$(PNR_SUFFIX)

# Arguments: label, work folder, top, netlist
define PNR_RUN
	@test -n "$(FLOW_HOME)" -a -x "$(LAYPNR)" || { echo "$(1): FLOW_HOME or laypnr missing"; exit 1; }
	@rm -rf $(2) && mkdir -p $(2)
	@echo "$(1): layout of the $(PNR_BUILD) build of $(3), log in $(2)/flow.log"
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -C $(2) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(SWL_ROOT)/syn/config.mk WORK_HOME=$(2) OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) \
	  SWL_DESIGN=$(3) SWL_BUILD=$(PNR_BUILD) SWL_NETLIST=$(4) > $(2)/flow.log 2>&1 || \
	  { tail -n 30 $(2)/flow.log; echo "$(1): stopped after $$(( $$(date +%s) - start )) s"; exit 1; }; \
	echo "$(1): finished in $$(( $$(date +%s) - start )) s"
endef

.PHONY: pnr pnr-report
pnr: $(SYNTH_DIR)/$(PNR_BUILD)/swl_lpm.v $(MACRO_DIR)/fakeregfile_128x64.lef
	$(call PNR_RUN,pnr,$(PNR_DIR),swl_lpm,$<)
	@$(MAKE) --no-print-directory pnr-report

pnr-report:
	@python3 $(SWL_ROOT)/syn/pnr_report.py $(PNR_DIR) swl_lpm_$(PNR_BUILD)

# Flow table: elaboration check and synthesis of its three builds
FLOW_SYNTH_BUILDS := large small reduced
FLOW_SYNTH_NUMBER_large := 0
FLOW_SYNTH_NUMBER_small := 1
FLOW_SYNTH_NUMBER_reduced := 2
FLOW_SYNTH_STAGES_reduced := stages
FLOW_SYNTH_DIR := $(BUILD_DIR)/flow/synth
FLOW_SYNTH_DEPS := $(SWL_ROOT)/tools/synth.tcl $(SWL_ROOT)/syn/swl_flow.sdc $(SWL_ROOT)/rtl/swl_flow.f \
  $(wildcard $(SWL_ROOT)/rtl/flow/*.sv $(SWL_ROOT)/rtl/common/*.sv $(SWL_ROOT)/rtl/common/*.svh)

.PHONY: flow-elab flow-synth flow-synth-summary
flow-elab:
	@mkdir -p $(BUILD_DIR)/flow/elab
	@for b in 0 1 2; do \
	  echo "flow-elab: build $$b"; \
	  $(GATESYN) lint --top swl_flow --rules chip --no-latches --check-all \
	    --ours $(SWL_ROOT)/syn/macro_stubs.v --empty-blackboxes \
	    -G Build=$$b -f $(SWL_ROOT)/rtl/swl_flow.f > $(BUILD_DIR)/flow/elab/$$b.log 2>&1; \
	  rc=$$?; grep -E "^(Warning|ERROR|Error)" $(BUILD_DIR)/flow/elab/$$b.log; \
	  if [ $$rc -ne 0 ]; then echo "flow-elab: $$b failed (exit $$rc)"; exit 1; fi; \
	  echo "flow-elab: $$b clean"; \
	done

$(FLOW_SYNTH_DIR)/%/swl_flow.v: $(FLOW_SYNTH_DEPS)
	@mkdir -p $(@D)
	@echo "flow-synth: building $*"
	@$(GATESYN) $(SWL_ROOT)/tools/synth.tcl $(FLOW_SYNTH_NUMBER_$*) $(@D) $(or $(FLOW_SYNTH_STAGES_$*),-) swl_flow \
	  > $(@D)/synth.log 2>&1 || { tail -n 20 $(@D)/synth.log; rm -f $@; exit 1; }

flow-synth: $(foreach b,$(FLOW_SYNTH_BUILDS),$(FLOW_SYNTH_DIR)/$(b)/swl_flow.v)
	@$(MAKE) --no-print-directory flow-synth-summary

flow-synth-summary:
	@$(call SYNTH_SUMMARY,flow-synth,$(FLOW_SYNTH_BUILDS),$(FLOW_SYNTH_DIR))

# Layout of a flow table build, as for the LPM engine above
FLOW_PNR_DIR := $(BUILD_DIR)/flow/pnr$(PNR_SUFFIX)

.PHONY: flow-pnr flow-pnr-report
flow-pnr: $(FLOW_SYNTH_DIR)/$(PNR_BUILD)/swl_flow.v $(MACRO_DIR)/fakeregfile_128x64.lef
	$(call PNR_RUN,flow-pnr,$(FLOW_PNR_DIR),swl_flow,$<)
	@$(MAKE) --no-print-directory flow-pnr-report

flow-pnr-report:
	@python3 $(SWL_ROOT)/syn/pnr_report.py $(FLOW_PNR_DIR) swl_flow_$(PNR_BUILD)
