# idl_cdc_req_ack: unbounded proof (abc pdr) with two independent free clocks (multiclock),
# REQ_W 1 and RSP_W 1; covers show that the properties are reached.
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
read_slang idl_sync_2ff.sv idl_cdc_req_ack.sv idl_cdc_req_ack_fv.sv --top idl_cdc_req_ack_fv -G REQ_W=1 -G RSP_W=1
prep -top idl_cdc_req_ack_fv

[files]
../../../rtl/common/idl_sync_2ff.sv
../../../rtl/common/idl_cdc_req_ack.sv
idl_cdc_req_ack_fv.sv
