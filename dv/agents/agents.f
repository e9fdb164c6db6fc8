// Bus-functional models of the testbench. Needs rtl/pkg/idl_pkg.sv and rtl/if/idl_retire_if.sv
// first (rtl file lists); the classes are compiled inside the testbench top module's
// compilation unit: include this list after the interfaces it uses.
dv/agents/apb_if.sv
dv/agents/clk_if.sv
dv/agents/apb_bfm.sv
dv/agents/retire_bfm.sv
dv/agents/jtag_if.sv
dv/agents/jtag_tap_model.sv
dv/agents/jtag_bfm.sv
