# synthesis and elaboration commands
PDK_ROOT ?= /opt/pdk
SYN_KIT := $(PDK_ROOT)/ihp-sg13g2/libs.ref
SYN_SLOW_LIB := $(SYN_KIT)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
SYN_SRAM_SLOW_LIBS = $(wildcard $(SYN_KIT)/sg13g2_sram/lib/*_slow_1p08V_125C.lib)
SYN_TOOL := gatesyn
SYN_SDC ?= syn/fb.sdc

# gatesyn only warns (SDC-002) on a constraint that it cannot apply, so every log that read the constraints is
# searched for it, and such a line fails the target: $(1) the logs, $(2) the target
syn_sdc_check = for log in $(1); do test -s $$log || { echo "$(2): no log $$log"; exit 1; }; done; \
    ! grep -H 'SDC-002' $(1) || { echo "$(2): a line of the constraints was not applied"; exit 1; }

# one unit alone at the slow corner, top file found in rtl/, at the parameters that the layout builds it with;
# SYN_SDC and SYN_UNIT_OUT select a probe's constraints and folder
SYN_UNIT_OUT ?= build/syn/$(UNIT)

syn-unit:
	@test -n "$(UNIT)" || { echo "syn-unit: UNIT is not set"; exit 1; }
	@mkdir -p $(SYN_UNIT_OUT)
	@PDK_ROOT=$(PDK_ROOT) SYNTH_KEEP= SYNTH_PARAMS=$(call pnr_params,$(UNIT)) $(SYN_TOOL) tools/synth.tcl \
	    $(call pnr_module,$(UNIT)) rtl/$(call pnr_module,$(UNIT)).v $(SYN_UNIT_OUT) $(SYN_SDC) \
	    $(SYN_SLOW_LIB) $(SYN_SRAM_SLOW_LIBS) > $(SYN_UNIT_OUT)/synth.log 2>&1 \
	    || { tail -40 $(SYN_UNIT_OUT)/synth.log; exit 1; }
	@$(call syn_sdc_check,$(SYN_UNIT_OUT)/synth.log,syn-unit)
	@grep -E 'FLOW-040|FLOW-042' $(SYN_UNIT_OUT)/synth.log || { echo "syn-unit: no timing summary in the log"; exit 1; }
	@python3 tools/synth_summary.py --recovery-only $(SYN_UNIT_OUT)/synth.log \
	    || { echo "syn-unit: no recovery slack in the log"; exit 1; }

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
	    $(call syn_elab_sdc,fb_top,$(RTL_F),LANES=$$lanes$(syn_comma)MAX_BITS=$$bits,top_$${lanes}_$${bits}); \
	done
	@set -e; $(foreach unit,$(PNR_UNITS) $(foreach lane,$(PNR_PARTS_UNITS),$(call pnr_parts,$(lane))), \
	    $(call syn_unit_sdc,$(unit));)

syn_comma := ,

# the constraints read against a design and every line applied: $(1) top, $(2) files, $(3) parameters, $(4) log
syn_elab_sdc = $(SYN_TOOL) tools/sdc_check.tcl $(1) $(2) $(SYN_SDC) $(3) $(SYN_SLOW_LIB) $(SYN_SRAM_SLOW_LIBS) \
	    > $(BUILD)/elab_sdc_$(4).log 2>&1 || { cat $(BUILD)/elab_sdc_$(4).log; exit 1; }; \
	grep '^sdc_check ' $(BUILD)/elab_sdc_$(4).log || { cat $(BUILD)/elab_sdc_$(4).log; exit 1; }; \
	$(call syn_sdc_check,$(BUILD)/elab_sdc_$(4).log,elab)

# the same against one unit of the layout, at the parameters that it is built with
syn_unit_sdc = $(call syn_elab_sdc,$(call pnr_module,$(1)),rtl/$(call pnr_module,$(1)).v, \
    $(or $(call pnr_params,$(1)),-),$(1))

# the whole block at its default parameters (LANES 8, MAX_BITS 16), slow corner. SYNTH_MODE=kept builds each
# unit of the layout once, as a module of its own, and times the whole across them; SYNTH_MODE=flat builds
# the whole as one module
SYNTH_MODE ?= flat
# the search of the whole-block run: effort 0 to 4 and a seed (0 the default draw); effort 3 also builds at
# effort 2 and keeps the better, in about three times the processor time and 18 GB at the peak
SYNTH_EFFORT ?= 3
SYNTH_SEED ?= 0
SYNTH_UNITS := fb_csr fb_rdma fb_rate fb_txmux fb_rxparse fb_wdma fb_linebuf fb_genc fb_pack fb_ctx fb_dlane
SYNTH_KEEP_kept := $(SYNTH_UNITS)
SYNTH_KEEP_flat :=
SYNTH_OUT_flat := build/synth
SYNTH_OUT_kept := build/synth_kept
SYNTH_OUT = $(SYNTH_OUT_$(SYNTH_MODE))

synth:
	@test -n "$(SYNTH_OUT)" || { echo "synth: SYNTH_MODE is kept or flat, not $(SYNTH_MODE)"; exit 1; }
	@mkdir -p $(SYNTH_OUT)
	@start=$$(date +%s); \
	PDK_ROOT=$(PDK_ROOT) SYNTH_KEEP="$(SYNTH_KEEP_$(SYNTH_MODE))" SYNTH_EFFORT=$(SYNTH_EFFORT) SYNTH_SEED=$(SYNTH_SEED) \
	    $(SYN_TOOL) tools/synth.tcl fb_top $(RTL_F) \
	    $(SYNTH_OUT) $(SYN_SDC) $(SYN_SLOW_LIB) $(SYN_SRAM_SLOW_LIBS) > $(SYNTH_OUT)/synth.log 2>&1 \
	    || { tail -40 $(SYNTH_OUT)/synth.log; exit 1; }; \
	echo "wall $$(( $$(date +%s) - start )) s" > $(SYNTH_OUT)/wall.txt
	@$(call syn_sdc_check,$(SYNTH_OUT)/synth.log,synth)
	@python3 tools/synth_summary.py --mode $(SYNTH_MODE) --units "$(SYNTH_KEEP_$(SYNTH_MODE))" \
	    --wall $(SYNTH_OUT)/wall.txt --paths $(SYNTH_OUT)/paths.txt $(SYNTH_OUT)/synth.log > $(SYNTH_OUT)/summary.txt \
	    || { cat $(SYNTH_OUT)/summary.txt; echo "synth: the log could not be read in full"; exit 1; }
	@cat $(SYNTH_OUT)/summary.txt
	@grep -q 'FLOW-040' $(SYNTH_OUT)/summary.txt || { echo "synth: no timing summary in the log"; exit 1; }
	@! grep -q 'FLOW-040.* is missed by' $(SYNTH_OUT)/summary.txt || { echo "synth: the clock is missed"; exit 1; }
