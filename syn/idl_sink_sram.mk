# OpenROAD flow configuration of the on-chip sink idl_sink_sram (make synth-unit).
# The flat-port top syn/idl_sink_sram_flat.sv carries the unit's interfaces to ports.
# UNIT_PARAMS (from the shipped configuration) gives W and SINK_BYTES. The SRAM is built
# from ASAP7 fakeram macros by syn/idl_sram_sp.sv, read in place of the behavioural body in
# rtl/common (no macro holds the whole array); the macros' LEF and Liberty are listed here.
include $(dir $(DESIGN_CONFIG))orfs_asap7.mk

export DESIGN_NAME       = idl_sink_sram_flat
export DESIGN_NICKNAME   = idl_sink_sram
export VERILOG_FILES     = $(syn_common_files) \
                           $(filter-out %/idl_sram_sp.sv,$(call syn_unit_files,common)) \
                           $(SYN_DIR)idl_sram_sp.sv \
                           $(call syn_unit_files,sink) $(SYN_DIR)idl_sink_sram_flat.sv
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS)
export SDC_FILE          = $(SYN_DIR)idl_dts.sdc
# The tightest clock of the unit, for ABC (the flow cannot read it from the SDC).
export ABC_CLOCK_PERIOD_IN_PS = 2500
sink_macro = $(if $(filter 64,$(word 2,$(UNIT_PARAMS))),fakeram_256x64,fakeram7_256x32)
export ADDITIONAL_LEFS   = $(PLATFORM_DIR)/lef/$(sink_macro).lef
export ADDITIONAL_LIBS   = $(PLATFORM_DIR)/lib/NLDM/$(sink_macro).lib
