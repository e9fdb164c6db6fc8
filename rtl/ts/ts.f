rtl/ts/idl_ts_gen.sv
rtl/ts/idl_ts_sync.sv
