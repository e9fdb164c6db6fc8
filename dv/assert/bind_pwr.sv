// bind_pwr: binds idl_qch_chk to every idl_pwr_qch and idl_pwr_chk to every idl_pwr (by
// module name). Compilation-unit scope, no module: compile after rtl/pwr/pwr.f and the two
// checkers. Ports are connected by name (.*).

bind idl_pwr_qch idl_qch_chk u_idl_qch_chk (.*);

bind idl_pwr idl_pwr_chk #(
  .NUM_CORES(NUM_CORES),
  .NUM_TAPS (NUM_TAPS)
) u_idl_pwr_chk (
  .ch_stopped(ch_stopped),
  .*
);
