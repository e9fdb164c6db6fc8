# OpenROAD flow configuration of the memory sink idl_sink_mem (make synth-unit UNIT=sink_mem).
# The flat-port top syn/idl_sink_mem_flat.sv carries the unit's interfaces to ports.
# UNIT_PARAMS (from the shipped configuration) gives W. The burst buffer (idl_rf_1r1w of
# 64 x 64 bits, 4,096 bits) is within the flow's array limit and maps to flops.
include $(dir $(DESIGN_CONFIG))orfs_asap7.mk

export DESIGN_NAME        = idl_sink_mem_flat
export DESIGN_NICKNAME    = idl_sink_mem
export VERILOG_FILES      = $(syn_common_files) $(call syn_unit_files,common) \
                            $(call syn_unit_files,msink) $(SYN_DIR)idl_sink_mem_flat.sv
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS)
export SDC_FILE           = $(SYN_DIR)idl_dts.sdc
# The tightest clock of the unit, for ABC (the flow cannot read it from the SDC).
export ABC_CLOCK_PERIOD_IN_PS = 2500
