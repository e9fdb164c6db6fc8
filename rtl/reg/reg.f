rtl/reg/idl_apb_slave.sv
rtl/reg/idl_reg_arb.sv
rtl/reg/idl_reg_fabric.sv
rtl/reg/idl_reg_bridge.sv
rtl/reg/idl_id_regs.sv
