// Reference models of the instruction trace path (idl_model_pkg) and of the bus trace path
// (idl_bte_model_pkg). Compile rtl/pkg/idl_pkg.sv before this list.
+incdir+dv/model
dv/model/idl_model_pkg.sv
dv/model/idl_bte_model_pkg.sv
