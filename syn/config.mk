# Tychy-PTA layout on ASAP7

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
include $(SYN_DIR)/macros.mk

# Design and netlist
export PLATFORM            = asap7
export DESIGN_NAME        ?= ty_pta_top
export DESIGN_NICKNAME    ?= $(DESIGN_NAME)
export SDC_FILE            = $(SYN_DIR)/ty_pta.sdc

# Units of Tychy-LHR and Tychy-FPS take their own constraints
ifneq ($(filter ty_lhr_%,$(DESIGN_NAME)),)
  export SDC_FILE = $(SYN_DIR)/ty_lhr.sdc
endif
ifneq ($(filter ty_fps_%,$(DESIGN_NAME)),)
  export SDC_FILE = $(SYN_DIR)/ty_fps.sdc
endif

# make pnr gives DESIGN_NAME and the synthesized netlist in SYNTH_NETLIST_FILES

# Corners: slow for setup, fast for hold
export CORNER  = WC
export CORNERS = WC BC
export ADDITIONAL_LEFS = $(foreach macro,$(TY_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(TY_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION  ?= 50
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= 0.60
export MACRO_PLACE_HALO   = 2 2
export GDS_ALLOW_EMPTY    = fake.*

# Spread the read master's 978 ports over a larger die, because at 50% its edge holds only 968
ifeq ($(DESIGN_NAME),ty_axi_rd)
  export CORE_UTILIZATION = 30
endif

# Spread the hash table over a larger die. Each row bit is an XOR of up to 29 key bits in every
# insert and expansion lane, and at 50% the global route ended with 34% of the die over capacity.
ifeq ($(DESIGN_NAME),ty_hash)
  export CORE_UTILIZATION = 30
endif

# Place the ports of the Tychy-FPS store and lanes on two layers a side, because their 17,139 and
# 16,662 port bits fill one layer of a 50% die. The lanes' cells take only 12,000 um2, so their
# die is also spread to 12%.
ifneq ($(filter ty_fps_store ty_fps_lanes,$(DESIGN_NAME)),)
  export IO_PLACER_H = M4 M6
  export IO_PLACER_V = M5 M7
endif
ifeq ($(DESIGN_NAME),ty_fps_lanes)
  export CORE_UTILIZATION = 12
endif

# Place the store's 32 bank macros in a fixed grid. The macro placer ranks each trial arrangement by
# its routed length, and over the store's port nets it had placed nothing after 12 minutes. At 50%
# the global route still overflowed by 24,000 tracks after 30 rounds, nearly all of it in the 12 um
# strip below the bottom row of macros, so the store is placed at 30%.
ifeq ($(DESIGN_NAME),ty_fps_store)
  export MACRO_PLACEMENT_TCL = $(SYN_DIR)/fps_store_macros.tcl
  export CORE_UTILIZATION = 30
endif

# Leave out the congestion reports of every fifth global route round on ty_attn, to spare memory
# on its 1.1 million cells
ifeq ($(DESIGN_NAME),ty_attn)
  export GLOBAL_ROUTE_ARGS = -congestion_iterations 30
endif

# Repair hold 20 ps past zero, because the final extraction moved hold at BC by a few ps from the routing estimate
export HOLD_SLACK_MARGIN = 20

# Time the reset, and refer every port to a register's clock, from clock tree synthesis on. The flow
# drops SDC_FILE before that stage, so the script finds the block's budgets by a name of its own.
export PRE_CTS_TCL = $(SYN_DIR)/port_timing.tcl
export PORT_TIMING_SDC = $(SDC_FILE)

# Report slack by corner, cell counts, routing and the final rule check
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/layout_summary.tcl
