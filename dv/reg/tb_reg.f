rtl/pkg/idl_pkg.sv
rtl/if/idl_reg_if.sv
-f rtl/common/common.f
-f rtl/reg/reg.f
-f dv/common/common_chk.f
dv/assert/idl_apb_slave_chk.sv
dv/assert/idl_reg_arb_chk.sv
dv/assert/idl_reg_fabric_chk.sv
dv/assert/idl_reg_bridge_chk.sv
dv/assert/idl_id_regs_chk.sv
dv/assert/bind_reg.sv
dv/reg/tb_apb_if.sv
dv/reg/tb_apb_pkg.sv
dv/reg/tb_reg_frame_dev.sv
dv/reg/tb_reg_dap_host.sv
dv/reg/tb_reg.sv
