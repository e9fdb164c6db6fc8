# OpenROAD flow configuration of the bus performance monitor idl_pmu (make synth-unit
# UNIT=pmu). The flat-port top syn/idl_pmu_flat.sv carries the events and the register port
# to ports. UNIT_PARAMS (from the shipped configuration) gives HIST_BINS.
include $(dir $(DESIGN_CONFIG))orfs_asap7.mk

export DESIGN_NAME       = idl_pmu_flat
export DESIGN_NICKNAME   = idl_pmu
export VERILOG_FILES     = $(syn_common_files) $(call syn_unit_files,pmu) \
                           $(SYN_DIR)idl_pmu_flat.sv
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS)
export SDC_FILE          = $(SYN_DIR)idl_dts.sdc
# The tightest clock of the unit, for ABC (the flow cannot read it from the SDC).
export ABC_CLOCK_PERIOD_IN_PS = 2500
