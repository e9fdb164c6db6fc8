rtl/pkg/idl_pkg.sv
rtl/if/idl_reg_if.sv
rtl/if/idl_word_if.sv
rtl/if/idl_msg_if.sv
rtl/if/idl_flush_if.sv
rtl/if/idl_retire_if.sv
rtl/if/idl_axi_if.sv
rtl/if/idl_axi_evt_if.sv
-f rtl/common/common.f
-f rtl/reg/reg.f
-f rtl/ite/ite.f
-f rtl/tap/tap.f
-f rtl/bte/bte.f
-f rtl/pmu/pmu.f
-f rtl/pktz/pktz.f
-f rtl/ts/ts.f
-f rtl/funnel/funnel.f
-f rtl/sink/sink.f
-f rtl/tport/tport.f
-f rtl/msink/msink.f
-f rtl/trig/trig.f
-f rtl/ctm/ctm.f
-f rtl/pwr/pwr.f
-f rtl/syssrc/syssrc.f
-f rtl/auth/auth.f
-f rtl/jtag/jtag.f
rtl/top/idl_src_link.sv
rtl/top/idl_core_trace.sv
rtl/top/idl_sys_trace.sv
rtl/top/idl_tap_trace.sv
rtl/top/idl_reg_top.sv
rtl/top/idl_core_dom.sv
rtl/top/idl_tap_dom.sv
rtl/top/idl_trace_dom.sv
rtl/top/idl_ctrl_dom.sv
rtl/top/idl_msink_dom.sv
rtl/top/idl_dbg_dom.sv
rtl/top/idl_sys_dom.sv
rtl/top/idl_dts.sv
