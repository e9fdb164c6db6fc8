# OpenROAD flow configuration of the debug authentication unit idl_auth (make synth-unit
# UNIT=auth): the lock machine, idl_siphash and frame 11 under the flat-port top
# syn/idl_auth_flat.sv. The unit has no configuration parameter; one clock, the system clock.
include $(dir $(DESIGN_CONFIG))orfs_asap7.mk

export DESIGN_NAME       = idl_auth_flat
export DESIGN_NICKNAME   = idl_auth
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS)
export SDC_FILE          = $(SYN_DIR)idl_dts.sdc
export VERILOG_FILES     = $(syn_common_files) $(call syn_unit_files,common) \
                           $(call syn_list_files,auth) $(SYN_DIR)idl_auth_flat.sv
