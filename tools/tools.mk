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

# Synthesis and timing of both builds at the ASAP7 slow corner
.PHONY: synth
synth:
	@mkdir -p $(BUILD_DIR)/synth
	@for b in 0 1; do \
	  echo "synth: build $$b"; \
	  $(GATESYN) $(SWL_ROOT)/tools/synth.tcl $$b $(BUILD_DIR)/synth/build$$b \
	    > $(BUILD_DIR)/synth/build$$b.log 2>&1 || { tail -n 20 $(BUILD_DIR)/synth/build$$b.log; exit 1; }; \
	  grep -E "FLOW-040" $(BUILD_DIR)/synth/build$$b.log; \
	done
