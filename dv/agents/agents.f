// Bus-functional models of the testbench. Needs rtl/pkg/idl_pkg.sv, rtl/if/idl_retire_if.sv
// and rtl/if/idl_axi_if.sv first (rtl file lists); the classes are compiled inside the
// testbench top module's compilation unit: include this list after the interfaces it uses.
// The AXI tap agent also needs dv/model/model.f (idl_bte_model_pkg: its per-cycle log type).
dv/agents/apb_if.sv
dv/agents/clk_if.sv
dv/agents/clk_rst_if.sv
dv/agents/apb_bfm.sv
dv/agents/retire_bfm.sv
dv/agents/qch_if.sv
dv/agents/qch_ctrl_model.sv
dv/agents/rc_if.sv
dv/agents/rc_core_model.sv
dv/agents/axi_burst_rec.sv
dv/agents/axi_mem_cov.sv
dv/agents/axi_mem_agent.sv
dv/agents/axi_txn_rec.sv
dv/agents/axi_tap_agent.sv
dv/agents/jtag_if.sv
dv/agents/jtag_tap_model.sv
dv/agents/jtag_cov.sv
dv/agents/jtag_bfm.sv
