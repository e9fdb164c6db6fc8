# OpenROAD flow configuration of the trigger unit idl_trig (make synth-unit UNIT=trig).
# The flat-port top syn/idl_trig_flat.sv carries the register interface to ports.
# UNIT_PARAMS (from the shipped configuration) gives NUM_CORES, RETIRE_WIDTH and NUM_TAPS.
include $(dir $(DESIGN_CONFIG))orfs_asap7.mk

export DESIGN_NAME       = idl_trig_flat
export DESIGN_NICKNAME   = idl_trig
export VERILOG_FILES     = $(syn_common_files) $(call syn_unit_files,common) \
                           $(call syn_unit_files,trig) $(SYN_DIR)idl_trig_flat.sv
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS)
export SDC_FILE          = $(SYN_DIR)idl_dts.sdc
# The tightest clock of the unit, for ABC (the flow cannot read it from the SDC).
export ABC_CLOCK_PERIOD_IN_PS = 2220
