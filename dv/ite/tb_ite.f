// Unit testbench of the instruction trace encoder, with the checkers bound to the encoder
// and to the common cells it uses.
rtl/pkg/idl_pkg.sv
-f rtl/common/common.f
rtl/if/idl_retire_if.sv
rtl/if/idl_msg_if.sv
rtl/if/idl_flush_if.sv
rtl/if/idl_reg_if.sv
-f rtl/ite/ite.f
dv/assert/idl_ite_chk.sv
dv/assert/idl_ite_filter_chk.sv
dv/assert/idl_ite_recbuf_chk.sv
dv/assert/idl_addr_comp_chk.sv
dv/assert/idl_ite_enc_chk.sv
dv/assert/bind_ite.sv
dv/assert/idl_ite_trace_filter_chk.sv
dv/assert/bind_ite_trace_filter.sv
-f dv/common/common_chk.f
-f dv/model/model.f
+incdir+dv/ite
dv/ite/ite_tb_pkg.sv
dv/ite/tb_ite.sv
