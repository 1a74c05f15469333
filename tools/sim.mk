# Poppy build of the top-level harness, run over the same test list as make test.
# Include after dv/tb/tb.mk, whose options and sources it reuses.
POPPY ?= poppy
TB_SIM_OUT := $(TB_OUT)/poppy

.PHONY: test-sim
test-sim: $(foreach b,$(TB_BUILDS),$(TB_SIM_OUT)/$(b)/harness)
	@$(TB_DIR)/run_tests.sh $(TB_SIM_OUT) $(TB_JOBS) $(TB_BUILDS)

$(TB_SIM_OUT)/%/harness: $(TB_DEPS)
	@mkdir -p $(TB_SIM_OUT)/$*
	@echo "harness: building $* with $(POPPY)"
	@$(POPPY) verilate $(call TB_SIM_FLAGS,$*) -j $(TB_JOBS) --Mdir $(TB_SIM_OUT)/$*/obj \
	  > $(TB_SIM_OUT)/$*/build.log 2>&1 || { tail -n 40 $(TB_SIM_OUT)/$*/build.log; exit 1; }
	@cp $(TB_SIM_OUT)/$*/obj/harness $@.new && mv -f $@.new $@
