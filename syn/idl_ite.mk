# OpenROAD flow configuration of the instruction trace encoder idl_ite (make synth-unit).
# The flat-port top syn/idl_ite_flat.sv carries the unit's interfaces to ports.
# UNIT_PARAMS (from the shipped configuration) gives RETIRE_WIDTH and DICT_ENTRIES.
include $(dir $(DESIGN_CONFIG))orfs_asap7.mk

export DESIGN_NAME       = idl_ite_flat
export DESIGN_NICKNAME   = idl_ite
export VERILOG_FILES     = $(syn_common_files) $(call syn_unit_files,common) \
                           $(call syn_unit_files,ite) $(SYN_DIR)idl_ite_flat.sv
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS)
export SDC_FILE          = $(SYN_DIR)idl_dts.sdc
# The tightest clock of the unit, for ABC (the flow cannot read it from the SDC).
export ABC_CLOCK_PERIOD_IN_PS = 2220
