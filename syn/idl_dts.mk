# OpenROAD flow configuration of the whole subsystem idl_dts (make synth). idl_dts has flat
# ports, so it is its own top. UNIT_PARAMS (from the shipped configuration) gives its
# parameters. Every file of rtl/idl_dts.f is read, with the synthesis bodies of the
# technology wrappers: the single-port SRAM from ASAP7 fakeram macros (syn/idl_sram_sp.sv)
# and the clock gate as the library's integrated clock-gate cell (syn/idl_clk_gate.sv).
include $(dir $(DESIGN_CONFIG))orfs_asap7.mk

# rtl/idl_dts.f with its -f lists expanded, in order.
syn_dts_list = $(shell awk -v src=$(SYN_SRC) \
  '/^-f /{f = src "/" substr($$2, 5); while ((getline l < f) > 0) print l; next} {print}' \
  $(SYN_SRC)/idl_dts.f | sed -n 's|^rtl/||p')
export DESIGN_NAME       = idl_dts
export DESIGN_NICKNAME   = idl_dts
export VERILOG_FILES     = $(addprefix $(SYN_SRC)/,$(filter-out common/idl_sram_sp.sv \
                             common/idl_clk_gate.sv,$(syn_dts_list))) \
                           $(SYN_DIR)idl_sram_sp.sv $(SYN_DIR)idl_clk_gate.sv
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS)
export SDC_FILE          = $(SYN_DIR)idl_dts.sdc
# The flow reads ABC's period from the SDC by a text pattern, which finds only the Tcl
# variable name in idl_dts.sdc: give it the tightest clock, the core clock.
export ABC_CLOCK_PERIOD_IN_PS = 2220
sink_macro = $(if $(findstring FUNNEL_W 64,$(UNIT_PARAMS)),fakeram_256x64,fakeram7_256x32)
export ADDITIONAL_LEFS   = $(PLATFORM_DIR)/lef/$(sink_macro).lef
export ADDITIONAL_LIBS   = $(PLATFORM_DIR)/lib/NLDM/$(sink_macro).lib
