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
