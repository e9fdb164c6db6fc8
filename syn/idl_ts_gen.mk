# OpenROAD flow configuration of the timestamp generator with the cross-die link idl_ts_gen
# (make synth-unit UNIT=ts_gen), timed at the trace clock. The flat-port top
# syn/idl_ts_gen_flat.sv carries the register port to ports; UNIT_PARAMS sets TS_LINK = 1.
include $(dir $(DESIGN_CONFIG))orfs_asap7.mk

export DESIGN_NAME       = idl_ts_gen_flat
export DESIGN_NICKNAME   = idl_ts_gen
export VERILOG_FILES     = $(syn_common_files) $(call syn_unit_files,common) \
                           $(call syn_list_files,ts) $(SYN_DIR)idl_ts_gen_flat.sv
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS)
export SDC_FILE          = $(SYN_DIR)idl_ts_gen.sdc
