rtl/pkg/idl_pkg.sv
-f rtl/common/common.f
-f dv/common/common_chk.f
dv/fifo/fifo_async_sb.sv
dv/fifo/fifo_async_cfg.sv
dv/fifo/tb_fifo_async.sv
