// Reference models: the instruction trace path (idl_model_pkg), the trigger unit with the
// system message source (idl_sys_model_pkg) and the bus trace path (idl_bte_model_pkg).
// Compile rtl/pkg/idl_pkg.sv before this list.
+incdir+dv/model
dv/model/idl_model_pkg.sv
dv/model/sys_model.sv
dv/model/idl_bte_model_pkg.sv
