rtl/ite/idl_ite_pkg.sv
rtl/ite/idl_ite_regs.sv
rtl/ite/idl_ite_fcmp.sv
rtl/ite/idl_ite_filter.sv
rtl/ite/idl_ite_recbuf.sv
rtl/ite/idl_addr_comp.sv
rtl/ite/idl_ite_enc.sv
rtl/ite/idl_ite.sv
rtl/ite/idl_ite_seqx.sv
