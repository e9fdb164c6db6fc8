// Self-test of the instruction-path reference model (no RTL).
rtl/pkg/idl_pkg.sv
-f dv/model/model.f
+incdir+dv/ite
dv/ite/ite_tb_pkg.sv
dv/model/tb_model_selftest.sv
