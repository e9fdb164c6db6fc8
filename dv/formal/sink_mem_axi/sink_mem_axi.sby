# idl_sink_mem_axi: unbounded proof (abc pdr) of the memory sink's write master with its
# own constants (MAX_OUTSTANDING 4, 40-bit addresses, 64-bit data; it has no width
# parameters); covers show that the properties are reached.
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -f files.f --top idl_sink_mem_axi_fv
prep -top idl_sink_mem_axi_fv

[files]
../../../rtl/pkg/idl_pkg.sv
../../../rtl/msink/idl_sink_mem_pkg.sv
../../../rtl/if/idl_axi_if.sv
../../../rtl/common/idl_fifo_sync.sv
../../../rtl/msink/idl_sink_mem_axi.sv
idl_sink_mem_axi_fv.sv

[file files.f]
idl_pkg.sv
idl_sink_mem_pkg.sv
idl_axi_if.sv
idl_fifo_sync.sv
idl_sink_mem_axi.sv
idl_sink_mem_axi_fv.sv
