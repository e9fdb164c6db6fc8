# OpenROAD flow configuration of the trace-domain input (make synth-unit): one idl_fifo_async
# per funnel input with its read side on idl_funnel (syn/idl_fifo_funnel_flat.sv).
# UNIT_PARAMS (from the shipped configuration) gives NUM_CORES, NUM_TAPS and W.
include $(dir $(DESIGN_CONFIG))orfs_asap7.mk

export DESIGN_NAME       = idl_fifo_funnel_flat
export DESIGN_NICKNAME   = idl_fifo_funnel
export VERILOG_FILES     = $(syn_common_files) $(call syn_unit_files,common) \
                           $(call syn_unit_files,funnel) $(SYN_DIR)idl_fifo_funnel_flat.sv
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS)
export SDC_FILE          = $(SYN_DIR)idl_dts.sdc
# The tightest clock of the unit, for ABC (the flow cannot read it from the SDC).
export ABC_CLOCK_PERIOD_IN_PS = 2220
