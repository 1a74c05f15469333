# Top-level testbench: Verilator builds of the three builds, test runs and coverage
SWL_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
export SWL_ROOT

TB_DIR := $(SWL_ROOT)/dv/tb
TB_OUT := $(SWL_ROOT)/build/harness
TB_JOBS ?= $(shell nproc)
TB_BUILDS := large small reduced
TB_NUMBER_large := 0
TB_NUMBER_small := 1
TB_NUMBER_reduced := 2

# The reduced build is the layout build and runs a few top-level tests only
export TB_TESTS_reduced := random latency registers

TB_MODEL_SRCS := $(or $(SWL_MODEL_SRCS),$(wildcard $(SWL_ROOT)/dv/model/swl_model*.cpp))
TB_SRCS := $(addprefix $(TB_DIR)/,tb_main.cpp tb_tests.cpp tb_service_tests.cpp tb_arbitration_tests.cpp \
  tb_load_tests.cpp tb_update_tests.cpp tb_turn_tests.cpp tb_bench.cpp tb_agents.cpp tb_env.cpp tb_dut.cpp)
TB_DEPS := $(TB_SRCS) $(wildcard $(TB_DIR)/*.h) $(TB_DIR)/swl_tb_top.sv $(TB_DIR)/tb.mk $(TB_MODEL_SRCS) \
  $(wildcard $(SWL_ROOT)/dv/model/*.h) $(SWL_ROOT)/rtl/swl_lpm.f \
  $(wildcard $(SWL_ROOT)/rtl/*/*.sv $(SWL_ROOT)/rtl/*/*.svh)

# Options shared with the second simulator's build of the same harness
TB_SIM_FLAGS = --cc --exe --build --assert --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style \
  --top-module swl_tb_top -GBuild=$(TB_NUMBER_$(1)) \
  -f $(SWL_ROOT)/rtl/swl_lpm.f $(TB_DIR)/swl_tb_top.sv \
  -CFLAGS "-std=c++17 -O1 -DTB_BUILD=$(TB_NUMBER_$(1)) -I$(TB_DIR) -I$(SWL_ROOT)/dv/model" \
  $(TB_SRCS) $(TB_MODEL_SRCS) -o harness

TB_COVERAGE_FLAGS := --coverage-line --coverage-user

TB_BINARIES := $(foreach b,$(TB_BUILDS),$(TB_OUT)/$(b)/harness)

.PHONY: tb-build tb-binaries tb-test test-one coverage tb-coverage
# Every build compiles at once, whatever -j the caller gave
tb-build:
	@$(MAKE) --no-print-directory -s -j$(words $(TB_BUILDS)) -f $(firstword $(MAKEFILE_LIST)) tb-binaries
tb-binaries: $(TB_BINARIES)

$(TB_OUT)/%/harness: $(TB_DEPS)
	@mkdir -p $(TB_OUT)/$*
	@echo "harness: building $*"
	@verilator $(call TB_SIM_FLAGS,$*) $(TB_COVERAGE_FLAGS) -j $(TB_JOBS) \
	  --Mdir $(TB_OUT)/$*/obj > $(TB_OUT)/$*/build.log 2>&1 || \
	  { tail -n 40 $(TB_OUT)/$*/build.log; exit 1; }
	@cp $(TB_OUT)/$*/obj/harness $@.new && mv -f $@.new $@


tb-test: tb-build
	@$(TB_DIR)/run_tests.sh $(TB_OUT) $(TB_JOBS) $(TB_BUILDS)

# BUILD is large, small or reduced (0 to 2 and the enum names also work); ARGS
# takes plusargs such as +seed=N or +trace=N
BUILD ?= large
TB_ALIAS_0 := large
TB_ALIAS_1 := small
TB_ALIAS_2 := reduced
TB_ALIAS_BuildLarge := large
TB_ALIAS_BuildSmall := small
TB_ALIAS_BuildReduced := reduced
TB_ONE := $(or $(TB_ALIAS_$(BUILD)),$(BUILD))
test-one: $(TB_OUT)/$(TB_ONE)/harness
	@mkdir -p $(TB_OUT)/$(TB_ONE)/cov
	@$(TB_OUT)/$(TB_ONE)/harness $(TEST) +cov=$(TB_OUT)/$(TB_ONE)/cov/$(TEST).dat $(ARGS)

# Runs the test list again for fresh data; failures are reported by test
coverage: tb-coverage
tb-coverage: tb-build
	@$(TB_DIR)/run_tests.sh $(TB_OUT) $(TB_JOBS) $(TB_BUILDS) > $(TB_OUT)/coverage-run.log || true
	@tail -n 1 $(TB_OUT)/coverage-run.log
	@verilator_coverage --write $(TB_OUT)/coverage.dat $(TB_OUT)/*/cov/*.dat
	@for type in line branch; do \
	  rm -rf $(TB_OUT)/annotate-$$type; \
	  printf "%-8s" "$$type:"; \
	  verilator_coverage --filter-type $$type --annotate-min 1 --annotate $(TB_OUT)/annotate-$$type \
	    $(TB_OUT)/coverage.dat | grep "covered" | sed 's/^ *//'; \
	done
	@echo "annotated sources: $(TB_OUT)/annotate-line, $(TB_OUT)/annotate-branch"
