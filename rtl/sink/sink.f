rtl/sink/idl_sink_sram_wbuf.sv
rtl/sink/idl_sink_sram_regs.sv
rtl/sink/idl_sink_sram.sv
