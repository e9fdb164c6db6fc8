rtl/auth/idl_auth_pkg.sv
rtl/auth/idl_siphash.sv
rtl/auth/idl_auth_regs.sv
rtl/auth/idl_auth.sv
rtl/auth/idl_prohib.sv
