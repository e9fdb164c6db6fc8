# OpenROAD flow configuration of one core-domain comparator slice idl_trig_cmp
# (make synth-unit UNIT=trig_cmp), at the core clock. The slice has only flat ports.
# UNIT_PARAMS (from the shipped configuration) gives LANES = RETIRE_WIDTH.
include $(dir $(DESIGN_CONFIG))orfs_asap7.mk

export DESIGN_NAME       = idl_trig_cmp
export DESIGN_NICKNAME   = idl_trig_cmp
export VERILOG_FILES     = $(syn_common_files) $(call syn_unit_files,common) \
                           $(call syn_unit_files,trig)
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS)
export SDC_FILE          = $(SYN_DIR)idl_dts.sdc
# The tightest clock of the unit, for ABC (the flow cannot read it from the SDC).
export ABC_CLOCK_PERIOD_IN_PS = 2220
