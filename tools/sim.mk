# simulator commands for the top-level testbench and the bus model self-test
# SIM selects the simulator: poppy (of record) or verilator (coverage, second opinion)
SIM ?= poppy
LANES ?= 8
MAX_BITS ?= 16
# the COLOR parameter, given only for a design that has it
COLOR ?=
SEED ?= 1
TEST ?= reg_reset
PLUSARGS ?=
SIM_BUILD ?= build/sim
SIM_TIMEOUT ?= 3600

# the simulation file list of the design (RTL and macro models), else the macro models and the RTL list
SIM_F ?= rtl/fb_sim.f
SIM_RTL_F ?= rtl/fb_rtl.f
SIM_RTL_FILES = $(sort $(wildcard rtl/*.v))
SIM_DESIGN = $(if $(wildcard $(SIM_F)),-f $(SIM_F),-f dv/models/sram_models.f -f $(SIM_RTL_F))
SIM_COMMON = --timescale 1ns/100ps
# the design list comes first, so that its own include folder is searched first
SIM_TOP_FILES = $(SIM_DESIGN) +incdir+rtl/include +incdir+dv/tb -F dv/tb/tb_top.f
SIM_DEFINES = +define+TB_LANES=$(LANES) +define+TB_MAX_BITS=$(MAX_BITS) $(if $(COLOR),+define+TB_COLOR=$(COLOR))
SIM_VL_FLAGS = --binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint \
    -Wno-style -Wno-TIMESCALEMOD --output-split 20000 --output-split-cfuncs 2000 -j $(shell nproc)
SIM_VL_DIR = $(SIM_BUILD)/verilator_l$(LANES)_m$(MAX_BITS)$(if $(COLOR),_c$(COLOR))
SIM_VL_SELFTEST_DIR = $(SIM_BUILD)/verilator_selftest

.PHONY: sim-build sim-run sim-selftest

ifeq ($(SIM),verilator)

sim-build: $(SIM_VL_DIR)/tb_top

$(SIM_VL_DIR)/tb_top: $(SIM_RTL_FILES) $(wildcard $(SIM_F) $(SIM_RTL_F) dv/tb/*.sv dv/tb/*.svh dv/tb/*.f dv/checkers/*.sv rtl/include/*.vh)
	@mkdir -p $(SIM_VL_DIR)
	verilator $(SIM_VL_FLAGS) $(SIM_COMMON) $(SIM_DEFINES) --Mdir $(SIM_VL_DIR) --top-module tb_top \
	    $(SIM_TOP_FILES) -o tb_top > $(SIM_VL_DIR)/build.log 2>&1 || { tail -30 $(SIM_VL_DIR)/build.log; exit 1; }

sim-run: sim-build
	timeout $(SIM_TIMEOUT) $(SIM_VL_DIR)/tb_top +verilator+seed+$(SEED) +verilator+rand+reset+2 +test=$(TEST) \
	    $(PLUSARGS)

sim-selftest:
	@mkdir -p $(SIM_VL_SELFTEST_DIR)
	verilator $(SIM_VL_FLAGS) $(SIM_COMMON) --Mdir $(SIM_VL_SELFTEST_DIR) --top-module tb_selftest \
	    +incdir+dv/tb -F dv/tb/selftest/selftest.f -o tb_selftest > $(SIM_VL_SELFTEST_DIR)/build.log 2>&1 \
	    || { tail -30 $(SIM_VL_SELFTEST_DIR)/build.log; exit 1; }
	timeout $(SIM_TIMEOUT) $(SIM_VL_SELFTEST_DIR)/tb_selftest +verilator+seed+$(SEED)

else

# the simulator of record compiles and runs in one step, so there is nothing to build ahead
sim-build:
	@true

sim-run:
	timeout $(SIM_TIMEOUT) poppy sim $(SIM_COMMON) $(SIM_DEFINES) $(SIM_TOP_FILES) --top tb_top --seed $(SEED) \
	    -initreg random:$(SEED) +test=$(TEST) $(PLUSARGS)

sim-selftest:
	timeout $(SIM_TIMEOUT) poppy sim $(SIM_COMMON) +incdir+dv/tb -F dv/tb/selftest/selftest.f --top tb_selftest --seed $(SEED)

endif
