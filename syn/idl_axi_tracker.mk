# OpenROAD flow configuration of the tap capture register and outstanding tracker
# (make synth-unit UNIT=axi_tracker). The flat-port top syn/idl_axi_tracker_flat.sv carries
# the tap and the events to ports. UNIT_PARAMS (from the shipped configuration) gives
# MAX_OUTSTANDING.
include $(dir $(DESIGN_CONFIG))orfs_asap7.mk

export DESIGN_NAME       = idl_axi_tracker_flat
export DESIGN_NICKNAME   = idl_axi_tracker
export VERILOG_FILES     = $(syn_common_files) $(call syn_unit_files,common) \
                           $(call syn_unit_files,tap) $(SYN_DIR)idl_axi_tracker_flat.sv
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS)
export SDC_FILE          = $(SYN_DIR)idl_dts.sdc
# The tightest clock of the unit, for ABC (the flow cannot read it from the SDC).
export ABC_CLOCK_PERIOD_IN_PS = 2500
