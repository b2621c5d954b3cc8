# line, branch and user coverage of the top-level testbench, built and run by the second simulator
# the build rule is that of sim.mk with coverage counters added, and every run writes its own data file
override SIM := verilator
include tools/sim.mk

COVERAGE_BUILD ?= build/coverage
COVERAGE_FILE ?= $(SIM_BUILD)/coverage/$(TEST)_l$(LANES)_m$(MAX_BITS)_s$(SEED).dat
COVERAGE_FILES ?= $(wildcard $(COVERAGE_BUILD)/runs/coverage/*.dat)
COVERAGE_INFO ?= $(COVERAGE_BUILD)/coverage.info
COVERAGE_ANNOTATE ?= $(COVERAGE_BUILD)/annotated

SIM_VL_FLAGS += --coverage-line --coverage-user
override PLUSARGS += +verilator+coverage+file+$(COVERAGE_FILE)

.PHONY: coverage-build coverage-merge

coverage-build: sim-build

# runs the binary that coverage-build made, so that a source edited during the runs cannot rebuild it
.PHONY: coverage-run
coverage-run:
	@test -x $(SIM_VL_DIR)/tb_top || { echo "no coverage build in $(SIM_VL_DIR)"; exit 1; }
	@mkdir -p $(dir $(COVERAGE_FILE))
	timeout $(SIM_TIMEOUT) $(SIM_VL_DIR)/tb_top +verilator+seed+$(SEED) +verilator+rand+reset+2 +test=$(TEST) \
	    $(PLUSARGS)

coverage-merge:
	@test -n "$(COVERAGE_FILES)" || { echo "no coverage data to merge"; exit 1; }
	verilator_coverage --write $(COVERAGE_BUILD)/merged.dat $(COVERAGE_FILES)
	verilator_coverage --write-info $(COVERAGE_INFO) $(COVERAGE_BUILD)/merged.dat
	rm -rf $(COVERAGE_ANNOTATE)
	verilator_coverage --annotate $(COVERAGE_ANNOTATE) --annotate-all $(COVERAGE_BUILD)/merged.dat \
	    > $(COVERAGE_BUILD)/annotate.log

# one unit testbench, given as its sources, top module, seed and plusargs
UNIT ?= unit
UNIT_SOURCES ?=
UNIT_TOP ?=
UNIT_SEED ?= 1
UNIT_PLUSARGS ?=
UNIT_DIR = $(COVERAGE_BUILD)/units/$(UNIT)
UNIT_FILE = $(COVERAGE_BUILD)/runs/coverage/unit_$(UNIT).dat

.PHONY: coverage-unit
coverage-unit:
	@mkdir -p $(UNIT_DIR) $(dir $(UNIT_FILE))
	verilator $(SIM_VL_FLAGS) $(SIM_COMMON) --Mdir $(UNIT_DIR) --top-module $(UNIT_TOP) $(UNIT_SOURCES) \
	    -o $(UNIT_TOP) > $(UNIT_DIR)/build.log 2>&1 || { tail -30 $(UNIT_DIR)/build.log; exit 1; }
	timeout $(SIM_TIMEOUT) $(UNIT_DIR)/$(UNIT_TOP) +verilator+seed+$(UNIT_SEED) +verilator+rand+reset+2 \
	    $(UNIT_PLUSARGS) +verilator+coverage+file+$(UNIT_FILE)
