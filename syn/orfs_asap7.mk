# Settings shared by the per-unit OpenROAD flow configurations (syn/idl_*.mk) on ASAP7.
# Included by those files; SYN_SRC (the RTL copy to synthesize) comes from syn/synth_unit.mk.
export PLATFORM           = asap7
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
# Slow corner for mapping and the default reports; both corners are read for timing.
export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO   = 2 2
export ADDER_MAP_FILE     =
# The flow maps no array to a macro: an array over its 4,096-bit limit stops synthesis. The
# one unit with such an array, the on-chip sink, lists its macros itself (idl_sink_sram.mk).
export CORE_UTILIZATION   = 40
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2

SYN_DIR := $(dir $(DESIGN_CONFIG))
ifeq ($(strip $(SYN_SRC)),)
  $(error SYN_SRC is not set: run the flow through make synth-unit)
endif
# Package and interface files from the top-level list, then the named units' lists.
syn_common_files = $(addprefix $(SYN_SRC)/,$(patsubst rtl/%,%,$(shell \
  sed -n -e '/^rtl\/pkg\//p' -e '/^rtl\/if\//p' $(SYN_SRC)/idl_dts.f)))
# The clock-gate wrapper's behavioural body (a latch and an AND gate) is replaced by
# syn/idl_clk_gate.sv, which instantiates the library's integrated clock-gate cell.
syn_list_files = $(if $(1),$(addprefix $(SYN_SRC)/,$(patsubst rtl/%,%,$(shell \
  cat $(SYN_SRC)/$(1)/$(1).f))))
syn_unit_files = $(if $(filter common,$(1)),$(filter-out %/idl_clk_gate.sv,\
  $(call syn_list_files,common)) $(SYN_DIR)idl_clk_gate.sv,$(call syn_list_files,$(1)))

# Every file of rtl/idl_dts.f (its -f lists expanded, in order), with the synthesis bodies of
# the technology wrappers: the single-port SRAM from fakeram macros (syn/idl_sram_sp.sv) and
# the clock gate as the integrated clock-gate cell (syn/idl_clk_gate.sv). Read by the whole
# design (idl_dts.mk) and by its per-domain blocks (idl_dom.mk).
syn_dts_list = $(shell awk -v src=$(SYN_SRC) \
  '/^-f /{f = src "/" substr($$2, 5); while ((getline l < f) > 0) print l; next} {print}' \
  $(SYN_SRC)/idl_dts.f | sed -n 's|^rtl/||p')
syn_dts_files = $(addprefix $(SYN_SRC)/,$(filter-out common/idl_sram_sp.sv \
  common/idl_clk_gate.sv,$(syn_dts_list))) $(SYN_DIR)idl_sram_sp.sv $(SYN_DIR)idl_clk_gate.sv
# The on-chip sink's macro (syn/idl_sram_sp.sv): 64-bit words at a word width (FUNNEL_W of
# idl_dts, W of its blocks) of 64, else 32-bit.
syn_sink_macro = $(if $(findstring W 64 ,$(UNIT_PARAMS) ),fakeram_256x64,fakeram7_256x32)
syn_sink_lef   = $(PLATFORM_DIR)/lef/$(syn_sink_macro).lef
syn_sink_lib   = $(PLATFORM_DIR)/lib/NLDM/$(syn_sink_macro).lib
