# OpenROAD flow configuration of the per-core run control idl_runctl (make synth-unit
# UNIT=runctl). idl_runctl has flat ports, so it is its own top. UNIT_PARAMS (from the
# shipped configuration) gives RETIRE_WIDTH.
include $(dir $(DESIGN_CONFIG))orfs_asap7.mk

export DESIGN_NAME       = idl_runctl
export DESIGN_NICKNAME   = idl_runctl
export VERILOG_FILES     = $(syn_common_files) $(call syn_unit_files,common) \
                           $(call syn_list_files,ctm)
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS)
export SDC_FILE          = $(SYN_DIR)idl_dts.sdc
# The tightest clock of the unit, for ABC (the flow cannot read it from the SDC).
export ABC_CLOCK_PERIOD_IN_PS = 2220
