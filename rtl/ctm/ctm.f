rtl/ctm/idl_ctm_pkg.sv
rtl/ctm/idl_ctm_regs.sv
rtl/ctm/idl_ctm.sv
rtl/ctm/idl_runctl.sv
