# equivalence of a unit's netlist with its RTL, and synthesis of a unit with its stages kept for it
EQ_LIB := $(SYN_SLOW_LIB)
EQ_MACRO_LIBS = $(SYN_SRAM_SLOW_LIBS)
EQ_CLOCKS ?= clk_i
EQ_BUDGET_S ?= 3600
PARAMS ?=

# the layout flow leaves synth.v, stages and final.v in build/pnr/UNIT
EQ_NETLIST = $(or $(NETLIST),build/pnr/$(UNIT)/final.v)
EQ_STAGES = $(or $(STAGES),build/pnr/$(UNIT)/stages)
EQ_OUT = $(BUILD)/eq/$(UNIT)$(EQ_TAG)
EQ_TAG ?=

.PHONY: eq eq-syn

eq:
	@test -n "$(UNIT)" || { echo "eq: UNIT is not set"; exit 1; }
	@mkdir -p $(dir $(EQ_OUT))
	@EQ_LIBS=$(EQ_LIB) EQ_MACRO_LIBS="$(EQ_MACRO_LIBS)" EQ_CLOCKS="$(EQ_CLOCKS)" EQ_BUDGET_S=$(EQ_BUDGET_S) \
	    tools/eq.sh $(UNIT) $(EQ_NETLIST) $(EQ_STAGES) $(EQ_OUT) $(PARAMS) 2>&1 | tee $(EQ_OUT).log

# one unit at the slow corner with its stages, for a check before the layout flow has run
EQ_SYN_OUT = $(BUILD)/eqsyn/$(UNIT)$(if $(PARAMS),_$(subst =,,$(subst $(comma),_,$(PARAMS))))
comma := ,

eq-syn:
	@test -n "$(UNIT)" || { echo "eq-syn: UNIT is not set"; exit 1; }
	@mkdir -p $(EQ_SYN_OUT)
	@PDK_ROOT=$(PDK_ROOT) $(SYN_TOOL) tools/eqsyn.tcl $(UNIT) rtl/$(UNIT).v $(EQ_SYN_OUT) $(SYN_SDC) \
	    $(EQ_SYN_OUT)/stages $(or $(PARAMS),-) $(SYN_SLOW_LIB) $(SYN_SRAM_SLOW_LIBS) > $(EQ_SYN_OUT)/synth.log 2>&1 \
	    || { tail -40 $(EQ_SYN_OUT)/synth.log; exit 1; }
	@grep -E '^(cells|registers|area) ' $(EQ_SYN_OUT)/synth.log
	@echo "eq-syn: $(EQ_SYN_OUT)/$(UNIT).v and $(EQ_SYN_OUT)/stages"
