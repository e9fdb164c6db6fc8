rtl/pkg/idl_pkg.sv
rtl/ts/idl_ts_link_pkg.sv
-f rtl/common/common.f
rtl/if/idl_word_if.sv
rtl/if/idl_reg_if.sv
-f rtl/funnel/funnel.f
-f dv/common/common_chk.f
dv/assert/idl_pktz_chk.sv
dv/assert/idl_ts_gen_chk.sv
dv/assert/idl_ts_link_chk.sv
dv/assert/idl_funnel_arb_chk.sv
dv/assert/idl_funnel_fmt_chk.sv
dv/assert/idl_funnel_flush_chk.sv
dv/assert/idl_funnel_pwr_chk.sv
dv/assert/bind_trace.sv
dv/funnel/funnel_pkt.sv
dv/funnel/funnel_stream_chk.sv
dv/funnel/funnel_wrr_model.sv
dv/funnel/funnel_arb_model.sv
dv/funnel/funnel_starve_chk.sv
dv/funnel/funnel_cov.sv
dv/funnel/funnel_pwr_model.sv
dv/funnel/tb_funnel.sv
