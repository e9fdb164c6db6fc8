rtl/pkg/idl_pkg.sv
rtl/if/idl_axi_evt_if.sv
rtl/if/idl_reg_if.sv
-f rtl/pmu/pmu.f
dv/assert/idl_pmu_chk.sv
dv/assert/bind_pmu.sv
dv/tap_smoke/tb_pmu_smoke.sv
