# simulation of a synthesized netlist of fb_top: the reset check from unknown state and short top-level tests
# NETLIST selects the netlist, NETSIM_LANES, NETSIM_MAX_BITS and NETSIM_COLOR the build it was synthesized at
NETSIM_LANES ?= 1
NETSIM_MAX_BITS ?= 8
NETSIM_COLOR ?= 1
NETSIM_BUILD = l$(NETSIM_LANES)_m$(NETSIM_MAX_BITS)
NETSIM_NETLIST = $(or $(NETLIST),$(BUILD)/netsim/$(NETSIM_BUILD)/fb_top.v)
NETSIM_OUT = $(BUILD)/netsim/run_$(NETSIM_BUILD)
NETSIM_CELLS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
NETSIM_TIMEOUT ?= 14400

# the top-level tests of each build: short loopback frames, at the default build one of them in color under
# the transform
NETSIM_TEST_l1_m8 := random_42
NETSIM_TEST_l8_m16 := loopback_one_band color_loopback_m2_overlay_b8
NETSIM_TEST ?= $(NETSIM_TEST_$(NETSIM_BUILD))

.PHONY: netsim netsim-syn netsim-files netsim-reset netsim-test

netsim: netsim-reset netsim-test

# the reduced build, synthesized with the block's script and constraints
netsim-syn:
	@mkdir -p $(BUILD)/netsim/$(NETSIM_BUILD)
	@PDK_ROOT=$(PDK_ROOT) $(SYN_TOOL) tools/eqsyn.tcl fb_top $(RTL_F) $(BUILD)/netsim/$(NETSIM_BUILD) $(SYN_SDC) \
	    $(BUILD)/netsim/$(NETSIM_BUILD)/stages LANES=$(NETSIM_LANES),MAX_BITS=$(NETSIM_MAX_BITS) $(SYN_SLOW_LIB) \
	    $(SYN_SRAM_SLOW_LIBS) > $(BUILD)/netsim/$(NETSIM_BUILD)/synth.log 2>&1 \
	    || { tail -40 $(BUILD)/netsim/$(NETSIM_BUILD)/synth.log; exit 1; }
	@$(call syn_sdc_check,$(BUILD)/netsim/$(NETSIM_BUILD)/synth.log,netsim-syn)
	@grep -E '^(cells|registers|area) ' $(BUILD)/netsim/$(NETSIM_BUILD)/synth.log

# the netlist's top is renamed, so that the testbench's fb_top is the wrapper that checks the build
netsim-files:
	@test -s $(NETSIM_NETLIST) || { echo "netsim: no netlist $(NETSIM_NETLIST)"; exit 1; }
	@mkdir -p $(NETSIM_OUT)
	@sed -E 's/^module fb_top\(/module fb_top_netlist(/' $(NETSIM_NETLIST) > $(NETSIM_OUT)/fb_top_netlist.v
	@test "$$(grep -c '^module fb_top_netlist(' $(NETSIM_OUT)/fb_top_netlist.v)" = 1 \
	    || { echo "netsim: $(NETSIM_NETLIST) holds no module fb_top"; exit 1; }
	@python3 dv/netlist/line_lengths.py $(NETSIM_OUT)/fb_top_netlist.v --lanes $(NETSIM_LANES) \
	    --out $(NETSIM_OUT)/fb_netlist_lines.svh
	@{ echo "-nospecify"; \
	   echo "$(NETSIM_CELLS)/sg13g2_udp.v"; \
	   echo "$(NETSIM_CELLS)/sg13g2_stdcell.v"; \
	   cat dv/models/sram_models.f; \
	   echo "$(NETSIM_OUT)/fb_top_netlist.v"; } > $(NETSIM_OUT)/netlist.f
	@{ echo "-f $(NETSIM_OUT)/netlist.f"; \
	   echo "+define+NETLIST_LANES=$(NETSIM_LANES)"; \
	   echo "+define+NETLIST_MAX_BITS=$(NETSIM_MAX_BITS)"; \
	   echo "+define+NETLIST_COLOR=$(NETSIM_COLOR)"; \
	   echo "+incdir+$(NETSIM_OUT)"; \
	   echo "dv/netlist/fb_top_netlist_wrap.sv"; } > $(NETSIM_OUT)/design.f

# every control output known from the first edge after a reset from unknown state
netsim-reset: netsim-files
	@echo "netsim: reset from unknown state, $(NETSIM_NETLIST)"
	@timeout $(NETSIM_TIMEOUT) poppy sim --timescale 1ns/10ps -f $(NETSIM_OUT)/netlist.f \
	    dv/netlist/tb_netlist_reset.sv --top tb_netlist_reset --seed 1 > $(NETSIM_OUT)/reset.log 2>&1; \
	    status=$$?; grep -E '^(unknown|not idle|note|PASS|FAIL)|ports idle' $(NETSIM_OUT)/reset.log; \
	    test $$status = 0 && grep -q '^PASS netlist_reset' $(NETSIM_OUT)/reset.log \
	    || { tail -20 $(NETSIM_OUT)/reset.log; echo "netsim: the reset check failed (exit $$status)"; exit 1; }

# The runner's simulator call reads the testbench through tools/sim.mk, whose list binds the checkers into the
# RTL's hierarchy, so its make is given the netlist list of dv/netlist in its place.
NETSIM_TOP_FILES = -f\ $(NETSIM_OUT)/design.f\ +incdir+rtl/include\ +incdir+dv/tb\ -F\ dv/netlist/tb_netlist.f

netsim-test: netsim-files
	@test -n "$(NETSIM_TEST)" || { echo "netsim: no test for the build $(NETSIM_BUILD), set NETSIM_TEST"; exit 1; }
	@echo "netsim: $(NETSIM_TEST) at LANES $(NETSIM_LANES) MAX_BITS $(NETSIM_MAX_BITS) COLOR $(NETSIM_COLOR), $(NETSIM_NETLIST)"
	@MAKEFLAGS='-- SIM_TOP_FILES=$(NETSIM_TOP_FILES)' python3 dv/tests/run_tests.py --group all \
	    --only $(NETSIM_TEST) --design-files $(NETSIM_OUT)/design.f --build $(NETSIM_OUT)/top --jobs 1 \
	    --timeout $(NETSIM_TIMEOUT) 2>&1 | tee $(NETSIM_OUT)/test.log
	@grep -q '^$(words $(NETSIM_TEST)) passed, 0 failed' $(NETSIM_OUT)/test.log \
	    || { echo "netsim: not every test passed"; exit 1; }
