# layout of one unit of the block, named by DESIGN_NICKNAME, whose top module is DESIGN_NAME, from its
# synthesized netlist (SYNTH_NETLIST_FILES)
PNR_HOME := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
PNR_UNIT := $(or $(DESIGN_NICKNAME),$(DESIGN_NAME))

export PLATFORM = ihp-sg13g2
export DESIGN_NAME ?= fb_txmux
export VERILOG_FILES = $(abspath $(PNR_HOME)/../../rtl/$(DESIGN_NAME).v)
export SDC_FILE = $(abspath $(PNR_HOME)/../fb.sdc)

# slow 1.08 V 125 C and fast 1.32 V -40 C
export CORNERS = slow fast

# sram macros of the ram wrapper
PNR_SRAM := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
PNR_MACROS := RM_IHPSG13_2P_256x32_c2_bm_bist RM_IHPSG13_2P_64x32_c2
export ADDITIONAL_LEFS = $(foreach m,$(PNR_MACROS),$(PNR_SRAM)/lef/$(m).lef)
export ADDITIONAL_GDS = $(foreach m,$(PNR_MACROS),$(PNR_SRAM)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(PNR_MACROS),$(PNR_SRAM)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(PNR_MACROS),$(PNR_SRAM)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(PNR_MACROS),$(PNR_SRAM)/lib/$(m)_fast_1p32V_m55C.lib)
export PDN_TCL = $(PNR_HOME)/pdn.tcl

# floorplan
# fb_txmux has 1,192 port bits on 1,152 cells, so its pins and not its cells set the die
PNR_MACRO_UNITS := fb_pack fb_linebuf fb_linebuf_dec fb_rxparse
ifneq ($(filter $(PNR_UNIT),$(PNR_MACRO_UNITS)),)
export CORE_UTILIZATION ?= 30
export MACRO_PLACE_HALO ?= 20 20
else ifeq ($(PNR_UNIT),fb_txmux)
export CORE_UTILIZATION ?= 15
else ifeq ($(PNR_UNIT),fb_rst_sync)
# the reset synchronizer is three cells, so its die is fixed at the least core that the power ring takes
export DIE_AREA ?= 0 0 140 140
export CORE_AREA ?= 20 20 120 120
else
export CORE_UTILIZATION ?= 45
endif
export CORE_ASPECT_RATIO ?= 1
export PLACE_DENSITY ?= 0.60

# timing repair
export HOLD_SLACK_MARGIN ?= 0.2
# the decoder loop runs between the parts of fb_dlane with little margin, so its repair aims at 0.1 ns of
# setup slack that routing can then take
ifeq ($(PNR_UNIT),fb_dlane)
export SETUP_SLACK_MARGIN ?= 0.1
endif
export TNS_END_PERCENT ?= 100

# fill cells only, because decaps break rule M1.b
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2
export USE_FILL = 1

# data pins only in the steps before the reset net is buffered
export PRE_FLOORPLAN_TCL = $(PNR_HOME)/reset_untimed.tcl
export POST_FLOORPLAN_TCL = $(PNR_HOME)/reset_timed.tcl
export PRE_GLOBAL_PLACE_TCL = $(PNR_HOME)/reset_untimed.tcl
export POST_GLOBAL_PLACE_TCL = $(PNR_HOME)/reset_timed.tcl

# hold on the routed layout
export POST_DETAIL_ROUTE_TCL = $(PNR_HOME)/route_hold.tcl

# slack per corner, unrouted nets and router violations for the results script
export POST_FINAL_REPORT_TCL = $(PNR_HOME)/corners.tcl
