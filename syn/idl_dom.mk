# OpenROAD flow configuration of a per-domain block of idl_dts (make pnr PNR_UNIT=<x>_dom):
# the blocks with flat ports in rtl/top (idl_core_dom, idl_tap_dom, idl_trace_dom,
# idl_msink_dom, idl_dbg_dom, idl_ctrl_dom) are their own tops. Every file of rtl/idl_dts.f is
# read with the synthesis bodies of the technology wrappers (orfs_asap7.mk); UNIT_PARAMS
# (syn/unit_params.mk) gives the block's parameters from the shipped configuration.
include $(dir $(DESIGN_CONFIG))orfs_asap7.mk

export DESIGN_NAME        = idl_$(PNR_UNIT)
export DESIGN_NICKNAME    = idl_$(PNR_UNIT)
export VERILOG_FILES      = $(syn_dts_files)
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS)
export SDC_FILE           = $(SYN_DIR)idl_dts.sdc
# The tightest clock of the blocks (core), for ABC (the flow cannot read it from the SDC).
export ABC_CLOCK_PERIOD_IN_PS = 2220
# The on-chip sink's macros (in idl_trace_dom; listed for every block, used by that one).
export ADDITIONAL_LEFS    = $(syn_sink_lef)
export ADDITIONAL_LIBS    = $(syn_sink_lib)
