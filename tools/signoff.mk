# Sign-off of a reduced build: eqcheck of its synthesized and routed
# netlists, and gate-level simulation of the synthesized netlist in poppy (the
# harness test and the start from X). Outside CI. SIGNOFF_DESIGN picks the
# block, lpm (make equivalence, make gls) or flow (make flow-equivalence,
# make flow-gls, which run the same targets for the flow table).
# Include after tools.mk, dv/tb/tb.mk and dv/flow/flow.mk, whose rules and
# sources it uses.
SIGNOFF_DESIGN ?= lpm
SIGNOFF_BUDGET_S ?= 1800
ASAP7_NLDM = $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_DIR := $(SWL_ROOT)/dv/gls

ifeq ($(SIGNOFF_DESIGN),flow)
SIGNOFF_TOP := swl_flow
SIGNOFF_FILELIST := $(SWL_ROOT)/rtl/swl_flow.f
SIGNOFF_DEPS = $(FLOW_SYNTH_DEPS)
SIGNOFF_OUT := $(BUILD_DIR)/flow/signoff
SIGNOFF_NETLIST := $(BUILD_DIR)/flow/synth/reduced/swl_flow.v
SIGNOFF_STAGES := $(BUILD_DIR)/flow/synth/reduced/stages
SIGNOFF_ROUTED ?= $(BUILD_DIR)/flow/pnr/results/asap7/swl_flow_reduced/base/6_final.v
GLS_PKG := $(SWL_ROOT)/rtl/flow/swl_flow_pkg.sv
GLS_TB_TOP := swl_flow_tb_top
GLS_TB := $(FLOW_TB_DIR)/swl_flow_tb_top.sv
GLS_TB_DEPS = $(FLOW_TB_DEPS)
GLS_CXX = $(FLOW_TB_SRCS)
GLS_INCLUDES = -I$(FLOW_TB_DIR) -I$(FLOW_MODEL_DIR)
GLS_RESET_X := tb_swl_flow_reset_x
GLS_TEST ?= random_traffic
else
SIGNOFF_TOP := swl_lpm
SIGNOFF_FILELIST := $(FILELIST)
SIGNOFF_DEPS = $(SYNTH_DEPS)
SIGNOFF_OUT := $(BUILD_DIR)/signoff
SIGNOFF_NETLIST := $(BUILD_DIR)/synth/reduced/swl_lpm.v
SIGNOFF_STAGES := $(BUILD_DIR)/synth/reduced/stages
SIGNOFF_ROUTED ?= $(BUILD_DIR)/pnr/results/asap7/swl_lpm_reduced/base/6_final.v
GLS_PKG := $(SWL_ROOT)/rtl/common/swl_lpm_pkg.sv
GLS_TB_TOP := swl_tb_top
GLS_TB := $(TB_DIR)/swl_tb_top.sv
GLS_TB_DEPS = $(TB_DEPS)
GLS_CXX = $(TB_SRCS) $(TB_MODEL_SRCS)
GLS_INCLUDES = -I$(TB_DIR) -I$(SWL_ROOT)/dv/model
GLS_RESET_X := tb_swl_reset_x
GLS_TEST ?= random
endif

.PHONY: flow-equivalence flow-equivalence-synth flow-equivalence-routed flow-gls flow-gls-harness-test \
  flow-gls-reset-x
flow-equivalence flow-equivalence-synth flow-equivalence-routed flow-gls flow-gls-harness-test flow-gls-reset-x:
	@$(MAKE) --no-print-directory $(patsubst flow-%,%,$@) SIGNOFF_DESIGN=flow

# Reference of the RTL for eqcheck
SIGNOFF_LIBS = $(ASAP7_NLDM)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(foreach group,SIMPLE_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 AO_RVT_SS_nldm_211120 \
    OA_RVT_SS_nldm_211120,$(ASAP7_NLDM)/asap7sc7p5t_$(group).lib.gz) \
  $(ASAP7_NLDM)/fakeram_256x64.lib $(ASAP7_NLDM)/fakeregfile_128x64.lib

$(SIGNOFF_OUT)/ref/ref.v: $(SIGNOFF_DEPS)
	@mkdir -p $(@D)
	@echo "eqcheck: reference of the reduced build of $(SIGNOFF_TOP)"
	@$(GATESYN) ref --top $(SIGNOFF_TOP) $(addprefix --lib ,$(SIGNOFF_LIBS)) -G Build=2 -f $(SIGNOFF_FILELIST) \
	  -o $@ --findings $(@D)/findings.txt > $(@D)/ref.log 2>&1 || { tail -n 20 $(@D)/ref.log; rm -f $@; exit 1; }

# Equivalence
# The routed netlist is proved with the hints of the synthesis that fed the
# router. Tap, filler and decap cells have no logic and no Liberty model.
.PHONY: equivalence equivalence-synth equivalence-routed
equivalence:
	@status=0; \
	$(MAKE) --no-print-directory equivalence-synth || status=1; \
	$(MAKE) --no-print-directory equivalence-routed || status=1; \
	exit $$status

equivalence-synth: $(SIGNOFF_OUT)/ref/ref.v $(SIGNOFF_NETLIST)
	@EQCHECK_TOP=$(SIGNOFF_TOP) $(SWL_ROOT)/tools/eqcheck.sh synthesized $(SIGNOFF_OUT)/eqcheck-synth $< $(SIGNOFF_NETLIST) \
	  $(SIGNOFF_STAGES) $(SIGNOFF_BUDGET_S)

equivalence-routed: $(SIGNOFF_OUT)/ref/ref.v
	@EQCHECK_TOP=$(SIGNOFF_TOP) $(SWL_ROOT)/tools/eqcheck.sh routed $(SIGNOFF_OUT)/eqcheck-routed $< $(SIGNOFF_ROUTED) \
	  $(SIGNOFF_STAGES) $(SIGNOFF_BUDGET_S) "'TAPCELL*'" "'FILLER*'" "'DECAP*'"

# Unit by unit, each unit synthesized alone, where the whole design does not
# finish within the budget
SIGNOFF_UNITS := swl_regs swl_admission swl_hash swl_bloom swl_prio_select swl_probe_sched \
  swl_read_tracker swl_completion swl_update

.PHONY: equivalence-units
equivalence-units:
	@$(SWL_ROOT)/tools/eqcheck_units.sh $(SIGNOFF_OUT)/units $(SIGNOFF_BUDGET_S) $(SIGNOFF_UNITS)

# Gate-level simulation
GLS_CELLS = $(addprefix $(ASAP7_CELLS)/,asap7sc7p5t_AO_RVT_TT_201020.v asap7sc7p5t_INVBUF_RVT_TT_201020.v \
  asap7sc7p5t_OA_RVT_TT_201020.v asap7sc7p5t_SEQ_RVT_TT_220101.v asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v)
GLS_SOURCES = $(GLS_CELLS) $(GLS_PKG) $(GLS_DIR)/swl_gls_pkg.sv \
  $(GLS_DIR)/fakeram_256x64.sv $(GLS_DIR)/fakeregfile_128x64.sv $(SIGNOFF_NETLIST) $(GLS_TB)
GLS_OUT := $(SIGNOFF_OUT)/gls

.PHONY: gls gls-harness-test gls-reset-x
gls:
	@status=0; \
	$(MAKE) --no-print-directory gls-harness-test || status=1; \
	$(MAKE) --no-print-directory gls-reset-x || status=1; \
	exit $$status

# The C++ harness on the netlist, on the test's own seed. It is built with
# poppy verilate because Verilator's front end had not finished the flat
# netlist of 200,000 cells after ten minutes.
$(GLS_OUT)/harness: $(SIGNOFF_NETLIST) $(GLS_TB_DEPS) $(wildcard $(GLS_DIR)/*.sv)
	@mkdir -p $(@D)
	@echo "gls: building the harness on the synthesized netlist"
	@start=$$(date +%s); \
	$(POPPY) verilate --cc --exe --build --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style -DSWL_NETLIST \
	  --top-module $(GLS_TB_TOP) -GBuild=2 $(GLS_SOURCES) \
	  -CFLAGS "-std=c++17 -O1 -DTB_BUILD=2 $(GLS_INCLUDES)" \
	  $(GLS_CXX) -o harness -j 2 --Mdir $(@D)/obj > $(@D)/build.log 2>&1 || \
	  { tail -n 40 $(@D)/build.log; exit 1; }; \
	echo "gls: harness built in $$(( $$(date +%s) - start )) s"
	@cp $(@D)/obj/harness $@.new && mv -f $@.new $@

gls-harness-test: $(GLS_OUT)/harness
	@start=$$(date +%s); \
	$(GLS_OUT)/harness $(GLS_TEST) > $(GLS_OUT)/$(GLS_TEST).log 2>&1; status=$$?; \
	elapsed=$$(( $$(date +%s) - start )); \
	closing=$$(grep -E "^$(GLS_TEST): [0-9]+ passed, [0-9]+ failed" $(GLS_OUT)/$(GLS_TEST).log | tail -n 1); \
	if [ $$status -eq 0 ] && echo "$$closing" | grep -q "passed, 0 failed"; then \
	  echo "gls $(GLS_TEST): PASS, $$closing, $$elapsed s"; \
	else \
	  tail -n 20 $(GLS_OUT)/$(GLS_TEST).log; \
	  echo "gls $(GLS_TEST): FAIL (exit $$status) $${closing:-no closing line}, $$elapsed s, log $(GLS_OUT)/$(GLS_TEST).log"; \
	  exit 1; \
	fi

# Start from X in poppy: four states, no random start, cells without timing
gls-reset-x: $(SIGNOFF_NETLIST)
	@mkdir -p $(GLS_OUT)/reset-x
	@start=$$(date +%s); \
	cd $(GLS_OUT)/reset-x && $(POPPY) sim -nospecify --timescale 1ns/1ps +define+SWL_NETLIST \
	  $(GLS_SOURCES) $(GLS_DIR)/$(GLS_RESET_X).sv --top $(GLS_RESET_X) > run.log 2>&1; status=$$?; \
	elapsed=$$(( $$(date +%s) - start )); \
	closing=$$(grep -E "^reset_x: " run.log | tail -n 1); \
	if [ $$status -eq 0 ] && echo "$$closing" | grep -q ", 0 unknown$$"; then \
	  echo "gls reset-x: PASS, $$closing, $$elapsed s"; \
	else \
	  grep -m 20 -E "ERROR|Error|error" run.log; \
	  echo "gls reset-x: FAIL (exit $$status) $${closing:-no closing line}, $$elapsed s, log $(GLS_OUT)/reset-x/run.log"; \
	  exit 1; \
	fi
