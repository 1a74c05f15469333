# Flow table top-level harness: Verilator builds, test runs
include $(SWL_ROOT)/dv/flow/model/flow_model.mk
