rtl/funnel/idl_funnel_regs.sv
rtl/funnel/idl_funnel_flush.sv
rtl/funnel/idl_funnel_drr.sv
rtl/funnel/idl_funnel_arb.sv
rtl/funnel/idl_funnel_fmt.sv
rtl/funnel/idl_funnel.sv
