rtl/pwr/idl_pwr_pkg.sv
rtl/pwr/idl_pwr_qch.sv
rtl/pwr/idl_pwr_cg.sv
rtl/pwr/idl_pwr_regs.sv
rtl/pwr/idl_pwr_rgate.sv
rtl/pwr/idl_pwr_trace.sv
rtl/pwr/idl_pwr_sys.sv
rtl/pwr/idl_pwr_core.sv
rtl/pwr/idl_pwr_tp.sv
rtl/pwr/idl_pwr_wake.sv
rtl/pwr/idl_pwr.sv
