# idl_skid: unbounded proof (abc pdr) at W 4; covers show that the properties are reached.
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 10

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang idl_skid.sv idl_skid_fv.sv --top idl_skid_fv -G W=4
prep -top idl_skid_fv

[files]
../../../rtl/common/idl_skid.sv
idl_skid_fv.sv
