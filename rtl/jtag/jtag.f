rtl/jtag/idl_jtag_pkg.sv
rtl/jtag/idl_jtag_tap.sv
rtl/jtag/idl_dap.sv
rtl/jtag/idl_dap_regs.sv
