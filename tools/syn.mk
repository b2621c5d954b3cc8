# synthesis and elaboration commands
PDK_ROOT ?= /opt/pdk
SYN_KIT := $(PDK_ROOT)/ihp-sg13g2/libs.ref
SYN_SLOW_LIB := $(SYN_KIT)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
SYN_SRAM_SLOW_LIBS = $(wildcard $(SYN_KIT)/sg13g2_sram/lib/*_slow_1p08V_125C.lib)
SYN_TOOL := gatesyn

# one unit alone at the slow corner, top file found in rtl/
syn-unit:
	@test -n "$(UNIT)" || { echo "syn-unit: UNIT is not set"; exit 1; }
	@mkdir -p build/syn/$(UNIT)
	@PDK_ROOT=$(PDK_ROOT) $(SYN_TOOL) tools/synth.tcl $(UNIT) rtl/$(UNIT).v build/syn/$(UNIT) syn/fb.sdc \
	    $(SYN_SLOW_LIB) $(SYN_SRAM_SLOW_LIBS) > build/syn/$(UNIT)/synth.log 2>&1 \
	    || { tail -40 build/syn/$(UNIT)/synth.log; exit 1; }
	@grep -E 'FLOW-040|FLOW-042' build/syn/$(UNIT)/synth.log || { echo "syn-unit: no timing summary in the log"; exit 1; }
