dv/assert/idl_sync_2ff_chk.sv
dv/assert/idl_sync_pulse_chk.sv
dv/assert/idl_cdc_req_ack_chk.sv
dv/assert/idl_sync_gray_chk.sv
dv/assert/idl_fifo_async_chk.sv
dv/assert/idl_fifo_sync_chk.sv
dv/assert/idl_skid_chk.sv
dv/assert/idl_rst_sync_chk.sv
dv/assert/idl_clk_gate_chk.sv
dv/assert/idl_sram_sp_chk.sv
dv/assert/idl_rf_1r1w_chk.sv
dv/assert/bind_common.sv
