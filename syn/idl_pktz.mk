# OpenROAD flow configuration of idl_pktz (make synth-unit).
# The flat-port top syn/idl_pktz_flat.sv carries the unit's interfaces to ports.
# UNIT_PARAMS (from the shipped configuration) gives W.
include $(dir $(DESIGN_CONFIG))orfs_asap7.mk

export DESIGN_NAME       = idl_pktz_flat
export DESIGN_NICKNAME   = idl_pktz
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS)
export SDC_FILE          = $(SYN_DIR)idl_dts.sdc
# The tightest clock of the unit, for ABC (the flow cannot read it from the SDC).
export ABC_CLOCK_PERIOD_IN_PS = 2220
export VERILOG_FILES     = $(syn_common_files) $(call syn_unit_files,common) \
                           $(call syn_unit_files,pktz) $(SYN_DIR)idl_pktz_flat.sv
