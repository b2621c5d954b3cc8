# Frogbit-LS build: lint, elab and test are the per-landing checks
SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
BUILD ?= build
RTL_F := rtl/fb_rtl.f
SIM_F := rtl/fb_sim.f
INC := rtl/include

# shipped builds: every LANES at MAX_BITS 16, every MAX_BITS at LANES 8 or 2 as the top-level tests build them,
# and MAX_BITS 8 and 12 at other lane counts
LINT_BUILDS := 1:16 2:16 4:16 8:16 8:8 8:10 8:12 1:8 1:12 2:8 2:9 2:11 2:13 2:14 2:15 4:12

.PHONY: all lint lint-verilator lint-slang elab test test-unit test-top test-verilator test-perf test-random mutants coverage model compression syn-unit synth pnr eq eq-all eq-syn netsim netsim-syn clean

all: lint elab test

lint: lint-verilator lint-slang

# each build with COLOR 1 and with COLOR 0
LINT_NAMES := $(foreach build,$(subst :,_,$(LINT_BUILDS)),$(build)_1 $(build)_0)
lint-verilator: $(addprefix lint-verilator-,$(LINT_NAMES))
lint-slang: $(addprefix lint-slang-,$(LINT_NAMES))

# one target a build, so make -j lints them side by side
lint-verilator-%:
	@echo "lint: verilator LANES=$(word 1,$(subst _, ,$*)) MAX_BITS=$(word 2,$(subst _, ,$*)) COLOR=$(word 3,$(subst _, ,$*))"
	@verilator --lint-only -Wall -I$(INC) --top-module fb_top -GLANES=$(word 1,$(subst _, ,$*)) \
	    -GMAX_BITS=$(word 2,$(subst _, ,$*)) -GCOLOR=$(word 3,$(subst _, ,$*)) rtl/lint/waivers.vlt \
	    -f dv/models/sram_models.f -f $(RTL_F)

lint-slang-%:
	@echo "lint: slang LANES=$(word 1,$(subst _, ,$*)) MAX_BITS=$(word 2,$(subst _, ,$*)) COLOR=$(word 3,$(subst _, ,$*))"
	@slang -q --top fb_top -I $(INC) -G LANES=$(word 1,$(subst _, ,$*)) -G MAX_BITS=$(word 2,$(subst _, ,$*)) \
	    -G COLOR=$(word 3,$(subst _, ,$*)) -Wextra -f dv/models/sram_models.f -f $(RTL_F)

model:
	$(MAKE) -C dv/model

# unit testbenches, top-level tests in the simulator of record, and the same testbench in Verilator
VERILATOR_TESTS := reg_reset_l2 loopback_l2_overlay_black_s32_b8 loopback_l2_runedge_s32_b16_l2

test: model
	@mkdir -p $(BUILD)/test
	$(MAKE) --no-print-directory sim-selftest SIM_BUILD=$(BUILD)/sim 2>&1 | tee $(BUILD)/test/selftest.log
	python3 dv/tests/run_units.py --build $(BUILD)/units 2>&1 | tee $(BUILD)/test/units.log
	python3 dv/tests/run_tests.py --group quick --build $(BUILD)/top 2>&1 | tee $(BUILD)/test/top.log
	python3 dv/tests/run_tests.py --group perf --build $(BUILD)/perf 2>&1 | tee $(BUILD)/test/perf.log
	python3 dv/tests/run_tests.py --sim verilator --only $(VERILATOR_TESTS) --build $(BUILD)/top_verilator \
	    2>&1 | tee $(BUILD)/test/verilator.log
	python3 dv/tests/compression.py --out $(BUILD)/compression
	@python3 dv/tests/summary.py $(BUILD)/test/selftest.log $(BUILD)/test/units.log $(BUILD)/test/top.log \
	    $(BUILD)/test/perf.log $(BUILD)/test/verilator.log

test-unit: model
	python3 dv/tests/run_units.py --build $(BUILD)/units

test-top: model
	python3 dv/tests/run_tests.py --group quick --build $(BUILD)/top

test-verilator: model
	python3 dv/tests/run_tests.py --group quick --sim verilator --build $(BUILD)/top_verilator

test-perf: model
	python3 dv/tests/run_tests.py --group perf --build $(BUILD)/perf

# every seed of the random set, the first of which also run in the quick group
test-random: model
	python3 dv/tests/run_tests.py --group all --only 'random_[0-9]+' --build $(BUILD)/random

# line and branch coverage of the RTL by the same testbench in Verilator
coverage: model
	python3 dv/coverage/coverage.py --build $(BUILD)/coverage

# deliberate test bugs of dv/mutants/mutants.tsv and probes.tsv, each applied to a copy of rtl/
mutants: model
	python3 dv/mutants/run.py --build $(BUILD)/mutants

compression: model
	python3 dv/tests/compression.py

clean:
	rm -rf $(BUILD)

include tools/syn.mk
include tools/sim.mk
include dv/formal/formal.mk
include tools/pnr.mk
include tools/eq.mk
include tools/netsim.mk
