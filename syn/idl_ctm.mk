# OpenROAD flow configuration of the cross-trigger hub idl_ctm (make synth-unit UNIT=ctm).
# The flat-port top syn/idl_ctm_flat.sv carries the register interface to ports.
# UNIT_PARAMS (from the shipped configuration) gives NUM_CORES and NUM_TAPS.
include $(dir $(DESIGN_CONFIG))orfs_asap7.mk

export DESIGN_NAME       = idl_ctm_flat
export DESIGN_NICKNAME   = idl_ctm
export VERILOG_FILES     = $(syn_common_files) $(call syn_unit_files,common) \
                           $(call syn_list_files,ctm) $(SYN_DIR)idl_ctm_flat.sv
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS)
export SDC_FILE          = $(SYN_DIR)idl_dts.sdc
# The tightest clock of the unit, for ABC (the flow cannot read it from the SDC).
export ABC_CLOCK_PERIOD_IN_PS = 2500
