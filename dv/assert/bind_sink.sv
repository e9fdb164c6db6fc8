// bind_sink: binds idl_sink_sram_chk to every instance of idl_sink_sram (by module name).
// Compilation-unit scope, no module: compile after rtl/sink/sink.f and
// dv/assert/idl_sink_sram_chk.sv. Interface members are connected by name; the rest by .*.

bind idl_sink_sram idl_sink_sram_chk #(
  .W         (W),
  .SINK_BYTES(SINK_BYTES)
) u_idl_sink_sram_chk (
  .in_valid(in.valid[0]),
  .in_ready(in.ready[0]),
  .in_data (in.data[0]),
  .regs_req(regs.req),
  .regs_ack(regs.ack),
  .*
);
