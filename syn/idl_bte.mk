# OpenROAD flow configuration of the bus trace encoder idl_bte (make synth-unit UNIT=bte).
# The flat-port top syn/idl_bte_flat.sv carries the capture copy, the tracker events and the
# unit's other interfaces to ports. UNIT_PARAMS (from the shipped configuration) gives
# MAX_OUTSTANDING and DICT_ENTRIES.
include $(dir $(DESIGN_CONFIG))orfs_asap7.mk

export DESIGN_NAME       = idl_bte_flat
export DESIGN_NICKNAME   = idl_bte
export VERILOG_FILES     = $(syn_common_files) $(call syn_unit_files,common) \
                           $(call syn_unit_files,bte) $(SYN_DIR)idl_bte_flat.sv
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS)
export SDC_FILE          = $(SYN_DIR)idl_dts.sdc
# The tightest clock of the unit, for ABC (the flow cannot read it from the SDC).
export ABC_CLOCK_PERIOD_IN_PS = 2500
