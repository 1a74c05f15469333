# Flow table reference model and its self-test
FLOW_MODEL_DIR := $(SWL_ROOT)/dv/flow/model
FLOW_MODEL_SRCS := $(FLOW_MODEL_DIR)/flow_model.cpp $(FLOW_MODEL_DIR)/flow_model_regs.cpp
FLOW_MODEL_HDRS := $(FLOW_MODEL_DIR)/flow_model.h

.PHONY: flow-model-test
flow-model-test: $(FLOW_OUT)/model/selftest
	$(FLOW_OUT)/model/selftest -v

$(FLOW_OUT)/model/selftest: $(FLOW_MODEL_SRCS) $(FLOW_MODEL_HDRS) $(FLOW_MODEL_DIR)/flow_model_selftest.cpp
	@mkdir -p $(@D)
	g++ -std=c++17 -O2 -Wall -Wextra -I$(FLOW_MODEL_DIR) -o $@ $(FLOW_MODEL_SRCS) $(FLOW_MODEL_DIR)/flow_model_selftest.cpp
