# layout of every unit: gatesyn, then the stock OpenROAD-flow-scripts with laypnr as its OpenROAD
PDK_ROOT ?= /opt/pdk
FLOW_HOME ?= /opt/orfs/flow
PNR_UNITS := fb_rst_sync fb_txmux fb_rate fb_genc fb_csr fb_rdma fb_wdma fb_pack fb_linebuf fb_rxparse fb_run fb_ctx \
    fb_dlane fb_linebuf_dec fb_dlane_owe
PNR_OUT := $(abspath $(BUILD))/pnr
PNR_CONFIG := $(CURDIR)/syn/pnr/config.mk
PNR_ROUTER := /usr/local/bin/laypnr
PNR_CORES ?= 6
PNR_UNIT_DIR = $(PNR_OUT)/$(UNIT)
PNR_FLOW_DIR = $(PNR_UNIT_DIR)/flow
PNR_RESULTS = $(PNR_FLOW_DIR)/results/ihp-sg13g2/$(UNIT)/base
PNR_KIT := $(PDK_ROOT)/ihp-sg13g2/libs.ref
PNR_SDC := syn/fb.sdc

# units built at the parameters of their instance in the default build, where these are not the module's
# defaults: the module (the unit's own name if none is given) and its parameters
PNR_MODULE_fb_linebuf_dec := fb_linebuf
PNR_PARAMS_fb_linebuf_dec := LANES=8,MAX_BITS=16,DECODER=1,COLOR=1
PNR_PARAMS_fb_dlane_owe := COLOR=1,SLOT_W=4
pnr_module = $(or $(PNR_MODULE_$(1)),$(1))
pnr_params = $(PNR_PARAMS_$(1))
PNR_MODULE = $(call pnr_module,$(UNIT))
PNR_PARAM_FLAGS = $(addprefix -G ,$(subst $(syn_comma), ,$(call pnr_params,$(UNIT))))

# the lane units keep their registers as written and skip the rewrites hardest to prove, since eqcheck gave
# no answer in about 50 minutes on their routed netlists built with free registers
PNR_PROVABLE_UNITS := fb_ctx fb_dlane

# the lane units are synthesized by parts (tools/partsyn.sh): each module that the top instantiates alone, at
# the parameters of its instance and with stages of its own, and the top with those modules as black boxes, so
# that eq.mk proves each part with its own stages; pnr_parts lists them from the unit's own RTL
PNR_PARTS_UNITS ?= fb_ctx fb_dlane
pnr_parts = $(sort $(shell sed -n 's/^  \(fb_[a-z0-9_]*\) [\#u].*/\1/p' rtl/$(1).v))

# slow corner cells and every sram macro, technology and cell LEF for the wires, the platform's barred cells
PNR_SYN_COMMON = -I rtl/include -y rtl +libext+.v \
    --lib $(PNR_KIT)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
    $(addprefix --lib ,$(wildcard $(PNR_KIT)/sg13g2_sram/lib/*_slow_1p08V_125C.lib)) \
    --lef $(PNR_KIT)/sg13g2_stdcell/lef/sg13g2_tech.lef --lef $(PNR_KIT)/sg13g2_stdcell/lef/sg13g2_stdcell.lef \
    $(addprefix --lef ,$(wildcard $(PNR_KIT)/sg13g2_sram/lef/*.lef)) \
    --sdc $(PNR_SDC) --same-polarity \
    --dont-use sg13g2_lgcp_1 --dont-use sg13g2_sighold --dont-use sg13g2_slgcp_1 --dont-use sg13g2_dfrbp_2 \
    --threads $(PNR_CORES) $(if $(filter $(UNIT),$(PNR_PROVABLE_UNITS)),--registers keep --provable)
PNR_SYN_FLAGS = --top $(PNR_MODULE) rtl/$(PNR_MODULE).v $(PNR_PARAM_FLAGS) $(PNR_SYN_COMMON) \
    --stages $(PNR_UNIT_DIR)/stages --stat $(PNR_UNIT_DIR)/synth_stat.txt

# synthesis of UNIT into folder $(1): synth.v, synth_stat.txt and stages, with one stages folder a module for
# the units of PNR_PARTS_UNITS
ifneq ($(filter $(UNIT),$(PNR_PARTS_UNITS)),)
pnr_synthesize = PARTSYN_FLAGS="$(PNR_SYN_COMMON)" PARTSYN_LIB=$(SYN_SLOW_LIB) \
    tools/partsyn.sh $(UNIT) $(1) $(call pnr_parts,$(UNIT))
else
pnr_synthesize = gatesyn $(PNR_SYN_FLAGS) -o $(1)/synth.v
endif

.PHONY: pnr pnr-unit

# the netlist of make synth at the default build, simulated after the layouts and proofs of every unit
PNR_NETSIM_NETLIST = $(SYNTH_OUT_flat)/fb_top.v
PNR_NETSIM_FLAGS = NETLIST=$(PNR_NETSIM_NETLIST) NETSIM_LANES=8 NETSIM_MAX_BITS=16 NETSIM_COLOR=1
PNR_NETSIM_MISSING = echo "pnr: no netlist $(PNR_NETSIM_NETLIST) to simulate, run make synth first"
pnr_netsim = if test -s $(PNR_NETSIM_NETLIST); then \
	    $(MAKE) --no-print-directory netsim-reset $(PNR_NETSIM_FLAGS) || failed="$$failed netsim-reset"; \
	    $(MAKE) --no-print-directory netsim-test $(PNR_NETSIM_FLAGS) || failed="$$failed netsim-test"; \
	else \
	    $(PNR_NETSIM_MISSING); failed="$$failed netsim-reset netsim-test"; \
	fi;
PNR_RUN_UNITS = $(or $(UNIT),$(PNR_UNITS))

# UNIT=name lays out and proves one unit; without it every unit is laid out and proved, and then the netlist
# of make synth is simulated. A part that fails does not stop the others, and each one is named at the end.
pnr:
	@$(if $(UNIT),,test -s $(PNR_NETSIM_NETLIST) || $(PNR_NETSIM_MISSING);)
	@mkdir -p $(PNR_OUT); failed=""; \
	for unit in $(PNR_RUN_UNITS); do \
	    $(MAKE) --no-print-directory pnr-unit UNIT=$$unit || failed="$$failed layout:$$unit"; \
	done; \
	python3 syn/pnr/results.py --out $(PNR_OUT)/results.txt $(addprefix $(PNR_OUT)/,$(PNR_RUN_UNITS)) \
	    || failed="$$failed results"; \
	$(MAKE) --no-print-directory eq-all EQ_UNITS="$(PNR_RUN_UNITS)" EQ_PNR=$(PNR_OUT) PARAMS= || failed="$$failed eq"; \
	$(if $(UNIT),,$(pnr_netsim)) \
	test -z "$$failed" || { echo "pnr: failed:$$failed"; exit 1; }
	@echo "pnr: $(if $(UNIT),$(UNIT) laid out and proved,every unit laid out and proved and the block's netlist simulated)"

pnr-unit:
	@test -n "$(UNIT)" || { echo "pnr-unit: UNIT is not set"; exit 1; }
	@rm -rf $(PNR_UNIT_DIR) && mkdir -p $(PNR_UNIT_DIR)
	@echo "pnr: $(UNIT) synthesis"
	@start=$$(date +%s); \
	$(call pnr_synthesize,$(PNR_UNIT_DIR)) > $(PNR_UNIT_DIR)/synth.log 2>&1 \
	    || { tail -20 $(PNR_UNIT_DIR)/synth.log; exit 1; }; \
	$(call syn_sdc_check,$(PNR_UNIT_DIR)/synth.log,pnr $(UNIT)); \
	echo "synthesis_s $$(( $$(date +%s) - start ))" > $(PNR_UNIT_DIR)/runtime.txt
	@echo "pnr: $(UNIT) layout"
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) DESIGN_NAME=$(PNR_MODULE) \
	    DESIGN_NICKNAME=$(UNIT) WORK_HOME=$(PNR_FLOW_DIR) FLOW_HOME=$(FLOW_HOME) PDK_ROOT=$(PDK_ROOT) \
	    OPENROAD_EXE=$(PNR_ROUTER) SYNTH_NETLIST_FILES=$(PNR_UNIT_DIR)/synth.v NUM_CORES=$(PNR_CORES) \
	    > $(PNR_UNIT_DIR)/flow.log 2>&1; \
	status=$$?; echo "layout_s $$(( $$(date +%s) - start ))" >> $(PNR_UNIT_DIR)/runtime.txt; \
	test $$status -eq 0 || { tail -20 $(PNR_UNIT_DIR)/flow.log; exit 1; }
	@cp $(PNR_RESULTS)/6_final.v $(PNR_UNIT_DIR)/final.v
