# OpenROAD flow configuration of idl_fifo_async (make synth-unit).
# The top syn/idl_fifo_async_flat.sv sets the word width and depth of the FIFO in
# idl_src_link from UNIT_PARAMS (FUNNEL_W of the shipped configuration).
include $(dir $(DESIGN_CONFIG))orfs_asap7.mk

export DESIGN_NAME       = idl_fifo_async_flat
export DESIGN_NICKNAME   = idl_fifo_async
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS)
export SDC_FILE          = $(SYN_DIR)idl_dts.sdc
# The tightest clock of the unit, for ABC (the flow cannot read it from the SDC).
export ABC_CLOCK_PERIOD_IN_PS = 2220
export VERILOG_FILES     = $(syn_common_files) $(call syn_unit_files,common) \
                           $(SYN_DIR)idl_fifo_async_flat.sv
