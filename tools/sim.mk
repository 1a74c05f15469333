# Poppy build of the top-level harness, run over the same test list as make test.
# Include after dv/tb/tb.mk, whose options and sources it reuses.
POPPY ?= poppy
TB_SIM_OUT := $(TB_OUT)/poppy

# Poppy's model of the large build runs about six times slower than
# Verilator's, and perf_fairness alone took 1,574 s of it, so each run may take
# an hour rather than the 900 s of make test.
TB_SIM_TIMEOUT ?= 3600

.PHONY: test-sim
test-sim: $(foreach b,$(TB_BUILDS),$(TB_SIM_OUT)/$(b)/harness)
	@TB_TIMEOUT=$(TB_SIM_TIMEOUT) $(TB_DIR)/run_tests.sh $(TB_SIM_OUT) $(TB_JOBS) $(TB_BUILDS)

$(TB_SIM_OUT)/%/harness: $(TB_DEPS)
	@mkdir -p $(TB_SIM_OUT)/$*
	@echo "harness: building $* with $(POPPY)"
	@$(POPPY) verilate $(call TB_SIM_FLAGS,$*) -j $(TB_JOBS) --Mdir $(TB_SIM_OUT)/$*/obj \
	  > $(TB_SIM_OUT)/$*/build.log 2>&1 || { tail -n 40 $(TB_SIM_OUT)/$*/build.log; exit 1; }
	@cp $(TB_SIM_OUT)/$*/obj/harness $@.new && mv -f $@.new $@

# The flow table's top-level harness in Poppy, over its own test list and
# known failures
FLOW_TB_SIM_OUT := $(FLOW_TB_OUT)/poppy

.PHONY: flow-test-sim
flow-test-sim: $(foreach b,$(FLOW_BUILDS),$(FLOW_TB_SIM_OUT)/$(b)/harness)
	@TB_TIMEOUT=$(TB_SIM_TIMEOUT) KNOWN_FAILURES=$(FLOW_TB_DIR)/known_failures.txt \
	  $(SWL_ROOT)/dv/tb/run_tests.sh $(FLOW_TB_SIM_OUT) $(FLOW_JOBS) $(FLOW_BUILDS)

$(FLOW_TB_SIM_OUT)/%/harness: $(FLOW_TB_DEPS)
	@mkdir -p $(FLOW_TB_SIM_OUT)/$*
	@echo "flow harness: building $* with $(POPPY)"
	@$(POPPY) verilate $(call FLOW_TB_FLAGS,$*) -j $(FLOW_JOBS) --Mdir $(FLOW_TB_SIM_OUT)/$*/obj \
	  > $(FLOW_TB_SIM_OUT)/$*/build.log 2>&1 || { tail -n 40 $(FLOW_TB_SIM_OUT)/$*/build.log; exit 1; }
	@cp $(FLOW_TB_SIM_OUT)/$*/obj/harness $@.new && mv -f $@.new $@

# The property bench of the formal proofs in Poppy, which exits 1 on a failed
# assertion. make formal runs the target that FORMAL_SIM_SECOND names.
FORMAL_SIM_SECOND := formal-sim-second
FORMAL_SIM_SECOND_OUT := $(SWL_ROOT)/build/formal/sim-second

.PHONY: formal-sim-second
formal-sim-second:
	@mkdir -p $(FORMAL_SIM_SECOND_OUT)
	@echo "formal-sim-second: $(POPPY) sim"
	@cd $(FORMAL_SIM_SECOND_OUT) && $(POPPY) sim -f $(SWL_ROOT)/rtl/swl_lpm.f \
	  -f $(SWL_ROOT)/dv/formal/props/props.f -I$(SWL_ROOT)/dv/unit --timescale 1ns/1ps \
	  $(SWL_ROOT)/dv/formal/sim/tb_swl_props.sv --top tb_swl_props +seed=$(FORMAL_SIM_SEED) \
	  > run.log 2>&1 || { tail -n 20 run.log; exit 1; }
	@grep -E "^formal_props: " $(FORMAL_SIM_SECOND_OUT)/run.log

# The flow table's property bench in Poppy. make flow-formal runs the target
# that FLOW_FORMAL_SIM_SECOND names.
FLOW_FORMAL_SIM_SECOND := flow-formal-sim-second
FLOW_FORMAL_SIM_SECOND_OUT := $(SWL_ROOT)/build/flow/formal/sim-second

.PHONY: flow-formal-sim-second
flow-formal-sim-second:
	@mkdir -p $(FLOW_FORMAL_SIM_SECOND_OUT)
	@echo "flow-formal-sim-second: $(POPPY) sim"
	@cd $(FLOW_FORMAL_SIM_SECOND_OUT) && $(POPPY) sim -f $(SWL_ROOT)/rtl/swl_flow.f \
	  -f $(SWL_ROOT)/dv/flow/formal/props/props.f -I$(SWL_ROOT)/dv/unit --timescale 1ns/1ps \
	  $(SWL_ROOT)/dv/flow/formal/sim/tb_swl_flow_props.sv --top tb_swl_flow_props \
	  +seed=$(FLOW_FORMAL_SIM_SEED) > run.log 2>&1 || { tail -n 20 run.log; exit 1; }
	@grep -E "^flow_formal_props: " $(FLOW_FORMAL_SIM_SECOND_OUT)/run.log
