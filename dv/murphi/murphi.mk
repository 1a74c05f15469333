# Murphi models of the update ordering, run outside CI
SWL_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

MURPHI_DIR := $(SWL_ROOT)/dv/murphi
MURPHI_OUT := $(SWL_ROOT)/build/murphi
MURPHI_THREADS ?= 2
MURPHI_JOBS ?= 1

.PHONY: model
model:
	@command -v rumur > /dev/null || { apt-get update && apt-get install -y rumur; }
	@command -v rumur > /dev/null || { echo "model: rumur is not installed"; exit 1; }
	@$(MURPHI_DIR)/run_models.sh $(MURPHI_DIR) $(MURPHI_OUT) $(MURPHI_THREADS) $(MURPHI_JOBS)
