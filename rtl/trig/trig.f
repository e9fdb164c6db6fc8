rtl/trig/idl_trig_pkg.sv
rtl/trig/idl_trig_in_reg.sv
rtl/trig/idl_trig_cmp.sv
rtl/trig/idl_trig_regs.sv
rtl/trig/idl_trig_seq.sv
rtl/trig/idl_trig.sv
