# OpenROAD flow configuration of the Gray-code counter synchronizer idl_sync_gray (make
# synth-unit), at the 48-bit width of a timestamp, source on the trace clock and destination on
# the core clock. Flat ports: the module is its own top. UNIT_PARAMS gives W and SPLIT_W.
include $(dir $(DESIGN_CONFIG))orfs_asap7.mk

export DESIGN_NAME       = idl_sync_gray
export DESIGN_NICKNAME   = idl_sync_gray
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS)
export SDC_FILE          = $(SYN_DIR)idl_dts.sdc
# The tightest clock of the unit, for ABC (the flow cannot read it from the SDC).
export ABC_CLOCK_PERIOD_IN_PS = 2220
export VERILOG_FILES     = $(syn_common_files) $(call syn_unit_files,common)
