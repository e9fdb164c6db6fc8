rtl/pkg/idl_pkg.sv
-f rtl/common/common.f
-f dv/common/common_chk.f
dv/common/tb_common_smoke.sv
