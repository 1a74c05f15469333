# One build of a block on ASAP7, laid out from its synthesized netlist. The
# caller names the block (swl_lpm or swl_flow), the build and the netlist, and
# the LPM engine's reduced build is the default.
SWL_DESIGN ?= swl_lpm
SWL_BUILD ?= reduced
SWL_NETLIST ?= $(SWL_ROOT)/build/synth/$(SWL_BUILD)/$(SWL_DESIGN).v

export PLATFORM = asap7
export DESIGN_NAME = $(SWL_DESIGN)
export DESIGN_NICKNAME = $(SWL_DESIGN)_$(SWL_BUILD)

export SYNTH_NETLIST_FILES = $(SWL_NETLIST)
export SDC_FILE = $(SWL_ROOT)/syn/$(SWL_DESIGN).sdc

# Memory macros behind the RAM wrappers
# (the register file's view is the PDK's with a wider M4 obstruction)
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x64.lef \
  $(SWL_ROOT)/build/macros/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x64.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2
export PRE_FLOORPLAN_TCL = $(SWL_ROOT)/syn/floorplan.tcl

# Hold is repaired on global route wires with a margin, because the routed
# wires take some picoseconds off the macros' write data at the fast corner.
# In the LPM engine they took 6 ps, so 12 ps suffice there, and with 20 ps its
# repair reached its buffer limit with endpoints still short. In the flow
# table they take about 22 ps, but nearly every register there needs hold
# buffers too, and with 25 or 30 ps both repairs reach their buffer limits.
# With the second repair below, 30 ps left hold at BC 0.03 ps short on one
# way RAM write data pin, closer than 25 ps (-1.9 ps) or 35 ps (-0.2 ps).
HOLD_MARGIN_swl_lpm = 12
HOLD_MARGIN_swl_flow = 30
export HOLD_SLACK_MARGIN = $(HOLD_MARGIN_$(SWL_DESIGN))

# The flow table repairs hold a second time after global route, with a
# buffer limit of 50 % (see the script), because the flow's own passes stop
# at 20 % with registers still short.
POST_GLOBAL_ROUTE_TCL_swl_flow = $(SWL_ROOT)/syn/flow_hold_repair.tcl
export POST_GLOBAL_ROUTE_TCL = $(POST_GLOBAL_ROUTE_TCL_$(SWL_DESIGN))

# Slack at each corner for the report script
export POST_FINAL_REPORT_TCL = $(SWL_ROOT)/syn/final_report.tcl
