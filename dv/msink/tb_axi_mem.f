rtl/pkg/idl_pkg.sv
rtl/if/idl_retire_if.sv
rtl/if/idl_axi_if.sv
-f dv/model/model.f
-f dv/agents/agents.f
dv/assert/idl_m_axi_chk.sv
dv/msink/tb_axi_mem.sv
