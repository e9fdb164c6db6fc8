# OpenROAD flow configuration of the whole subsystem idl_dts (make synth). idl_dts has flat
# ports, so it is its own top. UNIT_PARAMS (from the shipped configuration) gives its
# parameters. Every file of rtl/idl_dts.f is read, with the synthesis bodies of the
# technology wrappers: the single-port SRAM from ASAP7 fakeram macros (syn/idl_sram_sp.sv)
# and the clock gate as the library's integrated clock-gate cell (syn/idl_clk_gate.sv).
include $(dir $(DESIGN_CONFIG))orfs_asap7.mk

export DESIGN_NAME       = idl_dts
export DESIGN_NICKNAME   = idl_dts
export VERILOG_FILES     = $(syn_dts_files)
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS)
export SDC_FILE          = $(SYN_DIR)idl_dts.sdc
# The flow reads ABC's period from the SDC by a text pattern, which finds only the Tcl
# variable name in idl_dts.sdc: give it the tightest clock, the core clock.
export ABC_CLOCK_PERIOD_IN_PS = 2220
export ADDITIONAL_LEFS   = $(syn_sink_lef)
export ADDITIONAL_LIBS   = $(syn_sink_lib)
