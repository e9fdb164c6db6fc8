rtl/common/idl_sync_2ff.sv
rtl/common/idl_sync_pulse.sv
rtl/common/idl_cdc_req_ack.sv
rtl/common/idl_sync_gray.sv
rtl/common/idl_fifo_async.sv
rtl/common/idl_fifo_sync.sv
rtl/common/idl_skid.sv
rtl/common/idl_rst_sync.sv
rtl/common/idl_clk_gate.sv
rtl/common/idl_sram_sp.sv
rtl/common/idl_rf_1r1w.sv
