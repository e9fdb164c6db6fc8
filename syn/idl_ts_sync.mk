# OpenROAD flow configuration of the timestamp receiver idl_ts_sync (make synth-unit), timed
# at the core clock: the 48-bit Gray-to-binary conversion in two register stages. Flat ports:
# the module is its own top.
include $(dir $(DESIGN_CONFIG))orfs_asap7.mk

export DESIGN_NAME       = idl_ts_sync
export DESIGN_NICKNAME   = idl_ts_sync
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS)
export SDC_FILE          = $(SYN_DIR)idl_dts.sdc
# The tightest clock of the unit, for ABC (the flow cannot read it from the SDC).
export ABC_CLOCK_PERIOD_IN_PS = 2220
export VERILOG_FILES     = $(syn_common_files) $(call syn_unit_files,common) \
                           $(SYN_SRC)/ts/idl_ts_link_pkg.sv $(SYN_SRC)/ts/idl_ts_sync.sv
