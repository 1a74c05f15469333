# Reference model sources and its self-test
SWL_ROOT ?= $(abspath .)

SWL_MODEL_DIR := $(SWL_ROOT)/dv/model
SWL_MODEL_BUILD := $(SWL_ROOT)/build/model
SWL_MODEL_HDRS := $(SWL_MODEL_DIR)/swl_model.h
SWL_MODEL_SRCS := \
	$(SWL_MODEL_DIR)/swl_model.cpp \
	$(SWL_MODEL_DIR)/swl_model_regs.cpp \
	$(SWL_MODEL_DIR)/swl_model_tables.cpp \
	$(SWL_MODEL_DIR)/swl_model_update.cpp
SWL_MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -I$(SWL_MODEL_DIR)
SWL_MODEL_CXX ?= g++

.PHONY: model-selftest
model-selftest: $(SWL_MODEL_BUILD)/model_selftest
	$(SWL_MODEL_BUILD)/model_selftest

$(SWL_MODEL_BUILD)/model_selftest: $(SWL_MODEL_SRCS) $(SWL_MODEL_HDRS) $(SWL_MODEL_DIR)/model_selftest.cpp
	@mkdir -p $(@D)
	$(SWL_MODEL_CXX) $(SWL_MODEL_CXXFLAGS) -o $@ $(SWL_MODEL_SRCS) $(SWL_MODEL_DIR)/model_selftest.cpp
