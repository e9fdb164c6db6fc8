rtl/pkg/idl_pkg.sv
rtl/if/idl_axi_if.sv
rtl/if/idl_axi_evt_if.sv
rtl/common/idl_rf_1r1w.sv
-f rtl/tap/tap.f
dv/assert/idl_axi_tracker_chk.sv
dv/assert/bind_tap.sv
dv/tap_smoke/tb_tap_smoke.sv
