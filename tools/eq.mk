# equivalence of a unit's netlist with its RTL, and synthesis of a unit with its stages kept for it
EQ_LIB := $(SYN_SLOW_LIB)
EQ_MACRO_LIBS = $(SYN_SRAM_SLOW_LIBS)
EQ_CLOCKS ?= clk_i
EQ_BUDGET_S ?= 3600
# the lane units are proved from a reset, as their registers are kept as written but not their power-up
EQ_RESET_UNITS := fb_ctx fb_dlane
EQ_RESET ?= $(if $(filter $(UNIT),$(EQ_RESET_UNITS)),rst_ni=0)
PARAMS ?=

# the layout flow leaves synth.v, stages and final.v in build/pnr/UNIT
EQ_PNR ?= build/pnr
EQ_NETLIST = $(or $(NETLIST),$(EQ_PNR)/$(UNIT)/final.v)
EQ_STAGES = $(or $(STAGES),$(EQ_PNR)/$(UNIT)/stages)
EQ_UNITS ?= $(PNR_UNITS)
EQ_OUT = $(BUILD)/eq/$(UNIT)$(EQ_TAG)
EQ_TAG ?=
# a unit of the layout at other parameters than its module's defaults is proved at those (pnr.mk)
EQ_MODULE = $(call pnr_module,$(UNIT))
EQ_PARAMS = $(or $(PARAMS),$(call pnr_params,$(UNIT)))

.PHONY: eq eq-all eq-syn

# a unit of PNR_PARTS_UNITS is proved in two links by eqparts.sh: its routed netlist against the synthesized
# one (EQ_SYNTH), and each part, and the top with the parts as boxes, against the RTL, each with its own stages
EQ_SYNTH = $(or $(SYNTH),$(EQ_PNR)/$(UNIT)/synth.v)
# parts proved at once; the largest part needed 3 GB and the run about 1,240 s with two at once
EQ_JOBS ?= 2
EQ_ENV = EQ_LIBS=$(EQ_LIB) EQ_MACRO_LIBS="$(EQ_MACRO_LIBS)" EQ_CLOCKS="$(EQ_CLOCKS)" EQ_BUDGET_S=$(EQ_BUDGET_S) \
    EQ_RESET=$(EQ_RESET) EQ_JOBS=$(EQ_JOBS)

eq:
	@test -n "$(UNIT)" || { echo "eq: UNIT is not set"; exit 1; }
	@mkdir -p $(dir $(EQ_OUT))
ifneq ($(filter $(UNIT),$(PNR_PARTS_UNITS)),)
	@test -z "$(PARAMS)" || { echo "eq: $(UNIT) is proved by parts at its default parameters only"; exit 1; }
	@$(EQ_ENV) EQ_PARTS="$(call pnr_parts,$(UNIT))" \
	    tools/eqparts.sh $(UNIT) $(EQ_NETLIST) $(EQ_SYNTH) $(EQ_STAGES) $(EQ_OUT) 2>&1 | tee $(EQ_OUT).log
else
	@$(EQ_ENV) EQ_LABEL=$(UNIT) tools/eq.sh $(EQ_MODULE) $(EQ_NETLIST) $(EQ_STAGES) $(EQ_OUT) $(EQ_PARAMS) 2>&1 \
	    | tee $(EQ_OUT).log
endif

# the routed netlist of every unit, one after the other; a unit without one fails
eq-all:
	@failed=""; for unit in $(EQ_UNITS); do \
	    $(MAKE) --no-print-directory eq UNIT=$$unit EQ_PNR=$(EQ_PNR) NETLIST= STAGES= SYNTH= || failed="$$failed $$unit"; \
	done; \
	test -z "$$failed" || { echo "eq-all: not proved:$$failed"; exit 1; }
	@echo "eq-all: every routed netlist proved equal to its RTL"

# one unit at the slow corner with its stages, for a check before the layout flow has run
EQ_SYN_OUT = $(BUILD)/eqsyn/$(UNIT)$(if $(PARAMS),_$(subst =,,$(subst $(comma),_,$(PARAMS))))
comma := ,

# a unit of PNR_PARTS_UNITS is synthesized by parts as for layout, into synth.v and one stages folder a module
eq-syn:
	@test -n "$(UNIT)" || { echo "eq-syn: UNIT is not set"; exit 1; }
	@mkdir -p $(EQ_SYN_OUT)
ifneq ($(filter $(UNIT),$(PNR_PARTS_UNITS)),)
	@test -z "$(PARAMS)" || { echo "eq-syn: $(UNIT) is synthesized by parts at its default parameters only"; exit 1; }
	@$(call pnr_synthesize,$(EQ_SYN_OUT)) > $(EQ_SYN_OUT)/synth.log 2>&1 || { tail -40 $(EQ_SYN_OUT)/synth.log; exit 1; }
	@cat $(EQ_SYN_OUT)/synth.log
else
	@PDK_ROOT=$(PDK_ROOT) $(SYN_TOOL) tools/eqsyn.tcl $(EQ_MODULE) rtl/$(EQ_MODULE).v $(EQ_SYN_OUT) $(SYN_SDC) \
	    $(EQ_SYN_OUT)/stages $(or $(EQ_PARAMS),-) $(SYN_SLOW_LIB) $(SYN_SRAM_SLOW_LIBS) > $(EQ_SYN_OUT)/synth.log 2>&1 \
	    || { tail -40 $(EQ_SYN_OUT)/synth.log; exit 1; }
	@$(call syn_sdc_check,$(EQ_SYN_OUT)/synth.log,eq-syn)
	@grep -E '^(cells|registers|area) ' $(EQ_SYN_OUT)/synth.log
	@echo "eq-syn: $(EQ_SYN_OUT)/$(EQ_MODULE).v and $(EQ_SYN_OUT)/stages"
endif
