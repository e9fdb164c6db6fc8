// tb_pktz: packetizer with its checker and the shared packetizer reference model
rtl/pkg/idl_pkg.sv
rtl/ts/idl_ts_link_pkg.sv
-f rtl/common/common.f
rtl/if/idl_msg_if.sv
rtl/if/idl_word_if.sv
-f rtl/pktz/pktz.f
-f dv/model/model.f
-f dv/common/common_chk.f
dv/assert/idl_ts_gen_chk.sv
dv/assert/idl_ts_link_chk.sv
dv/assert/idl_pktz_chk.sv
dv/assert/idl_funnel_arb_chk.sv
dv/assert/idl_funnel_fmt_chk.sv
dv/assert/idl_funnel_flush_chk.sv
dv/assert/idl_funnel_pwr_chk.sv
dv/assert/bind_trace.sv
+incdir+dv/pktz
dv/pktz/tb_pktz.sv
