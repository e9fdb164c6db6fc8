// tb_tslink: two-die bench of the cross-die timestamp link (dv/tslink)
-f rtl/idl_dts.f
-f dv/model/model.f
-f dv/agents/agents.f
-f dv/assert/assert.f
dv/tslink/tsl_pkg.sv
dv/tslink/tsl_clk_gen.sv
dv/tslink/tsl_link_model.sv
dv/tslink/tsl_leader_model.sv
dv/tslink/tsl_frame_mon.sv
dv/tslink/tsl_rx_probe.sv
dv/tslink/tsl_ts_mon.sv
dv/tslink/tsl_die.sv
dv/tslink/tsl_coverage.sv
+incdir+dv/tslink
dv/tslink/tb_tslink.sv
