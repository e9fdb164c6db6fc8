# idl_sync_pulse: unbounded proof (abc pdr) with two independent free clocks (multiclock);
# covers show that the properties are reached.
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40
multiclock on

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang idl_sync_2ff.sv idl_sync_pulse.sv idl_sync_pulse_fv.sv --top idl_sync_pulse_fv
prep -top idl_sync_pulse_fv

[files]
../../../rtl/common/idl_sync_2ff.sv
../../../rtl/common/idl_sync_pulse.sv
idl_sync_pulse_fv.sv
