# OpenROAD flow configuration of the trace port with the replicator (make synth-unit
# UNIT=tport). The flat-port top syn/idl_tport_flat.sv wires idl_repl into idl_tport.
# UNIT_PARAMS (from the shipped configuration) gives W and TP_MAX_W.
include $(dir $(DESIGN_CONFIG))orfs_asap7.mk

export DESIGN_NAME       = idl_tport_flat
export DESIGN_NICKNAME   = idl_tport
export VERILOG_FILES     = $(syn_common_files) $(call syn_unit_files,common) \
                           $(call syn_unit_files,tport) $(SYN_SRC)/msink/idl_repl_parse.sv \
                           $(SYN_SRC)/msink/idl_repl.sv $(SYN_DIR)idl_tport_flat.sv
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS)
export SDC_FILE          = $(SYN_DIR)idl_tport.sdc
