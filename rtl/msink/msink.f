rtl/msink/idl_sink_mem_pkg.sv
rtl/msink/idl_repl_parse.sv
rtl/msink/idl_repl.sv
rtl/msink/idl_sink_mem_regs.sv
rtl/msink/idl_sink_mem_pack.sv
rtl/msink/idl_sink_mem_buf.sv
rtl/msink/idl_sink_mem_axi.sv
rtl/msink/idl_sink_mem_ring.sv
rtl/msink/idl_sink_mem.sv
