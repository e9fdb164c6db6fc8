rtl/pktz/idl_pktz.sv
