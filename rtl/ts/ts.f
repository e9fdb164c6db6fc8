rtl/ts/idl_ts_link_pkg.sv
rtl/ts/idl_ts_link_tx.sv
rtl/ts/idl_ts_link_rx.sv
rtl/ts/idl_ts_link_ofs.sv
rtl/ts/idl_ts_link.sv
rtl/ts/idl_ts_gen.sv
rtl/ts/idl_ts_sync.sv
