# OpenROAD flow configuration of the debug-access unit (make synth-unit UNIT=jtag): idl_dap
# with its TAP and frame idl_dap_regs under the flat-port top syn/idl_jtag_flat.sv. The unit
# has no configuration parameter. Two clocks: TCK at 50 MHz, the system clock at 400 MHz.
include $(dir $(DESIGN_CONFIG))orfs_asap7.mk

export DESIGN_NAME       = idl_jtag_flat
export DESIGN_NICKNAME   = idl_jtag
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS)
export SDC_FILE          = $(SYN_DIR)idl_dts.sdc
# The tightest clock of the unit, for ABC (the flow cannot read it from the SDC).
export ABC_CLOCK_PERIOD_IN_PS = 2500
export VERILOG_FILES     = $(syn_common_files) $(call syn_unit_files,common) \
                           $(call syn_list_files,auth) $(call syn_unit_files,jtag) \
                           $(SYN_DIR)idl_jtag_flat.sv
