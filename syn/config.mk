# Repository root, found from this file so the flow can be started from anywhere
HB_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
HB_SRAM := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
HB_MACRO := RM_IHPSG13_2P_256x32_c2_bm_bist

export DESIGN_NAME = hb_iocb
export DESIGN_NICKNAME = hb_iocb
export PLATFORM = ihp-sg13g2

# SOURCES
# The file list nests one level of -f lists, which are expanded here in order
export VERILOG_FILES := $(addprefix $(HB_ROOT)/,$(shell cd $(HB_ROOT) && \
  awk '$$1 == "-f" { while ((getline line < $$2) > 0) print line; next } NF { print }' rtl/hb_iocb.f))
export VERILOG_DEFINES = -D HB_IHP_SRAM
export SYNTH_HDL_FRONTEND = slang
export SDC_FILE = $(HB_ROOT)/syn/hb_iocb.sdc

# REDUCED SIZES
# The full size is past what the flow lays out in one run, so make pnr sets
# HB_SIZE=reduced. The line RAM keeps its macros at these sizes, and every
# port keeps its width except the AXI IDs. The write data buffer keeps one
# line (8 beats).
HB_REDUCED_DEFINES := HB_NUM_LINES=4 HB_NUM_TRK=4 HB_NUM_WINDOWS=4 HB_NUM_RD_SLOTS=4 HB_AXI_ID_W=2 HB_WBUF_DEPTH=8
ifeq ($(HB_SIZE),reduced)
export VERILOG_DEFINES += $(addprefix -D ,$(HB_REDUCED_DEFINES))
endif

# LINE RAM MACROS
export ADDITIONAL_LEFS = $(HB_SRAM)/lef/$(HB_MACRO).lef
export ADDITIONAL_GDS = $(HB_SRAM)/gds/$(HB_MACRO).gds
export ADDITIONAL_SLOW_LIBS = $(HB_SRAM)/lib/$(HB_MACRO)_slow_1p08V_125C.lib
export ADDITIONAL_TYP_LIBS = $(HB_SRAM)/lib/$(HB_MACRO)_typ_1p20V_25C.lib
export ADDITIONAL_FAST_LIBS = $(HB_SRAM)/lib/$(HB_MACRO)_fast_1p32V_m55C.lib

# Setting ADDITIONAL_LIBS makes the slang frontend take the macro from its
# Liberty view as a black box.
export ADDITIONAL_LIBS = $(ADDITIONAL_TYP_LIBS)

# SYNTHESIS
# Hierarchy is kept so that area can be read per unit.
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2

# FLOORPLAN
# Twelve macros (eight for the line RAM, four for the reorder buffer) sit in
# two columns of six rows with three standard cell bands between them. Pins
# go on the left and right edges, where no macro row reaches the core edge.
# The die leaves room for the buffers that repair adds after global routing:
# on a 1,800 um die the layout build reached 78% utilization (macros
# included) and legalization failed after that repair, so the die is 2,200 um
# (about 52% with the macros).
export DIE_AREA = 0 0 2200 2200
export CORE_AREA = 20 20 2180 2180
export MACRO_PLACEMENT_TCL = $(HB_ROOT)/syn/macro_place.tcl
export MACRO_PLACE_HALO = 10 10
export PDN_TCL = $(HB_ROOT)/syn/pdn.tcl
export PLACE_PINS_ARGS = -exclude top:* -exclude bottom:*

# PLACEMENT AND ROUTING
# The macros block Metal1 to Metal4, and Metal5 runs only across them, so
# TopMetal1 is opened for routing to give vertical tracks over the macro
# columns (the clock tree otherwise detours around them). Global routing
# showed about 25% usage on a larger die, so placement is not routability
# driven. A target density below the old 0.72 spreads the cells so that
# repair finds free sites near each net.
export PLACE_DENSITY = 0.62
export TNS_END_PERCENT = 100
export MAX_ROUTING_LAYER = TopMetal1
export GPL_ROUTABILITY_DRIVEN = 0

# CLOCK TREE
# Repair after the clock tree runs in the hook, once the port clock latency
# has been taken from the new tree.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(HB_ROOT)/syn/cts_port_latency.tcl

# GLOBAL ROUTING
# A global route left with an overflow edge goes on to the detailed router,
# which is the judge of routability, and the report fails on any router DRC
# violation. Setup and hold are repaired once more after the antenna repair.
export GLOBAL_ROUTE_ARGS = -congestion_iterations 30 -congestion_report_iter_step 5 -allow_congestion -verbose
export POST_GLOBAL_ROUTE_TCL = $(HB_ROOT)/syn/grt_repair.tcl
