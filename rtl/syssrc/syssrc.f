rtl/syssrc/idl_sys_src_pkg.sv
rtl/syssrc/idl_sys_src_regs.sv
rtl/syssrc/idl_sys_src.sv
