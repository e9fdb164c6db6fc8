// Unit testbench of the bus trace encoder with its tap capture register and outstanding
// tracker, driven by the AXI tap agent, with the AXI4 checker on the pins.
rtl/pkg/idl_pkg.sv
-f rtl/common/common.f
rtl/if/idl_axi_if.sv
rtl/if/idl_axi_evt_if.sv
rtl/if/idl_msg_if.sv
rtl/if/idl_flush_if.sv
rtl/if/idl_reg_if.sv
-f rtl/tap/tap.f
-f rtl/bte/bte.f
dv/assert/idl_axi_tap_chk.sv
-f dv/common/common_chk.f
-f dv/model/model.f
dv/agents/clk_if.sv
dv/agents/axi_txn_rec.sv
dv/agents/axi_tap_agent.sv
+incdir+dv/bte
dv/bte/trk_sb.sv
dv/bte/bte_cov.sv
dv/bte/bte_filt_cov.sv
dv/bte/tb_bte.sv
