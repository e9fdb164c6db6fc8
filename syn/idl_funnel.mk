# OpenROAD flow configuration of the funnel idl_funnel (make synth-unit).
# The flat-port top syn/idl_funnel_flat.sv carries the unit's interfaces to ports.
# UNIT_PARAMS (from the shipped configuration) gives NUM_CORES, NUM_TAPS and W.
include $(dir $(DESIGN_CONFIG))orfs_asap7.mk

export DESIGN_NAME       = idl_funnel_flat
export DESIGN_NICKNAME   = idl_funnel
export VERILOG_FILES     = $(syn_common_files) $(call syn_unit_files,common) \
                           $(call syn_unit_files,funnel) $(SYN_DIR)idl_funnel_flat.sv
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS)
export SDC_FILE          = $(SYN_DIR)idl_dts.sdc
# The tightest clock of the unit, for ABC (the flow cannot read it from the SDC).
export ABC_CLOCK_PERIOD_IN_PS = 2500
