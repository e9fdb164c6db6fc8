# idl_reg_arb: unbounded proof (abc pdr) of the two-host register arbiter with the full
# register-bus widths (it has no parameters); covers show that the properties are reached.
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang idl_pkg.sv idl_reg_if.sv idl_reg_arb.sv idl_reg_arb_fv.sv --top idl_reg_arb_fv
prep -top idl_reg_arb_fv

[files]
../../../rtl/pkg/idl_pkg.sv
../../../rtl/if/idl_reg_if.sv
../../../rtl/reg/idl_reg_arb.sv
idl_reg_arb_fv.sv
