# Flow table top-level harness: Verilator builds of the three builds and the test runs
include $(SWL_ROOT)/dv/flow/model/flow_model.mk

FLOW_TB_DIR := $(SWL_ROOT)/dv/flow/tb
FLOW_TB_OUT := $(FLOW_OUT)/harness
FLOW_TB_SRCS := $(addprefix $(FLOW_TB_DIR)/,flow_main.cpp flow_tests.cpp flow_turn_tests.cpp flow_env.cpp flow_dut.cpp) $(FLOW_MODEL_SRCS)
FLOW_TB_DEPS := $(FLOW_TB_SRCS) $(wildcard $(FLOW_TB_DIR)/*.h) $(FLOW_MODEL_HDRS) $(FLOW_TB_DIR)/swl_flow_tb_top.sv \
  $(FLOW_TB_DIR)/tb.mk $(FLOW_SOURCES)

FLOW_TB_FLAGS = --cc --exe --build --assert --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style \
  --top-module swl_flow_tb_top -GBuild=$(FLOW_NUMBER_$(1)) \
  -f $(FLOW_FILELIST) $(FLOW_TB_DIR)/swl_flow_tb_top.sv \
  -CFLAGS "-std=c++17 -O1 -DTB_BUILD=$(FLOW_NUMBER_$(1)) -I$(FLOW_TB_DIR) -I$(FLOW_MODEL_DIR)" \
  $(FLOW_TB_SRCS) -o harness

FLOW_TB_COVERAGE_FLAGS := --coverage-line --coverage-user

# The reduced build is the layout build and runs a few top-level tests only
FLOW_TB_BUILDS := $(FLOW_BUILDS) reduced
FLOW_TB_TESTS_reduced := random_traffic perf_latency reg_reset_values

FLOW_TB_BINARIES := $(foreach b,$(FLOW_TB_BUILDS),$(FLOW_TB_OUT)/$(b)/harness)

$(FLOW_TB_OUT)/%/harness: $(FLOW_TB_DEPS)
	@mkdir -p $(FLOW_TB_OUT)/$*
	@echo "flow harness: building $*"
	@verilator $(call FLOW_TB_FLAGS,$*) $(FLOW_TB_COVERAGE_FLAGS) -j $(FLOW_JOBS) --Mdir $(FLOW_TB_OUT)/$*/obj \
	  > $(FLOW_TB_OUT)/$*/build.log 2>&1 || { tail -n 40 $(FLOW_TB_OUT)/$*/build.log; exit 1; }
	@cp $(FLOW_TB_OUT)/$*/obj/harness $@.new && mv -f $@.new $@

.PHONY: flow-tb-build flow-tb-test flow-test-one
flow-tb-build: $(FLOW_TB_BINARIES)

# FLOW_JOBS tests run at a time; the known failures are the flow table's own list
flow-tb-test: flow-tb-build
	@KNOWN_FAILURES=$(FLOW_TB_DIR)/known_failures.txt TB_TESTS_reduced="$(FLOW_TB_TESTS_reduced)" \
	  $(SWL_ROOT)/dv/tb/run_tests.sh $(FLOW_TB_OUT) $(FLOW_JOBS) $(FLOW_TB_BUILDS)

# BUILD is large, small or reduced; ARGS takes plusargs such as +seed=N
BUILD ?= large
flow-test-one: $(FLOW_TB_OUT)/$(BUILD)/harness
	@mkdir -p $(FLOW_TB_OUT)/$(BUILD)/cov
	@$(FLOW_TB_OUT)/$(BUILD)/harness $(TEST) +cov=$(FLOW_TB_OUT)/$(BUILD)/cov/$(TEST).dat $(ARGS)

# Merges the data of the last flow-tb-test and holds it against the gate. Only
# the flow table's own sources and the common blocks it instantiates count,
# and only the large and small builds, whose top-level lists run whole.
FLOW_COVERAGE_OUT := $(FLOW_OUT)/coverage
FLOW_COVERAGE_FILES := rtl/flow/*.sv $(addprefix rtl/common/,swl_reset_sync.sv swl_rr_arb.sv swl_fifo.sv swl_ingress_queues.sv \
  swl_skid.sv swl_free_list.sv swl_ram_1rw.sv swl_ram_1r1w.sv)

.PHONY: flow-coverage-gate
flow-coverage-gate:
	@mkdir -p $(FLOW_COVERAGE_OUT)
	@ls $(foreach b,$(FLOW_BUILDS),$(FLOW_TB_OUT)/$(b)/cov/*.dat) > /dev/null 2>&1 || \
	  { echo "flow-coverage-gate: FAIL, no coverage data in $(FLOW_TB_OUT) (run make flow-tb-test first)"; exit 1; }
	@verilator_coverage --write $(FLOW_COVERAGE_OUT)/coverage.dat $(foreach b,$(FLOW_BUILDS),$(FLOW_TB_OUT)/$(b)/cov/*.dat)
	@python3 $(SWL_ROOT)/dv/formal/coverage_check.py --data $(FLOW_COVERAGE_OUT)/coverage.dat \
	  --exclusions $(FLOW_DIR)/coverage_exclusions.txt --rtl $(SWL_ROOT)/rtl \
	  $(foreach f,$(FLOW_COVERAGE_FILES),--files '$(f)') --plan $(FLOW_TB_DIR)/cover_points.txt \
	  --out $(FLOW_COVERAGE_OUT)
