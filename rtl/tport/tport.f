rtl/tport/idl_tport_pkg.sv
rtl/tport/idl_tport_regs.sv
rtl/tport/idl_tport_pat.sv
rtl/tport/idl_tport_tx.sv
rtl/tport/idl_tport.sv
