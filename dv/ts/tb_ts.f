// tb_ts: timestamp generator and receivers with their checkers
rtl/pkg/idl_pkg.sv
-f rtl/common/common.f
rtl/if/idl_reg_if.sv
-f rtl/ts/ts.f
-f dv/common/common_chk.f
dv/assert/idl_ts_gen_chk.sv
dv/assert/idl_ts_link_chk.sv
dv/assert/idl_pktz_chk.sv
dv/assert/idl_funnel_arb_chk.sv
dv/assert/idl_funnel_fmt_chk.sv
dv/assert/idl_funnel_flush_chk.sv
dv/assert/idl_funnel_pwr_chk.sv
dv/assert/bind_trace.sv
+incdir+dv/ts
dv/ts/tb_ts.sv
