rtl/pwr/idl_pwr_pkg.sv
rtl/pwr/idl_pwr_qch.sv
rtl/pwr/idl_pwr_cg.sv
rtl/pwr/idl_pwr_regs.sv
rtl/pwr/idl_pwr.sv
