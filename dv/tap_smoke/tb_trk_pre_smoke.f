rtl/pkg/idl_pkg.sv
-f rtl/common/common.f
rtl/if/idl_axi_if.sv
rtl/if/idl_axi_evt_if.sv
rtl/if/idl_msg_if.sv
rtl/if/idl_flush_if.sv
rtl/if/idl_reg_if.sv
-f rtl/tap/tap.f
-f rtl/bte/bte.f
dv/assert/idl_axi_tracker_chk.sv
dv/assert/bind_tap.sv
dv/tap_smoke/tb_trk_pre_smoke.sv
