// Unit testbench of the instruction trace encoder.
rtl/pkg/idl_pkg.sv
-f rtl/common/common.f
rtl/if/idl_retire_if.sv
rtl/if/idl_msg_if.sv
rtl/if/idl_flush_if.sv
rtl/if/idl_reg_if.sv
-f rtl/ite/ite.f
-f dv/model/model.f
+incdir+dv/ite
dv/ite/ite_tb_pkg.sv
dv/ite/tb_ite.sv
