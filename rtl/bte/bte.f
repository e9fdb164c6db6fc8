rtl/bte/idl_bte_pkg.sv
rtl/bte/idl_bte_regs.sv
rtl/bte/idl_bte_fcmp.sv
rtl/bte/idl_bte_filt.sv
rtl/bte/idl_bte_front.sv
rtl/bte/idl_bte_dict.sv
rtl/bte/idl_bte_diff.sv
rtl/bte/idl_bte_coder.sv
rtl/bte/idl_bte_pack.sv
rtl/bte/idl_bte_buf.sv
rtl/bte/idl_bte_msg.sv
rtl/bte/idl_bte.sv
