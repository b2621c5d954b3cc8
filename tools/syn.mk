# synthesis and elaboration commands
PDK_ROOT ?= /opt/pdk
SYN_KIT := $(PDK_ROOT)/ihp-sg13g2/libs.ref
SYN_SLOW_LIB := $(SYN_KIT)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
SYN_SRAM_SLOW_LIBS = $(wildcard $(SYN_KIT)/sg13g2_sram/lib/*_slow_1p08V_125C.lib)
SYN_TOOL := gatesyn
SYN_SDC ?= syn/fb.sdc

# one unit alone at the slow corner, top file found in rtl/; SYN_SDC and SYN_UNIT_OUT select a probe's
# constraints and folder
SYN_UNIT_OUT ?= build/syn/$(UNIT)

syn-unit:
	@test -n "$(UNIT)" || { echo "syn-unit: UNIT is not set"; exit 1; }
	@mkdir -p $(SYN_UNIT_OUT)
	@PDK_ROOT=$(PDK_ROOT) $(SYN_TOOL) tools/synth.tcl $(UNIT) rtl/$(UNIT).v $(SYN_UNIT_OUT) $(SYN_SDC) \
	    $(SYN_SLOW_LIB) $(SYN_SRAM_SLOW_LIBS) > $(SYN_UNIT_OUT)/synth.log 2>&1 \
	    || { tail -40 $(SYN_UNIT_OUT)/synth.log; exit 1; }
	@grep -E 'FLOW-040|FLOW-042' $(SYN_UNIT_OUT)/synth.log || { echo "syn-unit: no timing summary in the log"; exit 1; }

# whole design read by synthesis: no latch, loop, undriven or multiply driven net
SYN_MACRO_MODELS := $(shell cat dv/models/sram_models.f 2>/dev/null)
ELAB_BUILDS ?= 8:16 1:8

elab:
	@mkdir -p $(BUILD); set -e; for b in $(ELAB_BUILDS); do \
	    lanes=$${b%%:*}; bits=$${b##*:}; \
	    echo "elab: LANES=$$lanes MAX_BITS=$$bits"; \
	    $(SYN_TOOL) lint --top fb_top --rules chip --no-latches --check-all -I rtl/include \
	        -G LANES=$$lanes -G MAX_BITS=$$bits \
	        $(addprefix --ours ,$(SYN_MACRO_MODELS)) -f $(RTL_F) > $(BUILD)/elab_$${lanes}_$${bits}.log 2>&1 \
	        || { cat $(BUILD)/elab_$${lanes}_$${bits}.log; exit 1; }; \
	    grep -E 'Warning' $(BUILD)/elab_$${lanes}_$${bits}.log || true; \
	done

# the whole block at its default parameters (LANES 8, MAX_BITS 16), slow corner
SYNTH_OUT := build/synth

synth:
	@mkdir -p $(SYNTH_OUT)
	@PDK_ROOT=$(PDK_ROOT) $(SYN_TOOL) tools/synth.tcl fb_top $(RTL_F) $(SYNTH_OUT) $(SYN_SDC) \
	    $(SYN_SLOW_LIB) $(SYN_SRAM_SLOW_LIBS) > $(SYNTH_OUT)/synth.log 2>&1 \
	    || { tail -40 $(SYNTH_OUT)/synth.log; exit 1; }
	@{ grep -E '^(cells|registers|area|worst slack|total negative slack|cpu|peak memory) ' $(SYNTH_OUT)/synth.log; \
	   grep -E '^ +[0-9]+ +[0-9.]+ +RM_IHPSG13_' $(SYNTH_OUT)/synth.log | sed 's/^/macros /'; \
	   grep -E 'FLOW-04[026]' $(SYNTH_OUT)/synth.log; } | tee $(SYNTH_OUT)/summary.txt
	@sed -n '/^Module /,$$p' $(SYNTH_OUT)/synth.log > $(SYNTH_OUT)/paths.txt
	@grep -q 'FLOW-040' $(SYNTH_OUT)/summary.txt || { echo "synth: no timing summary in the log"; exit 1; }
	@! grep -q 'FLOW-040.* is missed by' $(SYNTH_OUT)/summary.txt || { echo "synth: the clock is missed"; exit 1; }
